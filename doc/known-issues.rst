============
Known issues
============

Failing tests, missed targets and features not yet built, a line and a reason each.

Features not yet built
======================

* ``make mutants`` does not exist yet (the thirty one-line RTL faults, their table and their runs):
  it waits for the RTL to settle after this round of changes.
* ``make coverage`` exists but has not yet finished a run over the whole test list: the builds of
  the coverage benches (about ten minutes each for a top-level bench on a loaded machine, three at
  a time) did not leave time for every test, so the 90 % line and branch figures and the cover
  points are measured on part of the list only (specification, "Targets": 41 top-level tests,
  lines 94.1 %, branches 93.2 % of the files they build). The SVF player's RTL had no figure (its
  benches were not built), and seven cover points were unhit there: SECTOR_ERASE and CHIP_ERASE
  accepted, the erase poll timeout, PSLVERR on ERASE_POLL_MAX 0, and Exit2-DR, Pause-IR and
  Exit2-IR entered by legacy traffic. Whether the whole list meets the figures is not known, and
  no exclusion has been justified yet (tb/coverage_exclusions.txt is empty).
* ``make formal``: the pin-stage, landing and engine proofs are bounded (64, 110 and 24 cycles;
  specification, "Verification plan", "Formal"), not unbounded; the landing proof ticks every two
  cycles, not at TCK_DIV_MIN (its bench runs TCK_DIV 8 .. 20). The engine's rule that no command
  but ABORT is taken while busy (proof ``engine_busy_cmd``) has no Verilator run on the engine:
  the engine's own assertion stops a simulation that sends it a command while busy, which the
  interface excludes; the register-file bench checks the rule where commands are accepted.
* The netlist checks (``make netlist-check``) run on the synthesized netlist, not the routed one.
  Icarus watches 400 PCLK cycles after reset, not the whole resync landing (about an hour at its
  speed on the netlist; ``GATE_RESET_CYCLES=20000`` runs it); only one top-level test runs on the
  netlist; a build with RAM macros has no macro models in the check yet.
* ``make pnr`` has passed once (specification, "Targets"), on the default configuration only: the
  SVF player has not been synthesized or laid out, and no build with RAM macros (BSR_LEN above
  512) has been through the layout flow.
* The macro path (``fulcrum_ram_1r1w`` above 4096 bits on fakeregfile_128x64, and the
  ``fulcrum_bsr_store`` map behind it from BSR_LEN 513 on; specification, "Storage") is tested in
  simulation by tb/unit/ram_1r1w, tb/unit/bsr_store (513 and 1024 cells) and tb/top/wide
  (fulcrum_scan at 1024 cells); the layout flow has not placed the macro. The macro's enable and
  mask polarity is taken as active high: the platform's .lib does not state it.
* SVF player: a companion block in progress. Its tests (tb/svf) pass except
  ``svf_random_state`` below, and its targets are measured by ``make test``, ``svf_targets``; it has
  not been synthesized or laid out (its arithmetic unit was split into 32-bit steps for 400 MHz on
  a gate-level count only), and it has no coverage or formal run.

Known failing tests
===================

* ``formal_sva_engine_s1`` and ``formal_sva_engine_random_state`` (tb/formal/sva_engine): the
  bench's own driver model is wrong. It records the newest primitive handed over as the active
  one, so it answers a word's data strobe with ``done`` and no ``strobe_end``, which the TAP
  driver never does (specification, "Scan engine", 6.1). The engine's word window then never
  closes, a later ABORT stays held, and both the bench's ABORT property and the engine's
  assertion "primitive beyond the word handed over with an ABORT held" fire. With the model
  corrected in a copy of the bench (seeds 1 to 5), neither fires on this RTL; the bench itself is
  not corrected yet. Found by reading the bench and the driver, and by that copy.

* ``random_init_s2`` and ``random_init_s51`` (tb/top/legacy): the chain model starts every device
  in its own random TAP state. The UNKNOWN landing after PRESETn assumes the devices are in one
  common state (specification, "Safe landing", the assumption under the proof table); with an
  upstream device paused while the target shifts, the target loads the pull-up's ones and the
  safety monitor counts two violations on the gate-pin cells. No TMS/TDI sequence prevents this
  without TRST, which the block does not have.

* SVF player, ``svf_random_state``: not seen to finish: its run (two random texts from random
  initial state) did not end within 240 s of wall time, so its result is unknown. A likely cause,
  seen in gdb backtraces of this run and of unlisted runs of the same generator (``+test=random
  +seed=2 +texts=20``, and ``+test=src_staging +part=random`` at seeds 3 and 13): the random text
  generator's STATE statement falls back to a loop that applies TMS 0 until the path reaches a
  stable state, and from Shift-DR or Shift-IR TMS 0 never leaves, so the bench spins without
  simulated time advancing. The generator is not mended yet.

Limitations by design
=====================

* ABORT outside the word command (specification, "Scan engine", 6.3, "The word command is not
  split by ABORT") stops at once even inside another command sequence: in a normal word's unlock
  cycles, in the bypass entry, or between the two bypass reset writes. The part is then left
  inside its sequence, and the next operation's first writes are wrong sequences to it (with
  the flash model's decoder, after a cut unlock the next PROGRAM_WORD's cycles are not taken as
  a program, which its polling reports as a flash error). Found by reasoning on the flash
  model's decoder, not by a run; the ABORT tests reset the part after such a cut, and the random
  ABORT test draws its points after the entry and before the exit.
* PRESETn inside a word's program command (between its CMD3 bus write and the end of its data
  write; specification, "Scan engine", 6.3, "The word command is not split by ABORT") cannot be
  held off: the flash is left waiting for its word, and the next operation's first bus write
  programs it. A system that resets the block during programming must reset the flash too
  (its hardware reset input): no bus cycle of the block can take it out of that state safely.
* Enable guard (specification, "Legacy port", "Enable and TCK in one write"): software that sets
  the enable and TCK in one DATA write loses that edge (its own count of edges is one ahead of the
  target's; the follower counts from the pins and stays right). If tck_o was already 1 with the
  enable off, the guard's cycle moves tck_o from 1 to 0 at the same PCLK edge as jtag_oe_o from 0
  to 1: skew between the two output flops and pads could show a runt high pulse at the target.
  Found by reasoning, not by a run (no gate-level or pad model covers it).
* Cover points of ``make coverage`` that no source can make are not written (specification,
  "Verification plan", "Coverage"): the engine enters no Pause-DR, Exit2-DR, Pause-IR or Exit2-IR
  (no operation pauses), and the landing, with the follower synchronized, never enters
  Run-Test/Idle, Capture-DR or Capture-IR; its UNKNOWN case runs with the follower unsynchronized,
  whose status shows no state, so those edges are counted by no cover point.
* The follower treats every instruction as BSR-selecting except BYPASS and the enabled NON_BSR
  entries (specification, "TAP follower", "Instruction class, fail-safe"): a NON_BSR entry naming
  an instruction that does select the BSR removes the overlay and the guard under it. The table
  is LOCK-protected for that reason.
* CHAIN_CHECK's IR fill ends with one shifted 0 (the demo code's exit), which leaves ones and a
  top 0 in the device nearest TDI (0111 on the reference target). Unless NON_BSR names that
  opcode (the default configuration's entry 1 does, for the reference target), the fail-safe
  class makes it BSR-selecting. Where 0111 selects BYPASS, the guard then ends the device-count
  fill with a scan-length fault; where it selects the BSR, the device-count fill counts the BSR,
  and CHAIN_CHECK stops with a chain-length fault when the count is known, before any Update-DR.
* The UNKNOWN landing leaves the residual written down in the specification ("Safe landing"): a
  start in the IR column makes the image's tail the instruction for three TCK periods.
* Random-state top tests: PRESETn is low from time 0, and the simulator applies the asynchronous
  reset to the pin flops only at the first PCLK edge, so their random power-on levels can make TCK
  edges at the chain model before it (a fall in Update-IR loads the target's IR with its random
  shift bits). ``random_init`` therefore predicts the landing from the chain's state once the pins
  hold their reset levels, after those edges; the start it reports is that state, not the one the
  chain model drew (``random_init_common_s15`` draws Exit1-IR with SAMPLE/PRELOAD and starts the
  landing in Update-IR holding opcode 0x5).
* The unlock-bypass reset owed flag (STATUS[24]) is cleared by PRESETn, but the flash keeps its
  own state: a PRESETn during a bypass block leaves the flash in unlock bypass while the engine
  owes nothing, and the next PROGRAM_WORD or erase sends its unlock cycles to a flash in bypass.
  Software that resets the block during a bypass block sends the reset itself (two BUS_WRITEs of
  BYPASS_RESET1 and BYPASS_RESET2 at FLASH_BASE).
* SVF player (SVF player specification, "Commands" and "On the pins"): RUNTEST ``SCK`` counts hold
  TCK low for that many TCK periods (there is no SCK pin), ``MAXIMUM`` is not checked, SMASK has
  no effect, ``TRST ON``, PIO and PIOMAP are errors (unsupported), and a RUNTEST with a minimum
  time pauses TCK for a few ticks before its run edges. A text scanning under an instruction that
  is not BYPASS and not in NON_BSR with a length other than L trips the guard (error).
* SVF player, a stream byte in the CLEAR cycle (seen in a probe run, not in a listed test): with
  SRC = 1 and s_valid_i high, s_ready_o is still high in the cycle a CLEAR is accepted, so the
  byte taken then is discarded with the FIFO's contents. The specification ("Text input") says
  CLEAR discards bytes on purpose but not whether a byte taken in that cycle is one of them.
* SVF player, number overflow against a later malformation: in ``RUNTEST 4294967296X TCK;`` or
  ``RUNTEST 1E100X SEC;`` the player reports number overflow (11), at the overflowing digit, and
  the reference interpreter a syntax error (1), at the end of the number. The specification
  ("Lexical rules") does not say which wins; no test has such a text.
* SVF player, tick period across texts (seen by a test, not checked by it): after a text that ends
  at CUR_TCK_DIV 65535, the next text's first edges came about 65,600 PCLK cycles after START,
  as if the old tick period ran out first. The bench checks lower bounds on timing only.
* SVF player, a conversion cut off by an error or ABORT: the arithmetic unit has no clear, so the
  parser makes the next text's first RUNTEST-time or FREQUENCY conversion wait until the unit is
  idle (before, it could take the old text's answer). No test in the list exercises this yet: it
  was checked by a throw-away probe (ABORT 20 to 100 cycles into three first texts, then CLEAR,
  START and a RUNTEST time), and by the existing SVF tests, which still pass.
* FIFO_PUSH in the cycle after a PROGRAM_BLOCK stops (found by reading the register file and the
  engine, not run): the FIFO is emptied one cycle after the stop, so a push accepted in that cycle
  is lost without PSLVERR (specification, "Faults").
* FAULT_POS after a guard trip on CHAIN_CHECK's exit (seen in a probe run, not in a listed test):
  with NON_BSR entry 1 disabled on the reference target, the guard stops the exit's Update-DR edge
  and FAULT_POS reads 2, the bits of the device-count fill's ones phase, not the DR count since
  Capture-DR (the MAX_CHAIN-bit flush and the fill). The specification ("Registers", FAULT_POS: "for a guard trip after a DR scan, the DR
  count") does not say whether that rule covers CHAIN_CHECK's fills.
* ERASE_POLL_MAX's reset value (200 s at TCK_DIV 20) is reasoned from a typical sector-erase
  figure (specification, "Scan engine", 6.3); the maximum chip-erase time of a 64-Mbit part was
  not found, so a worst-case chip erase may need a larger ERASE_POLL_MAX.
* BSR store unit test (tb/unit/bsr_store), where the specification gives no single value: in the
  cycle after a window write to the datapath's current cell (and the one after that for a map
  entry in the RAM) dp_wimg, dp_rimg and dp_map may show the old or the new value; a CAPTURE
  window read may show any capture between its request and its answer. The map's read latency is
  checked exactly against the port rules of "Storage" (datapath move, a write's row read, a write
  in flight), except that a datapath move from or to a cell at or above BSR_LEN, a map write of no
  such cell or with no strobe, and a read of a map word past BSR_LEN may or may not take the port.
* RAM wrapper unit test (tb/unit/ram_1r1w): a read of the word written in the same cycle is not
  checked on the memory macro (undefined there; the users never make it). The 1024-cell top test
  (tb/top/wide) checks the flash, the latches, CAPTURE and the windows, not a pin trace against
  the reference routines, and measures no per-word figure.
* Stress test (tb/top/stress): after an ABORT, a PRESETn or a flash fault in a command sequence the
  bench brings the flash back as software would (the reset command 0xF0 by BUS_WRITE, or the
  bypass reset after PRESETn in a bypass block), and board-resets the flash model in the two states
  no command sequence recovers: a flash waiting for a program word (after a PRESETn inside a
  word's program command, which ABORT no longer splits) and a flash between the two bypass reset
  writes (an
  interrupt after the first; the owed reset then sends 0x90 where 0x00 is expected). The runs print
  how often each happened; ``+no_known_recovery`` turns the board resets off. The IDCODE fault is
  not generated (every device of both geometries has an IDCODE register), and FAULT_POS,
  FAULT_TCK, CAPTURE and CNT_POLL_TCK with polling off are not predicted.
