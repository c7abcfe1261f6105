====================
SVF player
====================

The SVF player is a companion block of fulcrum-scan: an APB4 slave with its own top level
(``svf_player``), file list (``rtl/svf/svf_player.f``) and tests. It reads Serial Vector Format
text, as written by boundary-scan and device-programming tools, and plays it on one JTAG chain at
the TCK rate, comparing TDO where the text asks. There is no host-side compiler: the block reads
the text itself, one byte per PCLK cycle.

It reuses fulcrum-scan's units through their existing interfaces (fulcrum-scan specification,
"Interfaces between units"): the tick generator, the TDO synchronizer, the FIFO and the RAM
wrapper, the pin stage with the TAP follower, the safe landing, the TAP driver and the BSR store
(for MASK and SAFE only). So the masked gate-pin cells get their safe values in every
boundary-scan shift of the text, the guard stops a misaligned Update-DR, and every error or ABORT
ends in Test-Logic-Reset, exactly as in fulcrum-scan.

Reference: "Serial Vector Format Specification", ASSET InterTech, revision E (cited below as *the
SVF specification*, by section name). IEEE 1149.1 for the TAP controller.

.. contents::
   :depth: 2

1. Block diagram
================

::

   APB4 ----> +-------------------------------------------------------------+ --> irq_o
              | svf_regs: CTRL/STATUS, errors, counters, PUSH staging,      |
              |           geometry, NON_BSR, MASK/SAFE window               |
              +--+-------------------+-----------------------------+--------+
   stream -------|--> mux (CTRL.SRC) |                             | win_req
   (valid/ready, |        |          | start/abort/clear           v
    data, last)  |        v          v                      +--------------+
                 |   fulcrum_fifo  (bytes + end mark)       | fulcrum_bsr_ |
                 |        | pop                             | store (MASK, |
                 |        v                                 | SAFE)        |
                 |   svf_lexer --tokens--> svf_parser       +---+-----+----+
                 |   (1 byte/cycle)        |  |  ^ svf_arith    |     |
                 |              digits     |  |  | (RUNTEST     |     |
                 |                v        |  |    time, FREQ) |     |
                 |   svf_vector_store x6 <-+  | descriptor      |     |
                 |   (SIR, SDR, HIR, HDR,     v (one pending)   |     |
                 |    TIR, TDR; 2 banks) ->svf_executor          |     |
                 |                          | primitives, scan   |     |
                 |                          v TDI, TDO compare   |     |
                 |              fulcrum_tap_driver <- fulcrum_tck_gen   |
                 |                          |    fulcrum_safe_landing <-+
                 |                          v         |              (safe bits)
                 +-------------> fulcrum_pin_stage (landing > driver > hold)
                                   -> fulcrum_tap_follower (overlay, guard)
                                   -> tck_o tms_o tdi_o jtag_oe_o
                 tdo_i -> fulcrum_sync_2ff -> driver (TDO samples)

One clock (PCLK, 400 MHz), one reset (PRESETn, active low, asynchronous assertion; the integrator
supplies synchronous deassertion). TCK is a registered output that toggles on PCLK ticks.

2. Pins
=======

============== ===== =====================================================================
pin            dir   meaning
============== ===== =====================================================================
pclk_i         in    PCLK, 400 MHz
presetn_i      in    PRESETn
apb_req_i      in    APB4 request struct (type parameter ``apb_req_t``; fulcrum_pkg's by default)
apb_rsp_o      out   APB4 response struct (type parameter ``apb_rsp_t``)
s_valid_i      in    byte stream: a byte is offered
s_ready_o      out   byte stream: the byte is taken in this cycle (with s_valid_i)
s_data_i[7:0]  in    byte stream: the byte
s_last_i       in    byte stream: this byte is the last of the text (end of text)
tck_o          out   TCK
tms_o          out   TMS
tdi_o          out   TDI
jtag_oe_o      out   pad output enable of TCK, TMS and TDI
tdo_i          in    TDO, asynchronous to PCLK
irq_o          out   interrupt, level, active high
============== ===== =====================================================================

Reset levels: tck_o 0, tms_o 1, tdi_o 1, jtag_oe_o 0, irq_o 0, s_ready_o 0. There is no TRST pin
and no flash WE# pin. Board assumption and effective levels as in fulcrum-scan (pull-ups on TMS
and TDI, pull-down on TCK while jtag_oe_o is low).

Parameters of ``svf_player``: ``Cfg`` (``svf_pkg::svf_cfg_t``, default ``SvfCfgDefault``),
``apb_req_t``, ``apb_rsp_t``. The APB window is 4 KiB (PADDR[11:0]).

3. Text input
=============

The text reaches the lexer through one FIFO of ``Cfg.fifo_depth`` bytes (default 64), filled from
one of two sources, chosen by CTRL.SRC:

* SRC = 0, the PUSH registers: a write to PUSH (0x050) or PUSH_LAST (0x054) takes the bytes of
  the lanes enabled by PSTRB, lane 0 first (byte 0 of the text is PWDATA[7:0]). PUSH_LAST marks
  the last byte taken (the highest enabled lane) as the end of the text. The bytes enter the FIFO
  one a cycle from a four-byte staging register, whatever SRC is set to meanwhile.
* SRC = 1, the byte stream port: a byte moves when s_valid_i and s_ready_o are both high;
  s_last_i with it marks the end of the text. s_ready_o is high while SRC = 1, the staging
  register is empty and the FIFO has room, so stream bytes follow any pushed ones in the text.

Back-pressure only; no byte is ever dropped:

* a PUSH or PUSH_LAST write waits (PREADY low) while the staging register still holds bytes of the
  previous write; it then completes with PSLVERR, taking no byte, if the FIFO's free entries are
  fewer than the enabled lanes, or if SRC = 1. PSTRB = 0 takes no byte and, with SRC = 0, is no
  error (a PUSH_LAST without bytes marks no end);
* the stream port never takes a byte while SRC = 0.

Bytes may be pushed before START; they wait in the FIFO. The lexer reads the FIFO only while the
player runs (STATUS.running). After the end-of-text byte it reads nothing more until the next
START. CLEAR empties the FIFO and the staging register (bytes discarded on purpose).

4. Lexical rules
================

The lexer takes one byte per PCLK cycle, sustained, whenever the parser takes its tokens. Case is
folded (the text is not case sensitive, SVF specification, "Syntax").

================== =================================================================================
byte(s)            meaning
================== =================================================================================
space, TAB, CR,    white space; LF (0x0A) also ends a line
LF, VT, FF
``!`` or ``//``    comment to the end of the line (the LF ends it); allowed anywhere, also inside
                   parentheses; any byte may appear in a comment
letter             starts a word: letters, digits and ``_`` follow; at most 9 characters
digit or ``.``     starts a number: ``digits [. digits] [E [+|-] digits]``, also without the
                   integer digits (``.5E3``)
``(``              opens a hex string: until ``)``, only hex digits (one token each), white space,
                   line breaks and comments
``)``              closes a hex string
``;``              ends a statement
anything else      illegal character (error)
================== =================================================================================

A word or number ends at the first byte that cannot continue it; a ``.`` directly after a word
starts a number. A letter, digit, ``_`` or ``.`` directly after a number (other than its ``E``
part), a ``.`` that no digit follows (a malformed number: ``1.``, ``1.E1`` or a lone ``.``), or an
``E`` not followed by an optional sign and at least one digit (``0E;``, ``0E+-``), is a syntax
error at the number's line; where an illegal character ends such a malformed number (``0E#``,
``.#``), the error is illegal character. A ``+`` or ``-`` outside a number (also right after the
digits of an ``E`` part), a single ``/``, a ``(`` inside a hex string and any non-hex character
inside one are illegal characters.

Words are matched against a fixed table; anything else is an unknown word (a syntax error when the
parser reaches it):

=========== =====================================================================================
class       words
=========== =====================================================================================
commands    ENDDR ENDIR FREQUENCY HDR HIR PIO PIOMAP RUNTEST SDR SIR STATE TDR TIR TRST
parameters  TDI TDO MASK SMASK TCK SCK SEC HZ MAXIMUM ENDSTATE ON OFF Z ABSENT
states      RESET IDLE DRSELECT DRCAPTURE DRSHIFT DREXIT1 DRPAUSE DREXIT2 DRUPDATE IRSELECT
            IRCAPTURE IRSHIFT IREXIT1 IRPAUSE IREXIT2 IRUPDATE
=========== =====================================================================================

Stable states: RESET, IDLE, DRPAUSE, IRPAUSE.

Numbers are kept as a 32-bit unsigned integer mantissa and a decimal exponent: value =
mantissa · 10^exponent, where the mantissa holds all digits of the integer and fraction parts and
the exponent is the ``E`` part minus the number of fraction digits (``1.00E-003`` is 100 · 10^-5).
Number overflow (an error): the mantissa would exceed 2^32 - 1 (a fraction digit 0 that would
overflow it is dropped instead, which keeps the value exact), more than 99 fraction digits kept,
or an ``E`` part above 99 in magnitude. An *integer* is a number written without ``.`` and without
``E``. The error's line is the number's.

Lines count from 1; every LF adds one. A token's line is the line of its first character.

End of text: the last token ends at the end-of-text byte. A text that ends inside a statement
(after a command word and before its ``;``) or inside a hex string is a syntax error at the line
count at the end of the text, after any trailing line feeds (a text with k LFs: line k + 1); one
that ends right after ``E`` or its sign, or after a ``.`` that no digit follows, is a syntax error,
and one that ends after a single ``/`` an illegal character. A comment may run to the end of the
text.

5. Commands
===========

Statements are executed in text order, each ends with ``;``. A statement must begin with a command
word. Grammar (``[ ]`` optional, ``|`` choice; ``n`` an integer, ``x`` any number, ``s`` a stable
state, ``(h)`` a hex string):

============== ===================================================================================
command        form
============== ===================================================================================
SIR, SDR       ``SIR n [TDI (h)] [TDO (h)] [MASK (h)] [SMASK (h)] ;`` fields in any order, each at
               most once; n from 1
HIR, HDR,      the same, n from 0 (0: no header or trailer)
TIR, TDR
ENDIR, ENDDR   ``ENDIR s ;``
RUNTEST        ``RUNTEST [s] n (TCK|SCK) [x SEC [MAXIMUM x SEC]] [ENDSTATE s] ;`` or
               ``RUNTEST [s] x SEC [MAXIMUM x SEC] [ENDSTATE s] ;``
STATE          ``STATE state ... state ;`` one to sixteen state names, the last one stable
FREQUENCY      ``FREQUENCY [x HZ] ;``
TRST           ``TRST (OFF|Z|ABSENT) ;`` accepted, no effect (no pin); ``TRST ON`` is unsupported
PIO, PIOMAP    unsupported (error at the command word)
============== ===================================================================================

Any other token sequence is a syntax error at the first token that does not fit, among them: a
non-stable state where ``s`` is required, a length or TCK/SCK count that is not an integer, a
field given twice, a RUNTEST with neither count nor time.

Hex strings. The first character after ``(`` is the most significant digit; the last digit holds
bits 3..0. Bit i of a field (bit 0 is the first bit shifted) is bit i mod 4 of digit D-1-floor(i/4),
where D is the number of digits. Leading zero digits are free (any number is accepted), missing
leading digits read 0, ``()`` is the value 0. A one in a bit at or above the length is an error
(value beyond length), reported at the digit after which the value read so far has a one at or
above the length (for ``(1F)`` on 4 bits, the ``F``).

Capacities (configuration struct): SDR at most ``max_vector`` bits (default 8192), SIR at most
``max_ir`` (1024), each of HIR, HDR, TIR, TDR at most ``max_hdr`` (256). A longer length is an
error (vector too long) at the length, never a truncation.

Persistence, per command kind (SIR, SDR, HIR, HDR, TIR, TDR each keep their own; SVF
specification, "SDR, SIR"):

======== ============================================================================================
field    when absent
======== ============================================================================================
TDI      the kind's previous TDI, if the length is unchanged; if the length changed, an error
         (missing TDI), except for a header or trailer of length 0
TDO      SIR, SDR: no compare in this scan. HIR, HDR, TIR, TDR: the header or trailer is not
         compared. A header or trailer TDO that is given is compared in every later scan that
         uses that header or trailer, until the next command of its kind
MASK     the kind's previous MASK if the length is unchanged, all ones if it changed
SMASK    checked (digits, value beyond length) and otherwise ignored: the player always drives TDI
         as given, so SMASK has no effect on the pins and is not stored
======== ============================================================================================

The initial length of every kind is 0 (so there is no header or trailer until one is given, and
the first SIR and SDR need TDI). ENDIR, ENDDR and RUNTEST's run and end states start as IDLE. All
of this, the text's TCK_DIV and the line count are reset by START.

ENDIR s, ENDDR s: the end state of later SIR (SDR) scans.

RUNTEST (SVF specification, "RUNTEST"): the *run state* is ``s`` if given, else the previous
RUNTEST's run state. Giving a run state also makes it the *end state*; ``ENDSTATE s`` sets the end
state; both persist to later RUNTESTs. ``MAXIMUM`` is parsed and ignored (the player never exceeds
the minimum by more than its own latency, and cannot check a maximum).

FREQUENCY x HZ: the text's TCK_DIV becomes ceil(PCLK_HZ / (2·x)), so that TCK never exceeds x,
clamped to [TCK_DIV, 65535] (TCK_DIV is the register, the board's fastest), a clamp sets
STATUS.clamped; x = 0 gives 65535, clamped. ``FREQUENCY ;`` returns to TCK_DIV. PCLK_HZ is
``Cfg.pclk_hz``. A clamping FREQUENCY sets STATUS.clamped when the parser has converted it and read
its ``;``, which may be a statement ahead of the pins (section 8), so a FREQUENCY that an earlier
error keeps from running may still have set it.

6. On the pins
==============

6.1 Edges
---------

TCK = PCLK / (2·CUR_TCK_DIV). Every TCK period takes two ticks of fulcrum_tck_gen, as in
fulcrum-scan ("Pins and timing"): the fall tick puts TCK low and sets TMS and TDI, the rise tick
puts TCK high; TDO is sampled (synchronized) in the rise-tick cycle, before the rising edge
leaves. After the last rising edge of a run of work the player makes one more fall tick (TCK
low) and stops with TCK low; TMS and TDI keep their levels.

Edges that shift no scan bit (paths, RUNTEST clocks) carry TDI 1. Notation: ``TMS 1,0,0`` is
three edges with those TMS levels.

6.2 Paths
---------

Default paths between stable states (SVF specification, "STATE", the table of default paths;
pause-to-pause passes Update and Capture). RUNTEST's paths into its run state and on to its end
state follow the table as it stands, loops included; a one-state STATE makes no edge when the TAP
is already in that state:

=========== ============== ============== ================= =================
from \\ to  RESET          IDLE           DRPAUSE           IRPAUSE
=========== ============== ============== ================= =================
RESET       (none)         0              0,1,0,1,0         0,1,1,0,1,0
IDLE        1,1,1          (none)         1,0,1,0           1,1,0,1,0
DRPAUSE     1,1,1,1,1      1,1,0          1,1,1,0,1,0       1,1,1,1,0,1,0
IRPAUSE     1,1,1,1,1      1,1,0          1,1,1,0,1,0       1,1,1,1,0,1,0
=========== ============== ============== ================= =================

A scan starts with the path from the current stable state to Shift-IR or Shift-DR, and after its
last bit (TMS high: Exit1) takes the path to its end state:

============ ============ ============ ======================= =================== ========
to shift     from RESET   from IDLE    from DRPAUSE or IRPAUSE exit1 to            TMS
============ ============ ============ ======================= =================== ========
Shift-DR     0,1,0,0      1,0,0        1,1,1,0,0               IDLE                1,0
Shift-IR     0,1,1,0,0    1,1,0,0      1,1,1,1,0,0             DRPAUSE (from DR)   0
                                                               DRPAUSE (from IR)   1,1,0,1,0
                                                               IRPAUSE (from DR)   1,1,1,0,1,0
                                                               IRPAUSE (from IR)   0
                                                               RESET               1,1,1,1
============ ============ ============ ======================= =================== ========

STATE with one state uses the default path, except that it makes no edge when the TAP is
already in that state (so ``STATE DRPAUSE;`` in Pause-DR makes no edge). STATE with several
states is an explicit path: each listed state is entered by one edge from the state before it
(the first from the current state), with the TMS level that makes that 1149.1 transition; a step
that no TMS level makes is an error (illegal path), as is a last state that is not stable. ``STATE
IDLE IDLE`` from IDLE is two TMS-low edges.

6.3 Commands edge by edge
-------------------------

=========== =========================================================================================
command     edges
=========== =========================================================================================
SIR, SDR    path to Shift-xR; then H + n + T bits, shifted as one stream: the header (HIR or HDR, H
            bits), the body (n bits), the trailer (TIR or TDR, T bits), each LSB first; TDI of each
            bit from its field, TMS 0 except 1 on the very last bit; then the path from Exit1-xR to
            ENDIR (ENDDR). Bit position p counts from 0 over the whole stream
RUNTEST     default path to the run state; with ``n TCK``: n edges in the run state (TMS 1 in RESET,
            else 0); with ``n SCK``: no edge, TCK low for n TCK periods (2n ticks; there is no SCK
            pin, so the player assumes the target's system clock is at least as fast as TCK); then,
            with a minimum time t, it waits until at least ceil(t · PCLK_HZ) PCLK cycles have
            passed since the run state was reached (TCK low, no edge, after the count); then the
            default path from the run state to the end state. With a time, the count starts only
            after the path into the run state is complete and the driver has stopped (its timer
            starts there), so a few ticks pass with TCK low before the first run edge
STATE       the path (6.2)
FREQUENCY   no edge; waits until every earlier edge is made (the driver is idle), then sets
            CUR_TCK_DIV, which the tick generator uses from its next period
ENDIR,      no edge; change the parser's state only
ENDDR, HIR,
HDR, TIR,
TDR, TRST
=========== =========================================================================================

Compare. At bit position p of a scan, with TDO given for the segment of p, the sampled TDO is
compared with the expected bit wherever MASK is 1. The first mismatch is an error (TDO mismatch)
at once: the edge of bit p has been made, no further edge comes from the text, and the landing
starts from that state (Shift-xR, or Exit1-xR at the last bit).

The TDI level at the pins is the field's bit except where the TAP follower overlays a safe value:
in Shift-DR under a BSR-selecting instruction, for a shift index in the target window whose cell
has MASK set, TDI is SAFE[cell] (fulcrum-scan specification, "TAP follower"). An expected pin trace
must include the overlay. With MASK all zero nothing is overlaid.

Example, ``SDR 8 TDI (A5) TDO (3C) MASK (FF);`` from IDLE with ENDDR IDLE and no header or trailer:
TMS 1,0,0; then 8 bits with TDI 1,0,1,0,0,1,0,1 (0xA5 LSB first) and TMS 0,...,0,1, TDO compared
with 0,0,1,1,1,1,0,0; then TMS 1,0. 13 edges.

7. Safety
=========

As in fulcrum-scan ("TAP follower" and "Safe landing"): one TAP follower at the pins, the same
instruction classes (NON_BSR table, BYPASS, fail-safe BSR-selecting), the same geometry, overlay
and guard. A DR scan of a length other than L = DR_PRE + BSR_LEN + DR_POST under a BSR-selecting
instruction trips the guard when it tries to pass Update-DR: the guard forces TMS low, and the
player stops with error *guard trip*. So the geometry registers must describe the chain the text
scans, and the NON_BSR table must list the text's instructions that do not select the BSR (its
IDCODE, USERCODE, HIGHZ...), or their scans trip the guard.

The safe landing is fulcrum_safe_landing unchanged: started by every error, by ABORT, and after
PRESETn when ``Cfg.scan.resync_en`` is set; its case comes from the follower; it ends in
Test-Logic-Reset with TCK low.

8. Flow control
===============

The parser runs ahead of the pins by at most one statement: it holds one finished *descriptor*
while the executor plays the one before it, and fills the free bank of each vector field.

Stall rule. When the next descriptor is not complete when the executor has issued every edge of
the current one, the player stalls: the last edge is made, TCK stays low and the TAP rests in the
current command's end state, which is stable. It goes on when the descriptor is complete; the
text may arrive at any rate. STATUS.waiting shows a stall for text (FIFO empty, nothing to
execute).

The parser (and with it the lexer and the FIFO) waits:

* at the first token of a statement while the descriptor register is full;
* at a ``(`` whose field bank is still used by the scan being shifted or the statement being
  executed (two changes of the same header kind while one scan runs, for instance);
* while svf_arith converts a RUNTEST time or a FREQUENCY (at most about 300 PCLK cycles).

The executor offers the next primitive to the TAP driver while the current one runs, so
consecutive commands follow each other with no lost TCK period when the next descriptor is ready
before the current command's last rising edge; a FREQUENCY waits for the driver to be idle. It
takes the next descriptor only when the driver holds no primitive besides the active one, so the
pins are in the statement before the executor's or in its own: while the parser reads a
statement, the pins are at the earliest in the second statement with edges before it.

Run and done. START (from idle) begins a text; the player is *running* until it is done or an
error is latched. *Done*: the end of text has been read, every statement executed and the driver
is idle; STATUS.done and IRQ_STATUS.done are set, the pins rest in the last end state.

9. Errors
=========

Any error, as soon as it is detected: freezes the lexer and the parser, flushes the TAP driver
(no further edge from the text), latches its cause and position, starts the safe landing and sets
IRQ_STATUS.error. Only the first error is recorded. CLEAR returns the block to idle.

===== ======================= ===================================================================
code  cause                   detected at (ERR_LINE is the line of ...)
===== ======================= ===================================================================
0     none                    --
1     syntax                  the token that does not fit the grammar, an unknown word, a number
                              malformed in the lexer, a text that ends inside a statement
2     unsupported             PIO, PIOMAP (the command word), TRST ON (the word ON)
3     missing TDI             the ``;`` of a statement whose length changed without TDI
4     value beyond length     the hex digit after which the value read so far has a one at or
                              above the length (section 5)
5     vector too long         the length
6     illegal path            the state that cannot be reached in one edge, or the last state
                              of a STATE that is not stable
7     TDO mismatch            the command word of the scan; ERR_BIT is the bit position
8     guard trip              the command word of the statement whose edges were on the pins
9     illegal character       the character
10    word too long           the word (its tenth character is the error)
11    number overflow         the number (also a RUNTEST minimum time above 2^48 - 1 PCLK
                              cycles; a MAXIMUM time is parsed and never converted)
12    abort                   0 (ERR_CMD 0): ABORT while running
===== ======================= ===================================================================

ERR_CMD is the statement's index in the text, counting every statement from 1 (for a lexer or
parser error: the statement being read, CMD_COUNT + 1). ERR_BIT is 0 except for a TDO mismatch.
ERR_TDO_EXP, ERR_TDO_ACT and ERR_TDO_MASK hold the 32 bits ending at the mismatch: bit 31 is
position p, bit 31-j is position p-j (0 before the stream's start); the mask word is the
effective compare mask (0 where TDO was not given).

Errors are reported in text order: a lexer error travels as a token and is raised when the parser
reaches it. An executor error (TDO mismatch, guard trip) may arrive while the parser reads a later
statement; it is raised at once and wins over parser errors of the same cycle.

10. Registers
=============

Byte offsets in a 4 KiB window; all registers 32 bits; reserved bits read 0 and ignore writes.

======= ============== ====== ================================================================ ==========
offset  name           access fields                                                           reset
======= ============== ====== ================================================================ ==========
0x000   ID             RO     0x5356_0001                                                      --
0x004   BUILD0         RO     [15:0] max_vector, [31:16] max_ir                                --
0x008   BUILD1         RO     [15:0] max_hdr, [23:16] fifo_depth                               --
0x00C   BUILD2         RO     [15:0] tck_div_min, [31:16] BSR_LEN                              --
0x010   CTRL           W/R    [0] START, [1] ABORT, [2] CLEAR (write 1, read 0); [8] SRC       0
                              (0 PUSH, 1 stream, read back); [2:0] are taken only with
                              PSTRB[0] and [8] only with PSTRB[1] (a lane off: no action, SRC
                              kept)
0x014   STATUS         RO     [0] running, [1] waiting for text, [2] done, [3] error, [4]      --
                              landing active, [5] clamped, [6] synchronized, [7] end of text
                              read, [11:8] TAP state (follower), [12] BSR class
0x018   ERR_CAUSE      RO     [3:0] code (section 9)                                           0
0x01C   ERR_LINE       RO     [23:0]                                                           0
0x020   ERR_CMD        RO     [31:0]                                                           0
0x024   ERR_BIT        RO     [15:0]                                                           0
0x028   ERR_TDO_EXP    RO     expected TDO around the mismatch                                 0
0x02C   ERR_TDO_ACT    RO     sampled TDO around the mismatch                                  0
0x030   ERR_TDO_MASK   RO     effective compare mask around the mismatch                       0
0x034   CMD_COUNT      RO     statements parsed since START                                    0
0x038   BYTE_COUNT     RO     bytes read by the lexer since START                              0
0x03C   TCK_DIV        RW     [15:0] default and fastest TCK_DIV; below tck_div_min: PSLVERR   tck_div_rst
0x040   CUR_TCK_DIV    RO     [15:0] TCK_DIV in use                                            tck_div_rst
0x044   FIFO_LEVEL     RO     [7:0] bytes in the FIFO                                          0
0x048   IRQ_EN         RW     [0] done, [1] error                                              0
0x04C   IRQ_STATUS     W1C    [0] done, [1] error                                              0
0x050   PUSH           WO     bytes by PSTRB (section 3); reads 0                              --
0x054   PUSH_LAST      WO     the same, the last byte ends the text; reads 0                   --
0x058   GEOM_DR        RW     [15:0] DR_PRE, [31:16] DR_POST                                   cfg
0x05C   GEOM_IR        RW     [7:0] IR_PRE, [15:8] IR_LEN, [23:16] IR_POST                     cfg
0x060   OPCODE         RW     [15:0] EXTEST, [31:16] SAMPLE/PRELOAD                            cfg
0x064   LOCK           RW1S   [0]: GEOM_DR, GEOM_IR, OPCODE, NON_BSR, MASK, SAFE and LOCK      0
                              refuse writes until PRESETn
0x070+  NON_BSR[n]     RW     n < 4 at 0x070 + 4·n: [15:0] opcode, [16] enable                 cfg
0x300+  MASK           RW     gate-pin cells, bit b of word w is cell 32·w + b                 cfg
0x380+  SAFE           RW     safe values                                                      cfg
======= ============== ====== ================================================================ ==========

"cfg": the reset values of ``Cfg.scan`` (fulcrum-scan specification, "Configuration struct").
MASK and SAFE words exist for w < ceil(BSR_LEN/32); reads of them may take wait states (the BSR
store's registered window read). STATUS.clamped is cleared by START; CMD_COUNT and BYTE_COUNT by
START and CLEAR; the error registers by CLEAR and START.

STATUS.running is set by START and cleared by done and by an error. STATUS.done is cleared by
START and CLEAR. STATUS.error stays until CLEAR.

CTRL actions:

======== ====================================================================================
action   effect
======== ====================================================================================
START    begins a text: parser state, counters and CUR_TCK_DIV (= TCK_DIV) reset; the lexer
         reads the FIFO; the first path starts from the follower's state
ABORT    running: error *abort* (stops at once, landing). Not running: starts the landing
         (ignored while it runs)
CLEAR    error, done and the error registers cleared, FIFO and staging emptied, lexer and
         parser reset
======== ====================================================================================

PSLVERR (the transfer has no effect on any state):

* an unmapped address (reads and writes), a PADDR that is not a multiple of 4 included; a write to
  a read-only register;
* CTRL with more than one of START, ABORT, CLEAR; START while running, while an error is latched,
  while the landing runs, or when the follower is not synchronized or not in Test-Logic-Reset or
  Run-Test/Idle; CLEAR while running or while the landing runs; while running, a CTRL write with
  START or CLEAR, or one that changes SRC (one with no action and SRC unchanged is accepted and does
  nothing);
* PUSH or PUSH_LAST with SRC = 1, or with fewer free FIFO entries than enabled lanes;
* while running or while the landing runs: writes to TCK_DIV, GEOM_DR, GEOM_IR, OPCODE, NON_BSR,
  MASK, SAFE and LOCK;
* TCK_DIV below ``tck_div_min``; GEOM_DR with DR_PRE + BSR_LEN + DR_POST above 65535; GEOM_IR
  with IR_LEN below 2 or above 16, or IR_PRE + IR_LEN + IR_POST above ``ir_shadow_w``;
* a write to a locked register.

``irq_o = |(IRQ_STATUS & IRQ_EN)``.

11. Configuration struct
========================

``svf_pkg::svf_cfg_t``, the top level's parameter ``Cfg`` (default ``SvfCfgDefault``):

============== ================ ================================================ =================
field          default          meaning                                          legal range
============== ================ ================================================ =================
scan           fulcrum_pkg::    the reused units' configuration: bsr_len,        as fulcrum-scan
               CfgDefault       tck_div_rst, tck_div_min, ir_shadow_w,
                                mask_rst, safe_rst, geometry, opcode and
                                NON_BSR resets, settle_rst, resync_en
pclk_hz        400 000 000      PCLK frequency, for RUNTEST time and FREQUENCY   1 .. 2^32 - 1
max_vector     8192             SDR bits (two banks of TDI, TDO, MASK)           64 .. 8192, ·64
max_ir         1024             SIR bits                                         64 .. 8192, ·64
max_hdr        256              bits of each of HIR, HDR, TIR, TDR               64 .. 8192, ·64
fifo_depth     64               text FIFO bytes                                  4 .. 128, power
                                                                                 of 2
============== ================ ================================================ =================

Storage: every field bank is a ``fulcrum_ram_1r1w`` of 64-bit words (sixteen hex digits); with
the defaults the six SDR banks are 8192 bits each (macros behind the wrapper), the SIR banks 1024
and the header and trailer banks 256 (flops).

12. Units and interfaces
========================

All units: ``clk_i`` (PCLK), ``rst_ni`` (PRESETn), parameter ``svf_cfg_t Cfg``; types of
``svf_pkg`` and ``fulcrum_pkg``.

svf_lexer: byte_valid_i, byte_data_i[7:0], byte_last_i, byte_ready_o (the FIFO's pop side); tok_o
(``svf_token_t``), tok_valid_o, tok_ready_i; enable_i (running, no error), clear_i; byte_count_o.
Four stages (input register, classify, scan, word match) moving together, and a four-token queue
that takes the two tokens of a byte that ends a word or number and is a token itself; the stages
move while the queue has room for two.

svf_parser: tok_i / tok_valid_i / tok_ready_o; start_i, clear_i, freeze_i, start_state_i,
tck_div_i; store write port wr_o (``svf_store_wr_t``); arithmetic request and result; desc_o
(``svf_desc_t``) / desc_valid_o / desc_ready_i; holds_i (banks in use by the executor);
err_o (``svf_err_t``, pulse); cmd_count_o; eot_o (end of text parsed, no statement open).

svf_vector_store #(Bits, Kind): wr_i (``svf_store_wr_t``: kind, field, bank, word address, 64-bit
word of sixteen digits, digit k of a field in word k/16, bits 4·(k mod 16) and up); per field
(TDI, TDO, MASK): rd_en_i, rd_bank_i, rd_addr_i, rd_data_o[63:0] (registered, valid the cycle
after rd_en_i, held otherwise). Six RAMs of Bits/64 words. Leading zero digits are not stored, so
a field's D counts its digits from the first nonzero one.

svf_arith: req_i (``svf_arith_req_t``: operation, operands, exponent), req_valid_i, busy_o,
done_o (pulse), result_o[63:0], overflow_o. One shift-add or shift-subtract step every two
cycles: the low 32 bits, then the high 32 bits with the carry registered (no cycle holds more
than a 32-bit add).

svf_executor: start_i, freeze_i, tck_div_i; desc_i / desc_valid_i / desc_ready_o; prim_o /
prim_valid_o / prim_ready_i, driver_idle_i (fulcrum_tap_driver; the driver's flush is the
player's freeze); dp_req_i, dp_tdi_o (the driver's datapath port, DpLatency = 3); store read
ports; cur_tck_div_o; holds_o (the statement executed and the scan being shifted); err_o (TDO
mismatch); line_o, index_o (the last statement taken, for a guard trip); idle_o.

svf_scan_stream (inside the executor): the scan's descriptor, loaded when its SHIFT is taken by
the driver; on the driver's start it reads the first word of each field, on each advance it
compares the sampled TDO with the expected bit (bits of the current position are ready two cycles
after an advance) and moves to the next position, reading a new word every sixteen digits and at
each segment start.

svf_regs: apb_req_i / apb_rsp_o; stream port; FIFO push side and level; control pulses (start,
abort, clear) and SRC; status and error inputs; rt_o (``fulcrum_pkg::rt_cfg_t`` for the reused
units); win_req_o / win_rdata_i / win_rvalid_i (BSR store, MASK and SAFE only); irq_o.

Reused units: as fulcrum-scan's "Interfaces between units". The pin stage's legacy input is its
own output (the player has no legacy port: when no unit drives, the pins hold), and its busy input
is the player's running-or-landing flag. The BSR store's datapath and capture ports are unused
(cell 0, no capture write).

13. Targets
===========

=========================================== ========================= ==========================
target                                      figure                    measured by
=========================================== ========================= ==========================
lexer throughput                            one byte per PCLK cycle   ``make test``,
                                            sustained                 ``svf_targets``, 19 Dec
                                                                      2026: 4000 bytes in 4000
                                                                      PCLK cycles
TCK pause inside a scan at TCK_DIV_MIN      none                      ``svf_targets``: 2457 scan
                                                                      bits, largest gap 16 PCLK
                                                                      cycles (one TCK period at
                                                                      TCK_DIV 8)
pause between consecutive scans whose       none                      ``svf_targets``: 20 gaps,
descriptor is ready before the current                                largest 16 PCLK cycles
command's last rising edge
masked cell never holds a non-safe value    zero violations           ``make test``: the safety
                                                                      monitor in the player's
                                                                      top tests, zero, e.g.
                                                                      ``svf_case_extest_gate_pins``
PCLK                                        400 MHz, ASAP7, slow and  not measured: the player
                                            fast corners              has not been synthesized
=========================================== ========================= ==========================

14. Verification notes
======================

The expected pin trace and verdict come from a reference SVF interpreter in the testbench,
written from this document and the SVF specification, playing the same text against the TAP
chain model; the player's trace (TMS and TDI at each rising edge, TCK low between commands) must
match it edge for edge, including the follower's overlay. Cover: every command and form, every
persistence rule, every path of 6.2, every error cause with its ERR_LINE, ERR_CMD and ERR_BIT,
every PSLVERR case, both text sources with back-pressure, stalls for text in the middle of a
statement and between statements, reset and ABORT in operation, random initial state, and an
EXTEST text on the 201-cell BSR with unsafe values in the gate-pin cells (zero violations).
