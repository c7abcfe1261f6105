============
Known issues
============

Failing tests, missed targets and features not yet built, a line and a reason each.

Features not yet built
======================

* ``make coverage``, ``make formal`` and ``make mutants`` do not exist yet: they follow now that
  every unit runs at the top level.
* ``make pnr`` (the OpenROAD flow on ASAP7 at 400 MHz, slow and fast corners, with the
  synthesized-netlist test) has not been set up or run; the 400 MHz figure is not measured.
* ``fulcrum_ram_1r1w`` has no macro path: an array over 4096 bits is still built from flops.
  ``fulcrum_bsr_store`` keeps flops for every size because its single-cell read ports are
  combinational; with BSR_LEN above 512 its map exceeds 4096 bits. The defaults (201 cells, a
  16-entry FIFO) are far below this.

Known failing tests
===================

* ``random_init_s2`` and ``random_init_s51`` (tb/top/legacy): the chain model starts every device
  in its own random TAP state. The UNKNOWN landing after PRESETn assumes the devices are in one
  common state (specification, "Safe landing", the assumption under the proof table); with an
  upstream device paused while the target shifts, the target loads the pull-up's ones and the
  safety monitor counts two violations on the gate-pin cells. No TMS/TDI sequence prevents this
  without TRST, which the block does not have.
* ``random_init_common_s15`` (tb/top/legacy): the target starts in Update-IR holding
  SAMPLE/PRELOAD; after the resync landing its update latches still hold their power-on values
  where the test expects the safe image. The safety monitor counts no violation (the power-on
  values are safe in the masked cells). The cause is not found yet; the same start with EXTEST
  (``random_init_common_s16``) passes.

Limitations by design
=====================

* The follower counts only EXTEST, SAMPLE/PRELOAD and an unknown instruction as BSR-selecting; a
  target with other BSR-selecting instructions (INTEST, CLAMP, private ones) is not protected
  under those.
* The UNKNOWN landing leaves the residual written down in the specification ("Safe landing"): a
  start in the IR column makes the image's tail the instruction for three TCK periods.
