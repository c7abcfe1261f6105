# fulcrum-scan

An APB4 peripheral in SystemVerilog that replaces a Parallel III JTAG programming cable bit for bit
(the legacy port: TDI, TCK, TMS and enable at base+0, TDO at base+1, STROBE driving flash WE# at
base+2) and adds a scan engine that programs NOR flash through a target's boundary-scan register.
A TAP follower at the pins forces the safe value into every masked gate-pin cell in every
boundary-scan shift, whoever drives the pins, and every fault ends in Test-Logic-Reset through the
safe landing. Target: ASAP7, PCLK 400 MHz, TCK = PCLK / (2·TCK_DIV).

The specification is `doc/specification.rst`; open items are in `doc/known-issues.rst`.

## Build and test

    make lint test elab

- `lint`: Verilator `-Wall` on the RTL (waivers with reasons in `rtl/lint/verilator.vlt`), slang on
  the RTL and on every testbench, and Verible's format check on every SystemVerilog file.
- `test`: builds every testbench listed in `tb/tests.list` with Verilator (assertions on, random
  initial-state support), runs each listed test and closes with `N passed, N failed`.
- `elab`: Yosys reads the design through `read_slang` and fails on any latch, combinational loop,
  undriven or multiply driven net.

`.ci/run` checks the tools, runs the three targets and prints one closing count.
Tools: Verilator 5, slang, Verible, Yosys with read_slang, GNU make and bash.

## Layout

    rtl/            the design, one module per file; rtl/fulcrum_scan.f is the file list
    rtl/lint/       Verilator waivers
    tb/common/      testbench components: APB BFM, TAP chain model, board, flash model,
                    safety monitor, reference routines, trace recorder, harness
    tb/unit/        unit tests, one folder a unit
    tb/top/         top-level tests
    tb/models/      self-tests of the models
    tb/tests.list   every test run: name, testbench, expectation, plusargs
    doc/            specification and known issues
