# fulcrum-scan

An APB4 peripheral in SystemVerilog that replaces a Parallel III JTAG programming cable bit for bit
(the legacy port: TDI, TCK, TMS and enable at base+0, TDO at base+1, STROBE driving flash WE# at
base+2) and adds a scan engine that programs NOR flash through a target's boundary-scan register.
A TAP follower at the pins forces the safe value into every masked gate-pin cell in every
boundary-scan shift, whoever drives the pins, and every fault ends in Test-Logic-Reset through the
safe landing. Target: ASAP7, PCLK 400 MHz, TCK = PCLK / (2·TCK_DIV).

What the scan engine does: TAP reset, IR and DR scans, EXTEST entry, BSR bus write and read cycles,
AMD-style word and block programming with data polling (block programming also in unlock-bypass
mode), sector and chip erase with erase polling, and the chain check (IR length, device count,
IDCODEs). The follower treats every instruction as selecting the boundary-scan register unless
it is BYPASS or listed in the NON_BSR table. The cell map moves behind the RAM wrapper (an ASAP7
register-file macro) for BSR_LEN above 512.

The specification is `doc/specification.rst`; open items, failing tests and limitations are in
`doc/known-issues.rst`.

## Interface and configuration

`fulcrum_scan` (rtl/fulcrum_scan.sv): parameters `Cfg` (one `fulcrum_pkg::cfg_t`, default
`CfgDefault`: BSR_LEN 201, MAX_CHAIN 1000, POLL_MAX 4096, TCK_DIV 20, the reference board's MASK,
SAFE and NON_BSR table), `apb_req_t` and `apb_rsp_t` (the APB4 request and response structs);
ports `pclk_i`, `presetn_i`, `apb_req_i`, `apb_rsp_o`, `tck_o`, `tms_o`, `tdi_o`, `jtag_oe_o`,
`tdo_i`, `flash_we_n_o`, `irq_o`. The register map is in the specification, section 7.

## Build and test

    make lint test elab

- `lint`: Verilator `-Wall` on the RTL of both blocks (waivers with reasons in `rtl/lint/`),
  slang on the RTL and on every testbench, and Verible's format check on every SystemVerilog file.
- `test`: builds every testbench listed in `tb/tests.list` with Verilator (assertions on, random
  initial-state support), runs each listed test and closes with `N passed, N failed`. Tests listed
  as known issues are run and reported but do not fail the target.
- `elab`: Yosys reads each design through `read_slang` and fails on any latch, combinational loop,
  undriven or multiply driven net.
- `formal`: SymbiYosys proofs of the key control properties (`formal/`); the specification's
  verification plan says which are bounded and to what depth.

`.ci/run` checks the tools, runs these targets and prints one closing count. Tools: Verilator 5,
slang, Verible, Yosys with read_slang, SymbiYosys with its solvers, GNU make and bash.

Outside the per-landing checks:

- `make synth`: the OpenROAD flow scripts' synthesis (`$FLOW_HOME`, ASAP7, flow/) and OpenSTA at
  the slow corner; prints cells, area, worst setup slack and the ten worst paths.
- `make netlist-check` (after `make synth`): the synthesized netlist from X in Icarus with the
  ASAP7 cell models, and one top-level test on the netlist.
- `make pnr`: the whole layout flow at both corners with its report check, then the netlist check
  (about 90 minutes of flow on 4 cores; the detailed router peaks near 13 GB).
- `make coverage`: Verilator line and branch coverage of the RTL over the test list and the test
  plan's cover points. It has not completed a run over the whole list yet (known issues).

## Measured figures

Each figure names the make target that measured it; the specification's targets table has them
all with their dates.

- 824 TCK edges and 833.1 TCK periods per programmed word at TCK_DIV 20 (target: at most 850);
  `make test`, `engine_program_word`.
- 412 TCK edges and 416.1 TCK periods per word in unlock-bypass block programming (target: at
  most 425); `make test`, `flash_bypass_word_target`.
- Legacy pin latency: one PCLK cycle on every legacy write of every top-level test, no variation;
  `make test`.
- Zero safety violations in the top-level tests, except those listed in the known issues;
  `make test`.
- Synthesis at the slow corner: positive setup slack at 2500 ps (figures in the specification);
  `make synth`.
- Layout at 400 MHz, delays on every port: every net routed, no router DRC violation, setup
  +556 ps and hold +61 ps at WC, setup +801 ps and hold +27 ps at BC; the synthesized netlist
  passes the netlist check; `make pnr`.

## SVF player (companion block)

`svf_player` plays Serial Vector Format text on a JTAG chain through fulcrum_scan's pin stage,
follower and safe landing. Specification `doc/svf-player.rst`, RTL `rtl/svf/` with the file list
`rtl/svf/svf_player.f`, tests in `tb/svf/` and `tests/cases/svf/`. It is not finished: one random
test does not complete, and it has not been synthesized (known issues). Its lexer takes one byte
per PCLK cycle and its scans run without a TCK pause at TCK_DIV 8 (`make test`, `svf_targets`).

## Layout

    rtl/            fulcrum_scan, one module per file; rtl/fulcrum_scan.f is the file list
    rtl/svf/        the SVF player; rtl/svf/svf_player.f is its file list
    rtl/lint/       Verilator waivers
    sim/asap7/      behavioural models of the ASAP7 memory macros (simulation only)
    flow/           OpenROAD flow configuration, SDC and report checks
    formal/         SymbiYosys proofs
    tb/common/      testbench components: APB BFM, TAP chain model, board, flash model,
                    safety monitor, reference routines, trace recorder, harness, cover points
    tb/unit/        unit tests, one folder a unit
    tb/top/         top-level tests
    tb/models/      self-tests of the models
    tb/formal/      Verilator runs of the formal properties
    tb/gate/        netlist checks
    tb/svf/         SVF player reference interpreter and tests
    tb/tests.list   every test run: name, testbench, expectation, plusargs
    tests/cases/    test inputs written for the project
    doc/            specifications and known issues
