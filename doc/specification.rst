==========================
fulcrum-scan specification
==========================

fulcrum-scan is an APB4 slave that drives one JTAG chain and one flash WE# line. It replaces a
Parallel III programming cable bit for bit (the *legacy port*), and adds a *scan engine* that runs
whole boundary-scan operations in hardware, up to programming NOR flash through the target's
boundary-scan register (BSR). Some BSR cells of the target drive inverter gate pins; a *TAP
follower* at the pins keeps those cells at their safe values in every shift, whoever drives the
pins, and every fault ends in Test-Logic-Reset through the *safe landing*.

References: "RE: r-engineering the JTAG-ICE protocol", avr-gcc-list, 5 Oct 2002 (the
flash-programming post: 201-bit BSR, AMD word program, WE# on STROBE); "JTAG parallel cable demo
code", fpga4fun.com 2006 (the cable demo code: Parallel III layout, chain scan, IDCODE read).
IEEE 1149.1 for the TAP controller.

.. contents::
   :depth: 2

1. Block diagram
================

::

                 +--------------------------------------------------------------+
   APB4 -------->| fulcrum_apb_regs: legacy bytes, registers, PSLVERR, IRQ      |--> irq_o
                 +---+----------------+-----------------+-----------+-----------+
                     | legacy_req     | cmd / status    | windows   | push
                     |                v                 v           v
                     |          +-------------+   +-----------+  +-------------+
                     |          | engine      |<->| datapath  |  | fifo        |
                     |          | (op FSM)    |   +-----+-----+  | (ram_1r1w)  |
                     |          +--+-------+--+         |        +------+------+
                     |     prims   |       | land_start | cells         | pop
                     |             v       v            v               |
                     |     +------------+ +---------+ +-----------+     |
                     |     | tap_driver | | safe_   | | bsr_store |<----+ (engine)
                     |     +-----+------+ | landing | +-----+-----+
                     |           |  ^     +----+----+       | mask/safe by cell
                     |           |  | ticks    |  ^ ticks   |
                     |           |  +---------------+ tck_gen
                     v           v               v          v
                 +--------------------------------------------------------------+
                 | fulcrum_pin_stage: mux (landing > engine > legacy > hold)     |
                 |   -> fulcrum_tap_follower (state, IR, count, overlay, guard)  |
                 |   -> output flops  -> tck_o tms_o tdi_o jtag_oe_o flash_we_n_o|
                 +--------------------------------------------------------------+
                                      tdo_i -> fulcrum_sync_2ff -> driver, regs

One clock (PCLK), one reset (PRESETn, active low, asynchronous assertion; the integrator
supplies synchronous deassertion). TCK is a registered output that toggles on PCLK ticks; it is
never a clock inside the block.

2. Pins and timing
==================

============== ===== ==================================================================
pin            dir   meaning
============== ===== ==================================================================
pclk_i         in    PCLK, 400 MHz
presetn_i      in    PRESETn
apb_req_i      in    APB4 request struct (PSEL, PENABLE, PWRITE, PPROT, PADDR, PWDATA, PSTRB)
apb_rsp_o      out   APB4 response struct (PREADY, PRDATA, PSLVERR)
tck_o          out   TCK
tms_o          out   TMS
tdi_o          out   TDI
jtag_oe_o      out   the cable's enable bit: tie to the pad output enables of TCK/TMS/TDI
tdo_i          in    TDO, asynchronous to PCLK
flash_we_n_o   out   flash WE# (the cable's STROBE), active low
irq_o          out   interrupt, level, active high
============== ===== ==================================================================

Reset levels: tck_o 0, tms_o 1, tdi_o 1, jtag_oe_o 0, flash_we_n_o 1, irq_o 0.

Board assumption (1149.1): TMS and TDI have pull-ups and TCK a pull-down, so while jtag_oe_o is
low the target sees TCK 0, TMS 1, TDI 1. The follower uses these *effective* levels:
``tck_eff = oe & tck``, ``tms_eff = oe ? tms : 1``, ``tdi_eff = oe ? tdi : 1``. A rising edge
reaches the target when ``tck_eff`` goes from 0 to 1 at the pin flops.

Engine and landing timing. tck_gen gives a tick every TCK_DIV PCLK cycles; TCK is
PCLK / (2·TCK_DIV). Every edge uses two ticks: the *fall tick* puts TCK low and sets TMS and TDI,
the *rise tick* puts TCK high. TDO is sampled in the rise-tick cycle, from the synchronized TDO,
before the pin flops raise TCK: that is the end of the TCK-low half.

::

   tick     |       |       |       |       |       |
   TCK  ____/‾‾‾‾‾‾‾\_______/‾‾‾‾‾‾‾\_______/‾‾‾‾‾‾‾\____
   TMS  ==X=========X===============X===============X====   changes on fall ticks only
   TDI  ==X=========X===============X===============X====
   TDO  sample:     ^               ^               ^       (just before each rise tick)
            fall    rise    fall    rise    fall    rise

Between operations the engine stops TCK low.

TCK_DIV legal range. The TDO round trip must fit in the TCK-low half. The pin flops drive TCK low
at a PCLK edge, and the synchronizer's first flop samples tdo_i TCK_DIV - 3 PCLK edges later (its
second flop, the rise tick's sample and the pin flops take the last three cycles of the half).
Of those TCK_DIV - 3 cycles the constraints (section 11, "Layout flow") keep 1250 ps for the
route from the TCK pin flop to tck_o (tck_o settles at most 1250 ps after its PCLK edge) and
1250 ps for the route from tdo_i to the synchronizer's first flop (setup included; that flop's
clock latency, which would add time, is not counted). The rest, TCK_DIV - 4 PCLK cycles, is left
to pads and board out, target clock-to-out, pads and board in: 10 ns at TCK_DIV_MIN = 8.
TCK_DIV_MIN is the configuration field ``tck_div_min``; a TCK_DIV write below it, or of zero, is
refused with PSLVERR. Upper limit 65535. Reset value 20 (10 MHz TCK).

3. Legacy port
==============

Word 0 holds the Parallel III cable's three byte registers. A byte write to base+0, a byte read
of base+1 and a byte write to base+2 behave as the cable's ``outb`` and ``inb``.

==== ======= ======= =====================================================================
byte name    access  bits
==== ======= ======= =====================================================================
0    DATA    RW      0x01 TDI, 0x02 TCK, 0x04 TMS, 0x10 enable (jtag_oe_o); other bits are
                     stored and read back. Reset 0x00.
1    STATUS  RO      0x10 TDO (synchronized); other bits read 0. Writes to this lane are
                     ignored, as on the cable.
2    CONTROL RW      0x01 STROBE: 1 drives flash_we_n_o low; other bits stored and read back.
                     Reset 0x00.
3    --      --      reads 0, writes ignored
==== ======= ======= =====================================================================

PSTRB selects the lanes written. Legacy writes are zero-wait-state.

Fixed latency. A legacy write reaches the pins on the first PCLK rising edge after the edge that
completes its access phase (``LegacyPinLatency`` = 1 cycle). The path is: APB access phase, legacy
register, pin-stage mux, enable guard and follower (combinational), pin flops. Nothing (reads,
engine idle/busy transitions, the follower's overlay and guard, the enable guard, the IRQ logic)
adds or removes a stage; the follower's decisions use only its registered state and the incoming
request.

::

   PCLK      _/‾\_/‾\_/‾\_/‾\_/‾\_
   PSEL      __/‾‾‾‾‾‾‾\__________
   PENABLE   ______/‾‾‾\__________
   PREADY    ______/‾‾‾\__________      write completes at edge n
   legacy reg ========X============      loads at edge n
   pin        ============X========      changes at edge n+1

Status reads. A read of word 0 while the legacy port owns the pins completes (PREADY high) only
once the pins have not changed for SETTLE PCLK cycles (register, reset 8: synchronizer plus
board). An earlier write has always reached the pins by the read's access phase, so this gives
bit-bang software the ordering it assumes. While the block is busy, word-0 reads complete at once.
Other reads are zero-wait-state (window reads of a RAM-built array excepted, section 7). Writes
never wait.

Ownership and hand-over. The pins are driven by the landing when it is active, else by the
engine's driver while it executes a primitive, else by the legacy registers when the block is not
busy, else they hold their levels. While the block is busy legacy writes are refused (PSLVERR,
no effect). When the block stops being busy, the pin stage holds the pins for one cycle and loads
the legacy DATA and CONTROL registers with the pin levels (TCK low, TMS and TDI as they are,
enable on, STROBE off) so that giving the pins back makes no edge. Only the five pin bits are
loaded; the other stored bits of DATA and CONTROL keep their values.

The follower counts edges only while enable is on; with enable off the target sees no edges.

Enable and TCK in one write. A DATA write that sets the enable (0x10) and TCK (0x02) over a DATA
with the enable clear makes no TCK edge: on the cable TDI and TMS would change from the pull-ups'
1 to the driven levels at that very edge, a setup race at the target. The enable guard of the pin
stage (section 4) keeps TCK low at the pins; every other bit of the write reaches the pins with
the usual latency, and TCK rises with the first write asking for TCK high after one asking for it
low. The stored DATA keeps the written TCK bit and reads back as written. The guard applies to
every source; the engine's driver and the landing take the pins with TCK low, so in practice only
the legacy port meets it.

::

   PCLK edge    n        n+1      n+2      n+3      n+4      n+5
   DATA reg     0x12     0x12     0x10     0x10     0x12     0x12     writes complete at n, n+2, n+4
   oe pin       0        1        1        1        1        1
   TDI, TMS     pull-up  driven   driven   driven   driven   driven   change with TCK low
   TCK pin      0        0        0        0        0        1        no edge at n+1, edge at n+5

4. TAP follower
===============

One instance, inside the pin stage, is the single source of truth for the TAP state.

State and synchronization. The sixteen 1149.1 states advance on every rising edge that reaches
the pins, from ``tms_eff`` at that edge (after the guard). A *synchronized* flag is cleared by
PRESETn and set by five consecutive TMS-high edges (which leave any TAP in Test-Logic-Reset);
the state is then Test-Logic-Reset. While not synchronized the state is reported as
Test-Logic-Reset and the overlay and guard are off.

Instruction. An IR shadow (``ir_shadow_w`` bits, default 32) shifts in ``tdi_eff`` at each edge
in Shift-IR; a counter (saturating) counts those bits since Capture-IR. On the edge into
Update-IR: if at least IR_TOTAL = IR_PRE + IR_LEN + IR_POST bits were shifted, the target's
opcode is the IR_LEN bits that follow the first IR_PRE of the last IR_TOTAL bits shifted (the
first-shifted bit of the slice is the opcode's LSB); otherwise the instruction is unknown.

Instruction class, fail-safe. The follower cannot know which of a target's instructions route
the BSR between TDI and TDO (INTEST, private test modes and some CLAMP implementations do), so
it treats every instruction as *BSR-selecting* unless it is known not to be:

====================================================== ==========================
instruction after Update-IR                            class
====================================================== ==========================
unknown (fewer than IR_TOTAL bits shifted)             BSR-selecting
opcode all ones on IR_LEN bits (BYPASS)                not BSR-selecting
opcode equal, on IR_LEN bits, to NON_BSR[n].opcode     not BSR-selecting
with NON_BSR[n].enable set (n = 0..3)
any other opcode (EXTEST, SAMPLE/PRELOAD included)     BSR-selecting
Test-Logic-Reset (entry, or synchronization)           not BSR-selecting
====================================================== ==========================

The four NON_BSR registers are the board's list of instructions that do not select the BSR
(IDCODE, USERCODE, HIGHZ, CLAMP where the target's CLAMP selects BYPASS). Their reset values come
from the configuration struct. The defaults are the reference board's: entry 0 holds the
target's IDCODE opcode (0x2) and entry 1 the opcode 0111 (0x7), both enabled, the others
disabled. Entry 1 is there for CHAIN_CHECK: the demo code's exit from the IR fill shifts one zero,
so the device nearest TDI is left holding ones with a zero at the top (0111 on IR_LEN 4) rather
than BYPASS, and the device-count fill that follows is not L bits long. On the reference target
that opcode is unassigned and so selects BYPASS; on a target where it selects the BSR, the entry
must stay disabled: the device-count fill then counts the BSR, and CHAIN_CHECK stops with a
chain-length fault when the count is known, before any Update-DR. A wrong entry can only make
the follower protect less, so the table obeys the busy and LOCK rules of the geometry registers.
EXTEST and SAMPLE/PRELOAD keep their OPCODE register, which only EXTEST_ENTER uses. The class
takes effect for the next Capture-DR: the decode may take several PCLK cycles after the Update-IR
edge, as long as it is in place before the next rising edge (at least four PCLK cycles later at
the legacy port's fastest, more with the engine).

Decode timing. The decode is a pipeline that runs all the time on the shadow, so no barrel shift
and no comparison sits in front of the class flop: the opcode slice (an IR_PRE-dependent shift of
the shadow) and the instruction-known flag are registered, then the five comparisons (all ones,
NON_BSR[0..3]) are registered as one *not BSR-selecting* result. Let ``u`` be the PCLK edge at
which the rising edge into Update-IR leaves the pin flops (the follower shows Update-IR from
``u``):

========== ==================================================================================
PCLK edge  class
========== ==================================================================================
u          BSR-selecting (the interim value: the protective one)
u + 1      the decoded class; it holds until the next Update-IR edge or Test-Logic-Reset
========== ==================================================================================

::

   PCLK      _/‾\_/‾\_/‾\_/‾\_/‾\_/‾\_
   TCK pin   _______/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾      rises at edge u
   state     =Exit1-IR=X(Update-IR)======
   class     ==(old)===X(1)X(decoded)====    decoded from edge u+1

The shadow and the bit count last change at the last Shift-IR edge, at least four PCLK cycles
before ``u``. GEOM_IR and NON_BSR are read as they stand after edge ``u - 3``: every write whose
access phase completes before that of the legacy write raising TCK counts (that write completes at
``u - 1`` and APB writes complete at most every second cycle). Both refuse writes while busy, so
engine and landing traffic always decode with settled values. The next rising edge comes at
``u + 4`` at the earliest (legacy) and the next Capture-DR two edges later, so the class is in
place with cycles to spare; the landing, which reads the class at its start, treats Update-IR as
FIVE_HIGH whatever the class.

DR count and geometry. The count is the number of shifts since Capture-DR, across Pause-DR and
Exit2-DR (saturating at 65535); it also restarts at 0 when the landing starts a safe image.
Geometry: DR_PRE bypass bits between the target and TDO (shifted first), BSR_LEN cells, DR_POST
bypass bits between TDI and the target, L = DR_PRE + BSR_LEN + DR_POST. Shift index i (0 is the
first bit shifted) lands in target cell i - DR_PRE when the count ends at L.

::

   TDI -> [DR_POST bypass bits] -> [ target BSR: cell BSR_LEN-1 ... cell 0 ] -> [DR_PRE bits] -> TDO
   shift index:                     DR_PRE+BSR_LEN-1        ...    DR_PRE     DR_PRE-1 ... 0

Overlay. During Shift-DR with a BSR-selecting class and the follower synchronized, for a shift
index in the target window whose cell has MASK set, the TDI level at the pins is SAFE[cell]. This
applies to legacy, engine and landing traffic alike.

Guard. In Exit1-DR or Exit2-DR with a BSR-selecting class and the follower synchronized, a rising
edge with TMS high would enter Update-DR. If the count is not L, the guard forces TMS low at the
pins (Exit1-DR goes to Pause-DR, Exit2-DR to Shift-DR), pulses ``guard_trip`` (recorded as a
scan-length fault by the engine, which starts the landing). No Update-DR under a BSR-selecting
instruction ever loads a misaligned image.

Enable guard (pin stage, ahead of the follower). While the enable is off the target sees the
pull-ups on TDI and TMS; a request that turns the enable on and asks for TCK high in the same
cycle would raise ``tck_eff`` exactly as TDI and TMS change to the driven levels (the request's
own, or the overlay's SAFE, or the guard's TMS 0). The pin stage therefore passes such a request
to the follower, and so to the pins, with TCK low, and keeps TCK low for as long as the request
keeps asking for it high with the enable on; a request with TCK low (or the enable off) ends the
hold, and the next request with TCK high makes the edge as usual. The enable has then been on at
the pins, with TDI and TMS driven, for at least one cycle before the edge. Every other pin bit
passes unchanged in the same cycle, so no stage is added. The follower sees the guarded request,
so it counts only edges that reach the pins, and its view loads in the guarded cycles (TCK low on
both sides). Holding the pins (busy, hand-over) never turns the enable on, and after PRESETn the
enable is off with no hold pending. Levels the pin flops take at each PCLK edge::

   PCLK edge    k        k+1      k+2      k+3      k+4
   request      oe 0     oe 1     oe 1     oe 1     oe 1
                TCK 0    TCK 1    TCK 1    TCK 0    TCK 1
   oe pin       0        1        1        1        1
   TCK pin      0        0        0        0        1        held low at k+1 and k+2
   TDI, TMS     1        driven   driven   driven   driven   (after overlay and guard)

Decision view (timing). The overlay and guard act on a registered *view* {overlay enable, overlay
value, guard enable} that is reloaded only in cycles where both the pins' and the request's
``tck_eff`` are low, and held otherwise. So TDI and TMS at the pins change only while TCK is low
(never at or after a rising edge; the enable guard keeps this when the enable turns on), the
decision for the next edge is ready before that edge, and the forced value leaves in the same
cycle the unmodified value would have. The view acts on the pins at the PCLK edge at which it
loads (no further stage). MASK and SAFE for the
current cell are prefetched into registers from the cell index, which is kept as an incremental
counter (no subtraction on the pin path). The follower needs at least two PCLK cycles between a
rising edge and the next falling edge, and two between a falling edge and the next rising edge:
every source guarantees this (legacy writes are two cycles apart, TCK_DIV_MIN is 8).

::

   PCLK    _/‾\_/‾\_/‾\_/‾\_/‾\_/‾\_/‾\_/‾\_/‾\_
   TCK     ‾‾‾‾‾‾‾\___________________/‾‾‾‾‾‾‾‾      rise at shift index i
   count   ==X=(i)=======================X(i+1)
   view    ======X(load)X(load)X(load)=X=held==      loaded while TCK low on both sides
   TDI req ==X(raw 1)===========================
   TDI pin ==X(SAFE[i-DR_PRE]=0)================      masked cell: safe value at the edge

Guard trip on a short legacy scan (L = 201, software leaves Shift-DR after 100 bits)::

   state    Shift-DR  Exit1-DR           Pause-DR   (landing takes the pins)
   TMS req  ____/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾
   TMS pin  ____/‾‾‾‾‾‾\___________________          forced low while the view has guard
   TCK      _/‾\___/‾\_____/‾\____
   trip                     ^ guard_trip, fault scan length, landing starts

5. Safe landing
===============

Started by any fault (through the engine), by ABORT, by TAP_RESET, by the guard, and once after
PRESETn when ``resync_en`` is set. While it runs the block is busy. It ends with TCK low, the TAP
in Test-Logic-Reset, the follower synchronized and the class not BSR-selecting. The landing waits
for the engine's driver to be idle (a WE# strobe in progress completes its width and hold, so WE#
never shows a runt pulse), then drives the pins with the tick timing of section 2; its first
tick is a fall tick, so a TCK left high is first brought low. Edges that shift nothing carry
TDI 1.

The case is chosen from the follower when the landing starts:

================================== =========================================================
follower at start                  sequence
================================== =========================================================
not synchronized                   UNKNOWN
DR body (Capture-DR .. Exit2-DR)   DR_IMAGE
and BSR-selecting class
IR body (Capture-IR .. Exit2-IR)   IR_FILL
any other state                    FIVE_HIGH
================================== =========================================================

FIVE_HIGH: five TMS-high edges. From Test-Logic-Reset, Run-Test/Idle, Select-DR, Select-IR,
Update-DR and Update-IR this passes no update; from the DR body under a non-BSR instruction it
passes Update-DR of a bypass or IDCODE register, which drives no pins.

DR_IMAGE: reach Shift-DR without Update-DR: TMS per state Capture-DR 0, Exit1-DR 0, Pause-DR 1,
Exit2-DR 0 (Exit1-DR and Exit2-DR never get TMS 1). Then the safe image, L bits, with
``image_start`` pulsed at its first fall tick (the follower's count restarts, so the image's L
bits align it): bit i is 0 in the bypass bits, SAFE[i - DR_PRE] in the window, TMS high on bit
L-1. Then five TMS-high edges: Exit1-DR, Update-DR (loads the safe image), Select-DR, Select-IR,
Test-Logic-Reset. Masked cells are also forced by the overlay. Edges: navigation + L + 5.

IR_FILL: reach Shift-IR: Capture-IR 0, Exit1-IR 0, Pause-IR 1, Exit2-IR 0. Shift IR_TOTAL ones
(BYPASS in every device), TMS high on the last; five TMS-high edges. Update-IR loads BYPASS.

UNKNOWN (after PRESETn; safe from every start state; overlay and guard are off, so the stream
carries the safe values itself, with the free bypass bits 1):

1. two TMS-low edges: every state falls into Run-Test/Idle, Shift-DR, Pause-DR, Shift-IR or
   Pause-IR (no update is passed);
2. TMS 1, 0, 0: Run-Test/Idle joins Shift-DR; Shift-DR parks in Pause-DR; Pause-DR moves to
   Shift-DR; Shift-IR parks in Pause-IR; Pause-IR moves to Shift-IR;
3. image A: L bits (1 in bypass bits, SAFE in the window), TMS high on the last, then one
   TMS-low edge: those shifting park in Pause-DR (or Pause-IR) holding image A; those paused move
   to Shift-DR (or Shift-IR) through Exit2 without an update;
4. image B (same bits), TMS high on the last, then five TMS-high edges to Test-Logic-Reset.

Edges: 2 + 3 + (L + 1) + (L + 5) = 2L + 11 (413 at L = 201).

Proof over the sixteen start states (after step 1 / after step 2 / what passes an update):

================= ============ ============ ==================================================
start state       after 1      after 2      update passed, with
================= ============ ============ ==================================================
Test-Logic-Reset  Idle         Shift-DR     step 4: Update-DR with image A (shifted in 3, parked)
Run-Test/Idle     Idle         Shift-DR     same
Select-DR         Shift-DR     Pause-DR     step 4: Update-DR with image B (shifted in 4)
Capture-DR        Shift-DR     Pause-DR     same
Shift-DR          Shift-DR     Pause-DR     same
Exit1-DR          Pause-DR     Shift-DR     step 4: Update-DR with image A
Pause-DR          Pause-DR     Shift-DR     same
Exit2-DR          Shift-DR     Pause-DR     step 4: Update-DR with image B
Update-DR         Idle         Shift-DR     image A
Select-IR         Shift-IR     Pause-IR     step 4: Update-IR with the tail of image B
Capture-IR        Shift-IR     Pause-IR     same
Shift-IR          Shift-IR     Pause-IR     same
Exit1-IR          Pause-IR     Shift-IR     step 4: Update-IR with the tail of image A
Pause-IR          Pause-IR     Shift-IR     same
Exit2-IR          Shift-IR     Pause-IR     tail of image B
Update-IR         Idle         Shift-DR     image A
================= ============ ============ ==================================================

Every Update-DR passed holds a full L-bit safe image. Residual, plainly: a start in the IR
column passes Update-IR with the last IR_TOTAL bits of the image as instruction, and that
instruction is active for three edges (Update-IR, Select-DR, Select-IR) before Test-Logic-Reset.
If it is EXTEST, the target drives its pins from its update latches (whatever they held before
reset) for those three TCK periods; no Update-DR happens. The last IR_TOTAL bits are the DR_POST
bypass bits (ones, so BYPASS) and then the top cells of the window; with DR_POST >= IR_TOTAL the
instruction is all ones (BYPASS) and the residual is gone.

Assumption, plainly: the proof treats the chain as one TAP. It holds when every device is in the
same TAP state (they share TCK and TMS, so they stay in step unless one is reset on its own) and the
devices other than the target hold instructions whose registers match the geometry (BYPASS, as
every IR scan of this block leaves them). If the devices start in different states, a device
upstream of the target may be paused while the target shifts; the target then shifts in the
pull-up's ones and the closing Update-DR can load non-safe values into masked cells. No TMS/TDI
sequence can prevent that without TRST; it is listed in the known issues.

6. Scan engine
==============

6.1 TAP driver primitives
-------------------------

The engine expands an operation into primitives; the driver executes one at a time and has a
one-deep holding register. A primitive held when the active one makes its last rising edge starts
at the next tick, so no TCK period is lost. From idle, the driver waits ``DpLatency`` (3) cycles
after taking a primitive, then starts at the next tick; a SHIFT that becomes active at the end of a
STROBE's hold waits the same, so it may start one tick later (the engine always puts a TMS run
between a strobe and a shift). Two shifts back to back start the datapath one cycle after the first
shift's last advance.

========= ===========================================================================
primitive behaviour
========= ===========================================================================
TMS run   ``count`` (1..16) edges; TMS of edge j is ``tms_bits[j]``; TDI held (the pins' level),
          0 or 1 as ``tms_tdi`` says.
SHIFT     ``count`` bits (1..65535); TDI of each bit from the datapath; TMS low except the last
          bit when ``tms_last``; TDO sampled before each rising edge and passed to the datapath
          with ``advance``. With ``stop_on_one`` it ends after the edge whose sampled TDO is 1
          (that edge is made), reporting ``stopped_on_one``.
STROBE    at its fall tick TCK goes (or stays) low; then STROBE_SETUP cycles, WE# low for
          STROBE_WIDTH cycles, WE# high for STROBE_HOLD cycles. ``strobe_end`` pulses when WE#
          returns high. The next primitive starts at the first tick more than
          STROBE_SETUP + STROBE_WIDTH + STROBE_HOLD cycles after the strobe's fall tick.
WAIT      ``count`` ticks with TCK low.
========= ===========================================================================

If no primitive is held at the active one's last rising edge, the driver makes one more fall
tick (TCK low, TMS and TDI unchanged) and goes idle. ``flush`` drops the held primitive and stops
the active one at once, except a STROBE, which completes.

6.2 Datapath sources
--------------------

For SHIFT the datapath gives the TDI bit of position i and consumes the TDO bit of position i.

=============== ================================================ ===================================
source          TDI of position i                                TDO of position i
=============== ================================================ ===================================
SrcZero/SrcOne  0 / 1                                            --
SrcIr           ones; in the target slice i in [IR_PRE,          positions 0 and 1 must read 1, 0
                IR_PRE+IR_LEN): opcode bit i - IR_PRE            (``ir_capture_ok``)
SrcRaw          WIMG[i] for i < BSR_LEN, else 0                  CAPTURE[i] for i < BSR_LEN
SrcBsrTemplate  bypass 0; window: WIMG[c], c = i - DR_PRE        window: CAPTURE[c]
SrcBsrWrite     bypass 0; window by MAP[c]: template WIMG[c],    window: CAPTURE[c]
                address bit k, data bit k
SrcBsrRead      bypass 0; window by MAP[c]: template RIMG[c],    window: CAPTURE[c]; data cells
                address bit k, data cells RIMG[c]                give read_data bit k
SrcIdcode       0                                                IDCODE[i / 32] bit i mod 32
=============== ================================================ ===================================

Cell map entry (8 bits): [7:6] kind (0 template, 1 address bit, 2 data bit, 3 template),
[5:0] bit index k. ``read_data`` is cleared at the start of an SrcBsrRead shift, the IDCODE words
at the start of an SrcIdcode shift. Results are valid ``DpLatency`` cycles after the last advance.

6.3 Operations
--------------

Operations start from a parked TAP (follower synchronized, in Test-Logic-Reset or Run-Test/Idle),
except TAP_RESET and ABORT, which start anywhere. An operation started in Test-Logic-Reset first
makes one TMS-low edge into Run-Test/Idle (TDI held); CHAIN_CHECK does not (its trace starts with
a reset). Operations end parked in Run-Test/Idle, except TAP_RESET (Test-Logic-Reset). In TMS runs
TDI is held, except in CHAIN_CHECK (TDI 0, as the demo code's ``JTAG_clock(TMS)``).

Notation: ``TMS 1,0,0`` is a TMS run; ``SHIFT n src`` a shift with TMS high on the last bit.
A *DR scan* is ``TMS 1,0,0; SHIFT n src; TMS 1,0`` = n + 5 edges (the post's ``JTAG_DR_Scan``:
Run-Test/Idle, Select-DR, Capture-DR, Shift-DR ... Exit1-DR, Update-DR, Run-Test/Idle). An *IR
scan* is ``TMS 1,1,0,0; SHIFT IR_TOTAL SrcIr; TMS 1,0`` = IR_TOTAL + 6 edges.

============== ============================================================== ===============
operation      sequence                                                       reference
============== ============================================================== ===============
TAP_RESET      the landing (its case from the follower); ends in              JTAG_reset's
               Test-Logic-Reset                                               first five
                                                                              clocks (parked)
IR_SCAN        IR scan of IR_OPERAND; fault stuck TDO unless ir_capture_ok    post style
DR_SCAN        DR scan of SCAN_LEN bits, SrcRaw (capture kept)                JTAG_DR_Scan,
                                                                              replace = 1
EXTEST_ENTER   IR scan of SAMPLE/PRELOAD; DR scan L bits SrcBsrTemplate;      as left
               IR scan of EXTEST
BUS_WRITE      DR scan L bits SrcBsrWrite (FLASH_ADDR, FLASH_WDATA); STROBE   i386_WriteCycle
BUS_READ       DR scan L SrcBsrRead (drives address, OE#); DR scan L          two
               SrcBsrRead (captures data) -> FLASH_RDATA                      JTAG_DR_Scan,
                                                                              replace = 1
PROGRAM_WORD   bus writes (BASE+UNLOCK_ADDR1, CMD1), (BASE+UNLOCK_ADDR2,      FLASH_AMD\_
               CMD2), (BASE+UNLOCK_ADDR3, CMD3), (FLASH_ADDR, FLASH_WDATA);   ProgramBlock
               then data polling when POLL_CTRL.enable                        (one word)
PROGRAM_BLOCK  for w in 0 .. ceil(BYTE_COUNT/2)-1: program FIFO word w at     FLASH_AMD\_
               FLASH_ADDR + w as PROGRAM_WORD; an odd count's last word is    ProgramBlock
               {0xFF, low byte of the entry}. The first word is popped when
               the block starts (after the bus writes that come first, an
               owed bypass reset or the bypass entry: at the end of the last
               one's shift), each further word at the end of the last shift
               before it: the data write's without polling, the verify
               read's with polling. An empty FIFO stalls the block there
               (STATUS[5]) and the TAP stops in Run-Test/Idle before the
               word, so STATUS[23:16] shows a free entry one or two
               primitives (the exit edges, the strobe) before the word's
               first edge. Stopped by a fault or ABORT, it empties the FIFO
CHAIN_CHECK    the demo code's JTAG_Scan, then TMS 1,1,0 to Run-Test/Idle     JTAG_Scan +
                                                                              park
SECTOR_ERASE   bus writes (BASE+UNLOCK_ADDR1, CMD1), (BASE+UNLOCK_ADDR2,      six
               CMD2), (BASE+UNLOCK_ADDR3, ERASE_SETUP), (BASE+UNLOCK_ADDR1,   i386_Write-
               CMD1), (BASE+UNLOCK_ADDR2, CMD2), (FLASH_ADDR, ERASE_SECTOR);  Cycle calls
               then erase polling (always)
CHIP_ERASE     the same, the sixth bus write (BASE+UNLOCK_ADDR3, ERASE_CHIP)  as above
ABORT          stops the operation at once (but for the word command below);  --
               the landing. An operation cut by ABORT leaves CAPTURE and the
               IDCODE words undefined (partly shifted); FLASH_RDATA and the
               counters keep what their rules (6.4) gave before the ABORT
============== ============================================================== ===============

Unlock bypass. With POLL_CTRL.bypass set, PROGRAM_BLOCK enters unlock bypass once with bus
writes (BASE+UNLOCK_ADDR1, CMD1), (BASE+UNLOCK_ADDR2, CMD2), (BASE+UNLOCK_ADDR3, BYPASS_ENTRY);
programs each word with two bus writes, (its address, CMD3 = 0xA0) then (its address, the word),
and the usual data polling; and leaves with (BASE, BYPASS_RESET1 = 0x90), (BASE, BYPASS_RESET2 =
0x00). PROGRAM_WORD never uses the bypass.

PROGRAM_BLOCK in unlock bypass, edge by edge (a bus write is ``DR scan L SrcBsrWrite; STROBE``,
L + 5 edges and one strobe; w counts the words from 0)::

   [TMS 0]                        only when started in Test-Logic-Reset
   [bus write x2: bypass reset]   only while the bypass reset is owed (below)
   entry     bus write x3         (BASE+UNLOCK_ADDR1, CMD1), (BASE+UNLOCK_ADDR2, CMD2),
                                  (BASE+UNLOCK_ADDR3, BYPASS_ENTRY)
   per word  pop                  made at the end of the last shift before the word (of the
                                  entry's last write, of the data write without polling, of
                                  the verify read with polling); an empty FIFO stalls the block
                                  there, and the TAP stops in Run-Test/Idle before the word,
                                  TCK stopped
             bus write x2         (FLASH_ADDR+w, CMD3), (FLASH_ADDR+w, word)
             data polling         when POLL_CTRL.enable, as for PROGRAM_WORD
   exit      bus write x2         (BASE, BYPASS_RESET1), (BASE, BYPASS_RESET2)

The entry is made before the first pop, the exit after the last word's polling; an odd count's
last word is {0xFF, low byte} as in the normal mode. Per word in unlock bypass: two DR scans of
206 edges = 412 rising edges, plus two strobes. Computed as for PROGRAM_WORD (8340 PCLK cycles a
bus cycle at TCK_DIV 20 with the default strobe, 8304 from a scan's first rising edge to WE#
rising at the end of its strobe): from the first rising edge of the word's first scan to WE#
rising at the end of its second strobe is 8340 + 8304 = 16 644 PCLK cycles = 416.1 TCK periods
(target: at most 425 in edges and in wall time, section 11). The entry, the exit and the bypass
reset belong to no word: the word counters and the per-word figures leave them out. With
POLL_CTRL.enable clear, a word's data write is followed by the next word's first write after one
bus cycle (L + 5 edges and a strobe: 20.9 µs at TCK_DIV 20, 8.4 µs at TCK_DIV 8) instead of three
in the normal mode, so the flash's word program time must fit in one bus cycle; with polling on,
the engine waits for it.

Bypass on a fault or ABORT. The landing starts at once, as for every fault: the engine never
delays it to send the bypass reset (with the TAP in Test-Logic-Reset the BSR no longer drives
the bus, so no bus cycle could be made anyway). The flash may then still be in unlock bypass.
The engine keeps a *bypass owed* flag (STATUS[24]): set at the first bus write of the entry,
cleared when the second reset bus write's strobe ends, cleared by PRESETn. While it is set, the
next PROGRAM_WORD, PROGRAM_BLOCK, SECTOR_ERASE or CHIP_ERASE starts with the two reset bus
writes, and only then makes its own cycles (software must have run EXTEST_ENTER again, as after
every landing). A reset sent to a flash that had left the bypass is harmless: 0x90 and 0x00
without unlock cycles are ignored by the command decoder of an AMD-style flash. BUS_WRITE and
BUS_READ do not send it (they are software's raw cycles).

Exactly: the flag is set when the first primitive of the entry (the TMS run of its first scan) is
handed to the driver, before any edge of it, and cleared when WE# rises at the end of the second
reset write's strobe. A fault or ABORT that stops the operation during that strobe lets the
strobe complete (section 6.1) but leaves the flag set: the reset is sent once more, harmlessly.
The two reset writes come after the TMS-low edge out of Test-Logic-Reset and before the
operation's first own cycle. A bypass PROGRAM_BLOCK does not clear the flag at the end of its
reset writes: its entry follows at once and owes the reset again (the entry's first primitive may
already be with the driver when the last reset strobe ends), so the flag stays set from the
reset writes through the entry. Their edges count in FAULT_TCK but in no counter of 6.4.

The word command is not split by ABORT. An AMD-style flash takes the bus write that follows
the program command (CMD3 = 0xA0) as the word to program, whatever its address and data: a word
cut between its CMD3 write and its data write would make the next operation's first bus write
(an unlock cycle, or the owed bypass reset) program the flash, silently. So an ABORT accepted
from the moment the first primitive of a word's CMD3 bus write is handed to the driver (the
third write of a normal word, the first of a word in unlock bypass) until WE# rises at the end
of that word's data write takes effect at that WE# rising edge: the engine completes the data
bus write (its scan and its strobe), makes no polling, and then starts the landing as for any
ABORT. An ABORT whose access phase completes at the PCLK edge at which WE# rises at the end of
the data write is still inside the window: the word counts in no counter. An ABORT outside that
window stops the operation at once. A delayed ABORT takes effect at the first data write's WE#
rising edge after it: when the next word's first primitive was already handed to the driver
during that strobe (queued one ahead, unlock bypass without polling), the flush drops it before
its first rising edge. Until the ABORT takes effect, STATUS and CMD show the program operation.
The delay is at most one bus write: L + 5 edges and a strobe, 8340 PCLK cycles (20.9 µs) at
TCK_DIV 20. Faults cannot arise inside the window (a bus write makes no check, and
the engine's own scans are L bits long, so the guard does not trip); PRESETn cannot be held off,
and a reset inside the window leaves the flash waiting for its word (known issues). The word so
completed counts in no counter of 6.4 (it was not polled), and the flash holds it.

Erase polling (the same read scans as data polling, at the erased address: FLASH_ADDR for a
sector, BASE for the chip)::

   scan                                  # drives address and OE#
   loop:
     scan -> s
     if s[7] == 1: goto verify           # DQ7 reads 0 while the erase runs
     if s[5] == 1:
        scan -> s
        if s[7] == 1: goto verify
        fault flash error
     if poll edges >= ERASE_POLL_MAX: fault erase poll timeout
   verify:
     scan -> v
     if v != all ones (on flash_data_w bits): fault flash error

SECTOR_ERASE and CHIP_ERASE, edge by edge::

   [TMS 0]                        only when started in Test-Logic-Reset
   [bus write x2: bypass reset]   only while the bypass reset is owed
   bus write x6                   the table below: 6·(L + 5) edges (1236 at L = 201), 6 strobes
   erase polling                  always (POLL_CTRL.enable does not apply)

===== ======================================= ==================================
cycle address                                 data
===== ======================================= ==================================
1     BASE+UNLOCK_ADDR1                       CMD1 (0xAA)
2     BASE+UNLOCK_ADDR2                       CMD2 (0x55)
3     BASE+UNLOCK_ADDR3                       ERASE_SETUP (0x80)
4     BASE+UNLOCK_ADDR1                       CMD1
5     BASE+UNLOCK_ADDR2                       CMD2
6     sector: FLASH_ADDR; chip:               sector: ERASE_SECTOR (0x30);
      BASE+UNLOCK_ADDR3                       chip: ERASE_CHIP (0x10)
===== ======================================= ==================================

Command bytes drive data bits 7..0 of the data-mapped cells, the bits above them 0 (as the unlock
cycles of PROGRAM_WORD); FLASH_WDATA is not used. Erase polling is data polling with d = all ones
(DQ7 reads 0 while the embedded erase runs), at FLASH_ADDR for a sector and at BASE for the chip,
bounded by ERASE_POLL_MAX instead of POLL_MAX: erase poll edges count from the first polling
scan's first edge, and polling stops at the first status scan that ends at or after
ERASE_POLL_MAX edges (erase poll timeout). The checks are made where data polling makes them, when
a status or verify scan's shift ends, with the TAP in Exit1-DR: a flash error (the DQ5 rule, or a
verify read other than all ones) or the timeout skips the exit edges, and the landing starts from
Exit1-DR (the DR_IMAGE case under EXTEST). The operation ends parked in Run-Test/Idle after the
verify read.

ERASE_POLL_MAX reset value (``erase_poll_max_rst``): 2·10^9 edges, 200 s at TCK_DIV 20 (10 MHz
TCK; the bound is met to within one status scan of 206 edges, 20.6 µs), 80 s at TCK_DIV 8.
A 64-Mbit AMD-style NOR flash has 128 sectors of 32 Kwords. The "Am29LV641GH/L / Am29LV640GU
64 Megabit (4 M x 16-Bit) CMOS 3.0 Volt-only Uniform Sector Flash Memory with VersatileI/O
Control" data sheet (Distinctive characteristics, program and erase performance) gives a sector
erase time of 0.6 s typical for each 32-Kword sector. Taking a whole-chip erase as about the sum
of its sectors (an estimate: the chip-erase row was not read), 128 × 0.6 s ≈ 77 s typical fits
200 s at TCK_DIV 20 with a factor 2.6 to spare,
and a sector erase (6·10^6 edges at 10 MHz) fits with a wide margin. The data sheets' maximum
chip-erase times (worst temperature, voltage and cycling) were not found in the sources consulted:
where a part's maximum at the board's TCK passes the bound, software raises ERASE_POLL_MAX (up to
2^32 − 1 edges, 429 s at 10 MHz) or TCK_DIV.

Per programmed word: four DR scans of 206 edges = 824 rising edges, plus four strobes. With the
default strobe (4 + 80 + 4 cycles) and TCK_DIV 20, a bus cycle takes 8340 PCLK cycles (the strobe
starts at the fall tick after the scan, and the next scan at the first tick after its hold); from
the first rising edge of the first scan to WE# rising at the end of the fourth strobe is
33 324 PCLK cycles = 833.1 TCK periods (target: at most 850).

Data polling (AMD data-polling algorithm over read scans at FLASH_ADDR; d is the word)::

   scan                                  # drives address and OE#
   loop:
     scan -> s                           # s: data-mapped cells of this scan's capture
     if s[7] == d[7]: goto verify
     if s[5] == 1:
        scan -> s
        if s[7] == d[7]: goto verify
        fault flash error
     if poll edges >= POLL_MAX: fault poll timeout
   verify:
     scan -> v
     if v != d (on flash_data_w bits): fault flash error

Every scan is a DR scan of L bits, SrcBsrRead. Poll edges count from the first polling scan's
first edge (the scan that drives the address). Checks on a scan's captured bits (DQ7/DQ5, the
verify read, the timeout, the IR capture pattern, the IDCODE bit 0) are made when its shift ends,
with the TAP in Exit1-DR (Exit1-IR; Shift-IR or Shift-DR for the chain-check fills): a fault there
skips the scan's exit edges and the landing starts from that state. So polling stops at the first status scan that ends at or
after POLL_MAX edges. Polling edges are excluded from the per-word figures.

Check timing (400 MHz). No decision of the engine's state machine takes a wide compare or an add
in the cycle that uses it: the decisions read flops computed a cycle ahead. The datapath's results
are valid ``DpLatency`` (3) cycles after the shift's last advance, which comes with the driver's
done; the read-data compares (DQ7 against d[7], DQ5, the verify read against d on flash_data_w
bits) and the IDCODE bit-0 check are registered in that cycle, and the check fires one cycle
later, four cycles after the done, as before. The fill counts are compared when the fill's done
comes, and the fill check fires the next cycle. The poll edge count is compared with its bound
(POLL_MAX or ERASE_POLL_MAX, less the two exit edges) into a flop two cycles after each edge, long
before the check. The address sums FLASH_BASE + UNLOCK_ADDRn and the next word's address
FLASH_ADDR + w are registered before the bus write that needs them is staged. The driver's next
tick after a shift's last rising edge comes TCK_DIV ≥ 8 PCLK cycles later, so a fault (flush one
cycle after the check) still stops it in Exit1-DR (or Shift-IR, Shift-DR for the fills), before
any exit edge.

CHAIN_CHECK, edge by edge (the demo code's routines; ``clock(x)`` is ``JTAG_clock``: TMS and TDI
from x, TDO read before the edge; MAX = MAX_CHAIN)::

   JTAG_reset       clock(TMS) x5, clock(0), clock(TMS)            -> Select-DR
   EnterShiftIR     clock(TMS), clock(0), clock(0)                 -> Shift-IR
   IR length        clock(0) x MAX; then clock(TDI) until TDO read 1 before the edge (that edge
                    is made), at most MAX edges; IR length = ones before the one
   ExitShift        clock(TMS) x3                                  -> Select-DR (shifts one 0)
   EnterShiftDR     clock(0) x2                                    -> Shift-DR
   device count     as IR length, in DR
   ExitShift        clock(TMS) x3                                  -> Select-DR
   JTAG_reset       clock(TMS) x5, clock(0), clock(TMS)            -> Select-DR
   ReadDR           clock(0) x2, then 32·n bits SrcIdcode (TMS on the last), clock(TMS) x2
   park             TMS 1,1,0 (TDI 0)                              -> Run-Test/Idle

Checks: a fill whose first read is 1 (TDO one right after the zero flush), or that reads no one
within MAX edges, is a stuck-TDO fault. IR length other than IR_TOTAL, or device count other than
DR_PRE + DR_POST + 1, is a chain-length fault (raised when the count is known; no IDCODE read).
An IDCODE word with bit 0 clear is an IDCODE fault (after the read). IDCODE d is the d-th 32 bits
from TDO (device 0 is nearest TDO).

6.4 Counters
------------

CNT_WORD_TCK: rising edges of the last word's four bus writes. CNT_WORD_PCLK: PCLK cycles from
the first rising edge of the last word's first scan to WE# rising at the end of its fourth
strobe. CNT_POLL_TCK: rising edges of the last word's polling (including the verify read).
CNT_WORDS: words completed by the last PROGRAM command. In unlock-bypass block programming the
word counters cover the word's two bus writes (412 edges at the defaults). CNT_ERASE_POLL: rising
edges of the last erase's polling, including the verify read.

The word counters end at the word's data strobe (the fourth, or the second in unlock bypass), and
CNT_WORD_PCLK starts at the first rising edge of the word's first bus write; the bypass entry,
exit and reset writes count in no counter. CNT_WORDS counts a word when its verify read's exit
edges are made (with POLL_CTRL.enable clear: when its data strobe ends), in both modes, and is
cleared when PROGRAM_WORD or PROGRAM_BLOCK starts. CNT_ERASE_POLL is cleared when SECTOR_ERASE or
CHIP_ERASE starts and loaded when its verify read's exit edges are made, so an erase that faults
leaves 0; erases change none of the word counters, and programming leaves CNT_ERASE_POLL alone.

7. Registers
============

Byte offsets in a 4 KiB window; all registers 32 bits; reserved bits read 0 and ignore writes.
PADDR[1:0] are ignored: a byte address selects its word, PSTRB its lanes.
RW registers take their reset values from the configuration struct.

======= ================ ====== ===================================================== =============
offset  name             access fields                                                reset
======= ================ ====== ===================================================== =============
0x000   LEGACY           RW     [7:0] DATA, [15:8] STATUS (RO), [23:16] CONTROL       0
0x004   ID               RO     0x4653_0001                                           --
0x008   BUILD0           RO     [15:0] BSR_LEN, [31:16] MAX_CHAIN                     --
0x00C   BUILD1           RO     [7:0] ir_shadow_w, [15:8] idcode_depth,               --
                                [23:16] fifo_depth, [31:24] tck_div_min
0x010   BUILD2           RO     [7:0] flash_addr_w, [15:8] flash_data_w               --
0x014   TCK_DIV          RW     [15:0]; below tck_div_min: PSLVERR                    20
0x018   SETTLE           RW     [15:0] PCLK cycles                                    8
0x01C   STROBE_SETUP     RW     [15:0] PCLK cycles                                    4
0x020   STROBE_WIDTH     RW     [15:0] PCLK cycles; 0: PSLVERR                        80
0x024   STROBE_HOLD      RW     [15:0] PCLK cycles                                    4
0x028   POLL_MAX         RW     [31:0] TCK edges; 0: PSLVERR                          4096
0x02C   POLL_CTRL        RW     [0] polling enable, [1] unlock bypass for             1, 0
                                PROGRAM_BLOCK
0x030   LOCK             RW1S   [0] lock: MASK, SAFE, GEOM_DR, GEOM_IR, OPCODE,       0
                                NON_BSR and LOCK itself refuse writes until PRESETn
0x034   CMD              W/R    [3:0] operation: 1 TAP_RESET, 2 IR_SCAN, 3 DR_SCAN,   0
                                4 EXTEST_ENTER, 5 BUS_WRITE, 6 BUS_READ,
                                7 PROGRAM_WORD, 8 PROGRAM_BLOCK, 9 CHAIN_CHECK,
                                10 SECTOR_ERASE, 11 CHIP_ERASE, 15 ABORT; 0 (none),
                                12 to 14 and a write without PSTRB[0] are unknown
                                (PSLVERR); reads the current or last operation.
                                FAULT_OP and STATUS[15:12] use the same codes
0x038   STATUS           RO     [0] busy, [1] engine busy: an operation runs, or the  --
                                landing that a fault (a legacy guard trip too),
                                ABORT or TAP_RESET started has not ended (it clears
                                a cycle after [2]); the landing after PRESETn does
                                not set it; [2] landing active, [3] synchronized,
                                [4] BSR class, [5] stalled, [6] fault latched,
                                [7] locked, [11:8] TAP state: 0 Test-Logic-Reset
                                (also while not synchronized), 1 Run-Test/Idle,
                                2 to 8 Select-DR to Update-DR, 9 to 15 Select-IR to
                                Update-IR (the order of the table in section 5),
                                [15:12] operation, read as CMD: the current or last
                                operation (legacy traffic, a legacy guard trip
                                included, leaves it), [23:16] FIFO level, [24]
                                unlock bypass reset still owed
0x03C   FAULT            W1C    [6:0] cause: 0 stuck TDO, 1 chain length, 2 IDCODE,   0
                                3 poll timeout, 4 flash error, 5 scan length,
                                6 erase poll timeout
0x040   FAULT_OP         RO     [3:0] operation at the first latched fault             0
0x044   FAULT_POS        RO     [15:0] shift position at the fault: the bits of the   0
                                operation's last shift (for a check at a shift's
                                end, the bits shifted; for a guard trip after a DR
                                scan, the DR count); for a guard trip by legacy or
                                landing traffic, the DR count
0x048   FAULT_TCK        RO     [31:0] rising edges since the operation started; 0    0
                                for a fault raised by legacy traffic
0x04C   IRQ_EN           RW     [0] done, [1] fault                                   0
0x050   IRQ_STATUS       W1C    [0] done, [1] fault                                   0
0x054   GEOM_DR          RW     [15:0] DR_PRE, [31:16] DR_POST                        0, 0
0x058   GEOM_IR          RW     [7:0] IR_PRE, [15:8] IR_LEN, [23:16] IR_POST          0, 4, 0
0x05C   OPCODE           RW     [15:0] EXTEST, [31:16] SAMPLE/PRELOAD                 0x0, 0x1
0x060   IR_OPERAND       RW     [15:0] opcode for IR_SCAN                             0
0x064   SCAN_LEN         RW     [15:0] bits for DR_SCAN                               0
0x068   FLASH_BASE       RW     base word address of the unlock cycles                0
0x06C   UNLOCK_ADDR1     RW     offset of cycle 1                                     0x555
0x070   UNLOCK_ADDR2     RW     offset of cycle 2                                     0x2AA
0x074   UNLOCK_ADDR3     RW     offset of cycle 3                                     0x555
0x078   UNLOCK_CMD       RW     [7:0] cycle 1, [15:8] cycle 2, [23:16] cycle 3        0xA055AA
0x07C   FLASH_ADDR       RW     word address (bus cycle, word, block start)           0
0x080   FLASH_WDATA      RW     data word (bus write, word program)                   0
0x084   FLASH_RDATA      RO     last bus read, loaded at the end of BUS_READ's data   0
                                shift; polling scans do not load it
0x088   BYTE_COUNT       RW     [15:0] block program bytes                            0
0x08C   FIFO_PUSH        WO     [15:0] pushes the word of the enabled lanes           --
                                (disabled lanes 0) on every write, PSTRB 0
                                included; full: PSLVERR; reads 0
0x090   CHAIN_MEAS       RO     [15:0] IR length, [31:16] devices: cleared when       0
                                CHAIN_CHECK starts, each loaded when its fill's
                                count is known (also for a chain-length fault); a
                                stuck-TDO fill, or a fault or ABORT before the
                                fill's count, leaves it 0
0x094   CNT_WORD_TCK     RO     see 6.4                                               0
0x098   CNT_WORD_PCLK    RO                                                           0
0x09C   CNT_POLL_TCK     RO                                                           0
0x0A0   CNT_WORDS        RO                                                           0
0x0A4   CNT_ERASE_POLL   RO     rising edges of the last erase's polling               0
0x0C0+  IDCODE[d]        RO     d < idcode_depth, at 0x0C0 + 4·d                       0
0x100+  NON_BSR[n]       RW     n < 4, at 0x100 + 4·n: [15:0] opcode, [16] enable     non_bsr_*_rst
                                (locked by LOCK)
0x110   ERASE_CMD        RW     [7:0] erase setup, [15:8] sector erase,               0x103080
                                [23:16] chip erase
0x114   BYPASS_CMD       RW     [7:0] bypass entry, [15:8] bypass reset 1,            0x009020
                                [23:16] bypass reset 2
0x118   ERASE_POLL_MAX   RW     [31:0] TCK edges; 0: PSLVERR                          2·10^9
0x200+  WIMG             RW     write image, bit b of word w is cell 32·w + b         0
0x280+  RIMG             RW     read image                                            0
0x300+  MASK             RW     gate-pin cells (locked by LOCK)                       mask_rst
0x380+  SAFE             RW     safe values (locked by LOCK)                          safe_rst
0x400+  CAPTURE          RO     last capture                                          0
0x800+  MAP              RW     cell map, byte j of word w is cell 4·w + j            0
======= ================ ====== ===================================================== =============

Window words exist for cells below BSR_LEN (ceil(BSR_LEN/32) words, MAP ceil(BSR_LEN/4));
further words are unmapped. Bits of cells at or above BSR_LEN read 0.

Read timing. The other registers' read data is gathered in the setup phase into a register, and
word 0 and STATUS are read in the completing cycle (section 3). Window reads are registered in the
store: the setup phase sends one read request for the word, and the access phase completes
(PREADY, PRDATA the store's word) in the cycle the store answers. The store answers every request
exactly once, one cycle later when the array is flops (the default build: window reads are
zero-wait-state), later when a RAM port is busy (the access phase waits). An unmapped window word
sends no request and ends with PSLVERR at once.

::

   PCLK      _/‾\_/‾\_/‾\_/‾\_
   PSEL      __/‾‾‾‾‾‾‾\______
   PENABLE   ______/‾‾‾\______
   read      __/‾‾‾\__________      request in the setup phase
   rvalid    ______/‾‾‾\______      the store's answer (flops: the next cycle)
   PREADY    ______/‾‾‾\______      PRDATA = the store's word

PSLVERR (the transfer has no effect on any state):

* an unmapped address, for reads and writes; a write to a read-only register (word 0's status
  lane excepted);
* any write while busy (engine busy, landing active, or a guard trip this cycle), except CMD with
  ABORT, IRQ_STATUS and FIFO_PUSH;
* FIFO_PUSH when the FIFO is full;
* CMD: an unknown operation; any operation but ABORT while a fault is latched; an operation other
  than TAP_RESET and ABORT when the TAP is not parked; DR_SCAN with SCAN_LEN 0 or above
  MAX_CHAIN; PROGRAM_BLOCK with BYTE_COUNT 0;
* operands out of range: TCK_DIV below tck_div_min; STROBE_WIDTH 0; POLL_MAX 0; ERASE_POLL_MAX 0;
  GEOM_DR with
  DR_PRE + BSR_LEN + DR_POST above MAX_CHAIN or DR_PRE + DR_POST + 1 above idcode_depth; GEOM_IR
  with IR_LEN below 2 or above 16, or IR_PRE + IR_LEN + IR_POST above ir_shadow_w;
* a write to a locked register.

ABORT while idle starts the landing (a way to bring the TAP to a safe state). ABORT while the
landing already runs is accepted and changes nothing. An ABORT changes nothing until STATUS[0]
clears after a landing: from the moment the landing is due (a fault or an ABORT has stopped the
operation, TAP_RESET or a legacy guard trip has started one, PRESETn has ended) until then.

``irq_o = |(IRQ_STATUS & IRQ_EN)``. IRQ_STATUS.done is set when an operation ends without a fault
(ABORT included); IRQ_STATUS.fault when a fault is latched.

8. Faults
=========

Each fault latches its cause bit in FAULT (with FAULT_OP, FAULT_POS, FAULT_TCK for the first
fault while FAULT is clear), stops the operation, starts the landing and raises IRQ_STATUS.fault;
the block is then idle in Test-Logic-Reset with the pins back with the legacy registers. A
PROGRAM_BLOCK stopped by a fault or ABORT empties the FIFO (the cycle after it stops; a word
pushed until then is lost, later pushes stay).

============== =================================================================================
fault          detected when
============== =================================================================================
stuck TDO      chain check: TDO one after the zero flush, or no one within MAX_CHAIN; IR_SCAN and
               EXTEST_ENTER: the capture pattern (1 then 0) missing on TDO positions 0 and 1
chain length   chain check: IR length or device count differs from the configured geometry
IDCODE         chain check: bit 0 of a device's IDCODE is clear
poll timeout   data polling reaches POLL_MAX edges without success
flash error    the DQ5 rule of the polling algorithm, or the verify read differs from the word
scan length    the guard (legacy, engine or landing traffic); recorded with FAULT_OP of the
               running operation, OpNone for legacy traffic
erase poll     erase polling reaches ERASE_POLL_MAX edges without success
timeout
============== =================================================================================

9. Configuration struct
=======================

``fulcrum_pkg::cfg_t``, the top level's parameter ``Cfg`` (default ``CfgDefault``):

=================== ======= =========================================== =====================
field               default meaning                                     legal range
=================== ======= =========================================== =====================
bsr_len             201     target BSR cells                            2 .. 1024
max_chain           1000    longest chain scanned and checked           bsr_len .. 65000
poll_max_rst        4096    POLL_MAX reset                              1 ..
tck_div_rst         20      TCK_DIV reset                               tck_div_min .. 65535
tck_div_min         8       smallest TCK_DIV (TDO round trip)           8 .. 65535
settle_rst          8       SETTLE reset                                0 .. 65535
strobe_setup_rst    4       STROBE_SETUP reset                          0 ..
strobe_width_rst    80      STROBE_WIDTH reset (200 ns at 400 MHz)      1 ..
strobe_hold_rst     4       STROBE_HOLD reset                           0 ..
idcode_depth        8       IDCODE words stored                         1 .. 16
ir_shadow_w         32      IR shadow width (largest IR_TOTAL)          2 .. 64
flash_addr_w        22      flash word-address bits                     1 .. 32
flash_data_w        16      flash data bits                             8 .. 32
fifo_depth          16      FIFO entries                                2 .. 128, power of 2
mask_rst            ref.    MASK reset (reference board: cells 48..54)  --
safe_rst            ref.    SAFE reset (cell 54 = 1, others 0)          --
dr_pre_rst ..       0,0,    geometry reset                              as GEOM_DR, GEOM_IR
ir_post_rst         0,4,0
extest_rst          0x0     EXTEST opcode                               --
sample_rst          0x1     SAMPLE/PRELOAD opcode                       --
flash_base_rst      0       FLASH_BASE reset                            --
unlock_*_rst        see 7   unlock offsets and command bytes            --
poll_en_rst         1       POLL_CTRL.enable reset                      --
bypass_en_rst       0       POLL_CTRL.bypass reset                      --
erase_*_rst         0x80,   ERASE_CMD reset (setup, sector, chip)       --
                    0x30,
                    0x10
bypass_*_rst        0x20,   BYPASS_CMD reset (entry, reset 1, reset 2)  --
                    0x90,
                    0x00
erase_poll_max_rst  2·10^9  ERASE_POLL_MAX reset (see 6.3)              1 ..
non_bsr_op_rst,     0x2, 1; NON_BSR reset: entry 0 the target's IDCODE  --
non_bsr_en_rst      0x7, 1; opcode, entry 1 the chain check's IR
                    others  exit opcode (section 4), both enabled
                    0, 0
resync_en           1       run the UNKNOWN landing after PRESETn       --
=================== ======= =========================================== =====================

Reference board (the testbench's, and the defaults' MASK/SAFE): cells 0..21 address A0..A21,
cells 22..37 data D0..D15, cell 38 data-bus control (1 = drive), 39 CE#, 40 OE#, 41 WE#
(template high; the flash WE# comes from flash_we_n_o), 48..53 six inverter gate pins, 54 their
output control (1 = drive); the rest are other board pins (template 0). Gate pins are safe when
driven low: data 0, control 1.

9.1 Storage
-----------

An array of at most 4096 bits is built from flops; a larger one goes behind ``fulcrum_ram_1r1w``,
which builds an ASAP7 memory macro. Only the cell map can pass 4096 bits (from BSR_LEN 513 on):

=========== ============= ================================ =====================================
array       bits: 201 /   built from                       read ports
            1024 cells
=========== ============= ================================ =====================================
WIMG, RIMG  201 / 1024    flops, reset 0                   window (registered), datapath cell
                                                           (registered)
MASK, SAFE  201 / 1024    flops, reset mask_rst, safe_rst  window (registered); follower and
                                                           landing cells (combinational)
CAPTURE     201 / 1024    flops, reset 0                   window (registered); written by the
                                                           datapath's capture port
MAP         1608 / 8192   flops, reset 0, up to 4096 bits; window, datapath cell (both
                          above: ``fulcrum_ram_1r1w``      registered)
                          (the macro), 64-bit rows
FIFO        256 (16 x 16) ``fulcrum_ram_1r1w`` (flops)     pop
=========== ============= ================================ =====================================

With the defaults everything is flops, and every window read is answered one cycle after its
request. The follower's and the landing's ports stay combinational (one mux of a flop vector,
indexed by a registered cell counter, into their prefetch flops). The datapath's ports are
registered in the store: they are the datapath's second pipeline stage, so ``DpLatency`` stays 3.

Macro. The platform (``$FLOW_HOME/platforms/asap7``, ``lef`` and ``lib/NLDM``) offers one-port
RAMs ``fakeram7_*`` and 1R1W register files ``fakeregfile_*``:

===================== ================================================ ====================
macro                 pins (.lib and .lef)                             fit
===================== ================================================ ====================
fakeregfile_128x64    wclk, wen_in, waddr_in[6:0], wdata_in[63:0],     chosen
                      wmask_in[63:0] (bit mask); rclk, ren_in,
                      raddr_in[6:0], rdata_out[63:0] (registered)
fakeram7_256x32       clk, ce_in, we_in, addr_in[7:0], wd_in[31:0],    one port: breaks the
                      rd_out[31:0] (registered); no write mask         wrapper's 1R1W
===================== ================================================ ====================

``fulcrum_ram_1r1w`` is one write and one read port in the same cycle, and its users rely on it
(the FIFO pushes and pops together); the register file keeps that above 4096 bits, the one-port
RAM would not. The map's access pattern fits it: APB writes the map only while the block is idle
(the register file refuses writes while busy), the datapath reads one cell per shift position,
and APB reads wait behind the datapath. 128 rows of 64 bits hold the 1024-cell map as eight cells
a row (two window words). Both macros time the read data from the clock (a read at edge n shows
at edge n+1) and define it only after a read, so the wrapper keeps the word while ``re_i`` is low.
The .lib gives no polarity for the enables and the mask: they are taken as active high (the pin
names carry no active-low suffix). ``sim/asap7/fakeregfile_128x64.sv`` is a behavioural model with
the macro's module and pin names, for testbench file lists only (a read of the row written in the
same cycle returns unknown there); the layout flow places the same instance from the platform's
.lib and .lef. The platform's own Verilog model of this register file has one-port pin names
that differ from its .lib and .lef, so it is not used.

MAP behind the macro (BSR_LEN 513 .. 1024; ceil(BSR_LEN/8) rows, row r holding cells 8r .. 8r+7,
window word w in the lower half of row w/2 when w is even, the upper half when odd):

* Reset. A RAM is not reset: one flop per row records that the row was written since PRESETn,
  and an unwritten row reads 0, so MAP reads 0 after PRESETn as the flop map does. Bytes of
  cells at or above BSR_LEN are written as 0.
* Writes. The wrapper has no write mask, so every window write is a read-modify-write of its
  row: the row is read in the write's cycle (the access phase, edge n) and the merged row is
  written at edge n+1. At most one write is in flight; this holds because APB writes are at
  least two cycles apart and the datapath does not move while window writes are accepted.
* Reads, one a cycle, in this priority: (1) the datapath's, in a cycle where ``dp_cell_i``
  differs from the cell the store holds for it; (2) a write's read of its row; (3) an APB window
  read, which also waits while a write is in flight.
* Datapath. The read of (1) returns the entry in the next cycle straight from the macro's output
  register, and a hold register keeps it while the cell stays: the same one-cycle timing as the
  flop arrays, so the TDI bit is still valid ``DpLatency`` cycles after start or advance, with no
  read-ahead. The held entry follows every write to its row (and a write to the row being read in
  the same cycle is taken from the write data). The datapath reads at most two cycles in a row
  (after the last advance of a shift, then after the next start) and then not before its next
  advance.
* A following APB access is answered correctly: its setup phase is at the earliest the cycle of
  the merged write; a MAP window read issued there waits for it and returns the merged word one
  cycle later (one wait state); a window write's access phase comes one cycle later still;
  flop windows and registers are not affected.
* Window reads of MAP are answered one cycle after the request when the read port is free, one
  cycle later for each cycle it is taken (at most two).

::

   PCLK        _/‾\_/‾\_/‾\_/‾\_/‾\_/‾\_
   write       __/‾‾‾\__________________      MAP window write, access phase (edge n)
   read port   ==X rdX===X rdX==========      the old row; the next transfer's read
   write port  ======X wrX==============      merged row written at edge n+1
   read        ______/‾‾‾\______________      next transfer's setup phase
   rvalid      ______________/‾‾‾\______      merged word returned, one wait state

10. Interfaces between units
============================

All units: ``clk_i`` (PCLK), ``rst_ni`` (PRESETn), parameter ``cfg_t Cfg``. Types are those of
``fulcrum_pkg``. "comb" marks a combinational output.

fulcrum_scan (top): parameters ``Cfg``, ``type apb_req_t``, ``type apb_rsp_t``; ports pclk_i,
presetn_i, apb_req_i, apb_rsp_o, tck_o, tms_o, tdi_o, jtag_oe_o, tdo_i, flash_we_n_o, irq_o.

fulcrum_sync_2ff #(Width, ResetValue): d_i, q_o. Two flops, reset to ResetValue (TDO: 1).

fulcrum_tck_gen: tck_div_i[15:0], tick_o (one-cycle pulse every tck_div_i cycles, free running;
a new value takes effect at the next reload; 0 behaves as 1).

fulcrum_bsr_store: win_req_i (win_req_t), win_rdata_o[31:0] and win_rvalid_o. A window read
(``win_req_i.read`` with ``sel`` and ``word``) is answered by win_rvalid_o high for one cycle with
the word on win_rdata_o (meaningful only then): one cycle after the request for flop arrays and for
a MAP macro whose read port is free, later while it is taken (9.1). A read while one waits
replaces it; a read in the cycle win_rvalid_o is high belongs to the transfer being answered and is
ignored (the register file sends one read a transfer, in its setup phase); no write comes while a
read waits. Writes (``write``, one cycle) take effect at the clock edge, a write to a MAP macro one
edge later (read-modify-write, 9.1), so window writes to a MAP macro come at least two cycles apart
(as APB writes do); CAPTURE ignores window writes. fol_cell_i → fol_mask_o,
fol_safe_o comb; land_cell_i → land_safe_o comb; dp_cell_i → dp_wimg_o, dp_rimg_o, dp_map_o[7:0]
registered: the values of the cell dp_cell_i named in the previous cycle (the datapath's stage 2);
cap_we_i, cap_cell_i, cap_bit_i (capture write, one cycle). Cells at or above BSR_LEN read 0.

fulcrum_pin_stage: legacy_req_i; engine_req_i, engine_drive_i; landing_req_i, landing_drive_i;
busy_i; pins_o (registered, reset ``PinsReset``); handover_o (pulse: in this cycle the pins hold
and the registers load pins_o into the legacy bits); settled_o (no pin change for rt_i.settle
cycles); rt_i; and the follower's ports passed through: image_start_i, fol_cell_o, fol_mask_i,
fol_safe_i, fol_status_o, guard_trip_o, rise_o.

fulcrum_tap_follower (inside the pin stage): req_i (selected request), pins_i (pin flops),
req_o comb (request after overlay and guard, captured by the pin flops), rt_i, image_start_i,
cell_o / mask_i / safe_i (bsr_store port), status_o (follower_status_t, registered),
guard_trip_o (registered pulse, high in the cycle after the guarded edge left), rise_o
(registered pulse, high in the cycle after a rising edge left).

fulcrum_safe_landing: tick_i, start_i (pulse; ignored while active), driver_idle_i (wait for it
before driving), rt_i, fol_i (follower status), pins_i; req_o, drive_o, active_o (busy from start
to done), done_o (pulse), image_start_o (pulse), safe_cell_o / safe_bit_i (bsr_store port).
After PRESETn with ``Cfg.resync_en`` it starts UNKNOWN by itself.

fulcrum_tap_driver: tick_i, rt_i, prim_i / prim_valid_i / prim_ready_o (holding register free),
flush_i, rsp_o (prim_rsp_t), idle_o, req_o, drive_o (not idle), pins_i, tdo_i (synchronized),
dp_req_o (dp_req_t), dp_tdi_i.

fulcrum_datapath: req_i (dp_req_t), tdi_o (valid DpLatency cycles after start or advance), rt_i,
ctrl_i (dp_ctrl_t, stable during a shift), result_o (dp_result_t), idcodes_o
[IdcodeDepthMax·32-1:0] (word d at [32·d +: 32]), dp_cell_o / wimg_i / rimg_i / map_i
(bsr_store port: dp_cell_o is the stage-1 cell flop; the store registers its read, so wimg_i,
rimg_i and map_i are stage 2 and hold the values of the cell named in the previous cycle),
cap_we_o / cap_cell_o / cap_bit_o. Pipeline: start or advance at edge n moves the stage-1
counters, stage 2 (the store) has the cell's bits at edge n+1, the TDI flop at edge n+2, so
tdi_o is valid in the cycle after edge n+2, ``DpLatency`` = 3 cycles after start or advance.

fulcrum_engine: cmd_i (accepted commands only), rt_i, status_o (eng_status_t), fol_i, guard_trip_i,
prim_o / prim_valid_o / prim_ready_i, prim_rsp_i, flush_o, driver_idle_i, dp_ctrl_o,
dp_result_i, idcodes_i (from the datapath's idcodes_o, for the bit-0 check), land_start_o (pulse), land_active_i, land_done_i, fifo_valid_i, fifo_data_i[15:0],
fifo_pop_o, fifo_flush_o. The engine is the only unit that starts the landing after PRESETn: it
turns faults, guard trips (also during legacy traffic), ABORT and TAP_RESET into
``land_start_o`` and stays busy until ``land_done_i``.

fulcrum_fifo #(Width, Depth): push_valid_i, push_data_i, push_ready_o; pop_valid_o, pop_data_o,
pop_ready_i (valid/ready, first word falls through); flush_i; level_o[7:0]. Storage in
fulcrum_ram_1r1w.

fulcrum_ram_1r1w #(Width, Depth): we_i, waddr_i, wdata_i, re_i, raddr_i, rdata_o (registered:
valid the cycle after re_i, held while re_i is low, 0 after PRESETn); one write and one read in the
same cycle. Storage is not reset. Up to 4096 bits (Width·Depth) it is flops, where a read of the
word written in the same cycle returns the old word; above, the ASAP7 register file
fakeregfile_128x64 (9.1) for Width up to 64 and Depth up to 128 (another shape stops elaboration
with an error), where that read is undefined. Users never read the word being written.

fulcrum_apb_regs: apb_req_i, apb_rsp_o; legacy_req_o; handover_i, pins_i; settled_i; tdo_i;
rt_o (rt_cfg_t); cmd_o (cmd_t); eng_i (eng_status_t); land_active_i; fol_i; guard_trip_i;
win_req_o, win_rdata_i, win_rvalid_i (window reads: ``read`` in the setup phase, the access
phase completes in the cycle win_rvalid_i is high, so a flop-built store keeps window reads
zero-wait-state); fifo_push_valid_o, fifo_push_data_o, fifo_push_ready_i, fifo_level_i;
idcodes_i; irq_o.

11. Targets
===========

=========================================== ========================== ===========================
target                                      figure                     measured by
=========================================== ========================== ===========================
TCK per programmed word, excluding polling  at most 850 (824 edges;    ``make test``,
                                            wall time at most 850 TCK  ``engine_program_word``:
                                            periods at TCK_DIV 20)     from the pins and from
                                                                       CNT_WORD_TCK/PCLK; last
                                                                       run 824 edges, 833.1
                                                                       periods
TCK per word in unlock-bypass block         at most 425 (412 edges;    ``make test``,
programming, excluding polling              wall time at most 425 TCK  ``flash_bypass_word_target``:
                                            periods at TCK_DIV 20)     from the pins (every word)
                                                                       and from CNT_WORD_TCK/PCLK;
                                                                       last run 412 edges, 416.1
                                                                       periods
legacy pin delay variation                  zero cycles                ``make test``: every legacy
                                                                       write of every top test
                                                                       (``legacy pin latency``
                                                                       line); last run min 1,
                                                                       max 1 cycle
masked cell never holds a non-safe value    zero violations            ``make test``: the safety
                                                                       monitor in every top test;
                                                                       last run zero, except the
                                                                       listed known issues
PCLK, synthesized netlist                   400 MHz, ASAP7, slow       ``make synth`` (OpenSTA,
                                            corner                     WC, data pins only, no
                                                                       wire delays), 19 Dec 2026,
                                                                       on this RTL: worst setup
                                                                       slack +804 ps, no failing
                                                                       path; 36,290 cells (5,649
                                                                       flops), 4,946 µm²
PCLK after layout (routed, no DRC           400 MHz, ASAP7, slow and   ``make pnr``, 19 Dec 2026, on
violation, delays on every port)            fast corners               this RTL with the SDC of
                                                                       "Layout flow" below: every
                                                                       net routed (40,609), no
                                                                       router DRC violation; WC
                                                                       setup +556 ps, hold
                                                                       +61 ps; BC setup +801 ps,
                                                                       hold +27 ps (extracted
                                                                       parasitics, propagated
                                                                       clock); 5,649 flops,
                                                                       design area 5,339 µm², 43 %
                                                                       utilization; 90 minutes of
                                                                       flow, router at 12.7 GB
synthesized netlist: one top-level test,    passes; every control      ``make netlist-check`` (at
and from X every control output known       output 0 or 1 and at its   the end of ``make pnr``), 19
after reset                                 reset level                Dec 2026, on the netlist of
                                                                       the layout run above:
                                                                       trace_program_word passes
                                                                       on the netlist; from X the
                                                                       eight outputs known and at
                                                                       their reset levels, 400
                                                                       cycles after reset
RTL line and branch coverage                at least 90 % of the RTL's ``make coverage``: not met
                                            lines and 90 % of its      yet, the whole list not
                                            branches; every cover      run. 19 Dec 2026, on the
                                            point of the plan hit      working tree, 41 tests
                                                                       (top/class, top/engine)
                                                                       only: lines 94.1 %,
                                                                       branches 93.2 % of the
                                                                       files they build (SVF
                                                                       player not built), 7 of
                                                                       93 cover points unhit
=========================================== ========================== ===========================

Layout flow. ``make synth`` and ``make pnr`` run the OpenROAD flow scripts (``$FLOW_HOME``) with
the configuration and constraints in flow/, outside ``make lint test elab``; everything the flow
writes goes under build/flow (``FLOW_WORK``), and ``FLOW_RTL_ROOT`` selects another tree to build.
The SDC sets PCLK at 2500 ps and on every port a maximum delay (setup, recovery) and a minimum
(hold, removal). APB4 requests and PRESETn: -max 750 ps, 30 % of the cycle for the bridge's or
the reset synchronizer's clock-to-out and the interconnect's decode and wires; -min 30 ps, the
fastest clock-to-out of those flops (ASAP7 DFFHQNx1 at BC, about 34 ps, no wire), so that input
hold and PRESETn removal are checked against the capturing flops' clock-tree insertion delay.
APB4 responses and irq_o: -max 750 ps for the interconnect's read mux, wires and the bridge's
setup (a path from PSEL or PENABLE to PREADY or PSLVERR keeps 1000 ps); the registered JTAG and
WE# outputs: -max 1250 ps, half the cycle kept for the pad's output buffer; every output
-min -10 ps, minus the hold requirement of the capturing flop (DFFHQNx1 at BC, at most about
6 ps, rounded up). tdo_i: input delay 0 and a maximum delay of 1250 ps from the port to its
synchronizer's first flop, setup included and clock latency ignored, which bounds the on-chip
route that comes out of the TDO round trip (section 2); hold on that route is not checked (TDO
has no PCLK phase). The synchronous deassertion of PRESETn is timed for recovery and removal
after the reset net is buffered.
``make synth`` times data pins only, because the reset net is not buffered before placement.
``make pnr`` fails on an unrouted net, a router DRC violation or a negative setup or hold slack
at WC or BC, and prints core area and utilization.

Netlist checks. ``make netlist-check`` takes the synthesized netlist of ``FLOW_WORK`` (after
``make synth``; ``make pnr`` ends with it) and fails on any failure, a missing netlist, cell model
or tool included; its files go under build/netlist. From X: Icarus Verilog runs the netlist with
the ASAP7 cell models of ``$FLOW_HOME``, every flop at X and PRESETn unknown, then asserted for
eight cycles and released after a rising edge. tck_o, tms_o, tdi_o, jtag_oe_o, flash_we_n_o,
irq_o, PREADY and PSLVERR must be at the reset levels of section 2 (PREADY and PSLVERR 0 or 1)
in reset and at release, 0 or 1 in each of the next 400 cycles, and the resync landing must start.
Icarus manages a few PCLK cycles a second on this netlist, so the whole landing (413 edges, about
16,500 cycles) is checked only with ``GATE_RESET_CYCLES=20000``. Function: Yosys maps the netlist
to generic gates through the Liberty cell functions, and Verilator runs the scan-engine bench's
``trace_program_word`` (a word program with polling by the engine, then by the legacy reference
routine, compared edge by edge; safety monitor on; random initial state) on it, through a
wrapper with the RTL top's struct ports (tb/gate). The netlist is built from the default
configuration, so only the single-target bench runs; the harness leaves out its cover points,
which watch the RTL hierarchy. A build with RAM macros needs their simulation models first.

12. Verification plan
=====================

Module-based testbench under Verilator with assertions on; no UVM. Components (tb/common):

* APB4 BFM: write (PSTRB), read, byte-lane ``outb``/``inb`` as the cable's port accesses,
  PSLVERR/PREADY checks, protocol assertions.
* TAP chain model: devices with their own IR lengths, capture pattern 01, BYPASS (all ones and
  unassigned opcodes), IDCODE (optionally absent), and the target with a BSR_LEN-cell BSR
  (capture, shift, update on the falling edge in Update-DR, EXTEST and SAMPLE/PRELOAD) whose
  update latches drive the reference board; faults: TDO stuck at 0 or 1, open or longer chain.
* Safety monitor: at every Update-DR under a BSR-selecting instruction, and on the update latches
  every cycle, every masked cell holds its safe value; counts violations.
* Flash model: AMD-style NOR on the board nets: unlock decoding, address latched on WE# falling,
  data on WE# rising, program time (in read accesses or in PCLK cycles), DQ7 complement and DQ5
  during programming, forced failure, read mode, wrong-sequence and short-WE# detection.
* Reference routines: the post's and the demo code's bit-bang routines as tasks over
  ``outb``/``inb``, statement for statement.
* Pin-trace recorder and comparator: TMS and TDI at each rising edge, WE# pulses by edge index,
  TDO sample points; first difference reported.
* Scoreboard of flash contents; IDCODEs against the chain model.
* A cycle watchdog in every test.

Test list (``make test``): unit tests of every unit from this specification; top-level tests:
legacy bit-bang (demo code routines), legacy EXTEST with masked cells overlaid, short and long
legacy scans (guard trip, landing, fault), PSLVERR cases, reset in the middle of a legacy shift,
every landing start state then ABORT, engine pin traces against the reference routines (DR scan,
bus write, bus read, word program with polling), word and block programming (odd counts 1, 3,
255), 1-bit DR scans in BYPASS, chains with bypass devices before and after the target, FIFO
underrun, poll timeout, flash error, verify mismatch, ABORT in a shift, in polling and in a
strobe, reset in an operation, random initial state. Cover points: every TAP state entered under
each source, every landing case, every operation, every fault cause, every PSLVERR case.

Coverage (``make coverage``, outside ``make lint test elab``). Every testbench of the test list is
built once more with Verilator's line and branch coverage (``--coverage-line``) and its user
coverage (``--coverage-user``), assertions on, in build/coverage; every listed test runs with its
plusargs (known issues too: their coverage counts) and verilator_coverage merges the databases.
The figures count the RTL only (rtl/ and rtl/svf/; not the testbench, not sim/): at least 90 % of
its lines and 90 % of its branches, less the exclusions of tb/coverage_exclusions.txt, which
hold only lines that no test can reach by design, each with its reason and the text of its line
(an exclusion that no longer matches the RTL fails the target). An RTL file that no listed
testbench builds, a failed build, a failed test expected to pass, a missing database or an
unparsed figure fails it too. The cover points are cover properties in
tb/common/tb_cover_points.sv, instantiated in the top-level harness, on the block's ports, the
status structs and the units' ports (and the chain model's instruction, to name the NON_BSR entry
a decode matched); each must be hit at least once:

======================== ==========================================================================
group                    cover points
======================== ==========================================================================
TAP states               every state entered, by the source whose edge entered it: legacy (16),
                         engine (12: no operation pauses, so no Pause-DR, Exit2-DR, Pause-IR,
                         Exit2-IR), landing (13: with the follower synchronized the landing never
                         enters Run-Test/Idle, Capture-DR or Capture-IR, and UNKNOWN runs
                         unsynchronized, where the follower shows no state)
landing cases            UNKNOWN, DR_IMAGE, IR_FILL, FIVE_HIGH (the follower at the landing's start)
operations               each of the twelve accepted by the registers
faults                   each of the seven causes latched
PSLVERR                  unmapped read and write, read-only write, write while busy (legacy and
                         other), FIFO full, CMD unknown, CMD with a fault latched, CMD with the
                         TAP not parked, DR_SCAN length, PROGRAM_BLOCK count 0, TCK_DIV,
                         STROBE_WIDTH, POLL_MAX, ERASE_POLL_MAX, GEOM_DR, GEOM_IR, locked register
NON_BSR                  a decode that matched entry n, n = 0..3
events                   guard trip, overlay forcing a bit, FIFO underrun stall, ABORT in a shift,
                         in polling and in a strobe (WE# low), PRESETn while busy
======================== ==========================================================================

Formal (``make formal``, outside ``make lint test elab``). SymbiYosys proofs in formal/, one .sby
file and one wrapper a group, engine smtbmc with yices; the wrappers compute helper signals (an
independent TAP follower written from section 4, fed by the pins; counters; last-cycle copies)
and assert one expression each. The proofs build the defaults with BSR_LEN 4 and an 8-bit IR
shadow, and take geometry, NON_BSR, MASK and SAFE as symbolic values held from the first cycle.
The pin-stage, landing and engine proofs are bounded (k-induction does not close there without
invariants on the units' internal registers, which the proofs do not read); the register file's
closes by k-induction. An undecided or failed proof fails the target.

============== ================================================================ ==============
proof          property                                                         mode, depth
============== ================================================================ ==============
pin stage,     overlay: masked window cell shifts SAFE at the rising edge;      BMC, 64 cycles
overlay_guard  guard: no Update-DR under a BSR-selecting class with a count
               other than L; follower state and sync equal the model's
pin stage,     TMS and TDI at the pins do not change while TCK is high or as it BMC, 64 cycles
pins_stable    rises (sources change them only with their TCK low)
landing        from any follower state (and any chain state when unsynced),     BMC, 110 cycles
               Test-Logic-Reset, synchronized, TCK low and done within
               TICK·(2·(2L + 11) + 2) + 4 cycles of the driver being idle
engine, abort  after ABORT at most eight primitives (a word's command window),  BMC, 24 cycles
               then the landing start within 4 cycles of the driver idle
engine,        any command at any time: one other than ABORT arriving while     BMC, 24 cycles
busy_cmd       STATUS shows busy leaves busy and the operation unchanged
apb_regs       PREADY only in an access phase, PSLVERR only with PREADY,        k-induction,
               writes zero-wait, a refused write changes no rt/legacy/cmd       depth 8
               output, no command but ABORT passed while busy
============== ================================================================ ==============

Depths: 64 cycles reach, with edges two cycles apart, a masked-cell shift under an unknown
instruction from PRESETn (60 cycles); 110 cycles hold the landing's bound at L = 6 with a tick
every two cycles (the follower's minimum spacing; TCK_DIV_MIN would need 400 cycles, out of a
bounded proof's reach); 24 cycles let an operation start and hand over primitives before the
ABORT. The same properties run as concurrent SVA in Verilator benches (tb/formal, ``make test``)
on random stimulus under the same assumptions, the landing's with TCK_DIV 8 .. 20; the engine's
busy rule runs there at the register file, since the engine's own assertion rejects a command
while busy.
