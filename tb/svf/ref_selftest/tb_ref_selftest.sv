// tb_ref_selftest: self-test of the reference SVF interpreter: small texts whose pin traces,
// compare points and verdicts were worked out by hand from the Serial Vector Format
// Specification, played against the TAP chain model with the 201-cell target.
module tb_ref_selftest;

  timeunit 1ns; timeprecision 1ps;

  import fulcrum_pkg::*;
  import tb_svf_ref_pkg::*;

  localparam int BsrLen = 201;
  localparam realtime HalfPeriod = 5.0;
  localparam logic [31:0] TargetIdcode = 32'h1234_5093;

  logic tck;
  logic tms;
  logic tdi;
  logic tdo;
  logic [BsrLen-1:0] update_latch;
  logic bsr_drive;
  logic bsr_selected;
  logic [BsrLen-1:0] capture_pins;
  logic [21:0] flash_addr;
  logic [15:0] flash_data;
  logic flash_ce_n;
  logic flash_oe_n;
  logic [5:0] gate_pins;
  logic gate_drive;
  logic clk;

  initial clk = 1'b0;
  always #(HalfPeriod) clk = ~clk;

  tb_tap_chain #(
      .NumDevices(1),
      .TargetIndex(0),
      .BsrLen(BsrLen),
      .IrLen('{4}),
      .Idcode('{TargetIdcode}),
      .HasIdcode('{1'b1})
  ) chain (
      .tck_i(tck),
      .tms_i(tms),
      .tdi_i(tdi),
      .tdo_o(tdo),
      .update_latch_o(update_latch),
      .bsr_drive_o(bsr_drive),
      .bsr_selected_o(bsr_selected),
      .capture_pins_i(capture_pins)
  );

  tb_board #(
      .BsrLen(BsrLen)
  ) board (
      .update_latch_i(update_latch),
      .bsr_drive_i(bsr_drive),
      .flash_data_i(16'h0000),
      .flash_data_oe_i(1'b0),
      .flash_addr_o(flash_addr),
      .flash_data_o(flash_data),
      .flash_ce_n_o(flash_ce_n),
      .flash_oe_n_o(flash_oe_n),
      .capture_pins_o(capture_pins),
      .gate_pins_o(gate_pins),
      .gate_drive_o(gate_drive)
  );

  tb_watchdog #(.MaxCycles(64'd2_000_000)) watchdog (.clk_i(clk));

  svf_ref model;
  fol_snap_t parked;

  // Play edges on the chain: TMS and TDI change while TCK is low, TDO is read before the rise.
  task automatic play(input int first, input int count, ref bit tdo_q[$]);
    for (int k = first; k < first + count && k < model.edges.size(); k++) begin
      tms = model.edges[k].tms;
      tdi = model.edges[k].tdi;
      #(HalfPeriod);
      tdo_q.push_back(tdo);
      tck = 1'b1;
      #(HalfPeriod);
      tck = 1'b0;
    end
  endtask

  // Five TMS-high clocks: the chain and the model's follower both in Test-Logic-Reset.
  task automatic chain_reset();
    tms = 1'b1;
    tdi = 1'b1;
    repeat (5) begin
      #(HalfPeriod);
      tck = 1'b1;
      #(HalfPeriod);
      tck = 1'b0;
    end
  endtask

  function automatic string tms_string();
    string s;
    s = "";
    foreach (model.edges[k]) s = {s, model.edges[k].tms ? "1" : "0"};
    return s;
  endfunction

  function automatic string tdi_string();
    string s;
    s = "";
    foreach (model.edges[k]) s = {s, model.edges[k].tdi ? "1" : "0"};
    return s;
  endfunction

  // Compile a text from the parked state and check TMS and TDI strings and the static verdict.
  function automatic void expect_text(string name, string text, string tms_exp, string tdi_exp,
                                      svf_cause_e cause_exp, int line_exp);
    model.fol.power_on();
    model.fol.synced = 1'b1;
    model.compile(text, parked);
    tb_util_pkg::check(model.static_cause == cause_exp, $sformatf(
                       "%s: static verdict %s, expected %s",
                       name,
                       cause_name(
                           model.static_cause
                       ),
                       cause_name(
                           cause_exp
                       )
                       ));
    if (cause_exp != CauseNone) begin
      tb_util_pkg::check(model.static_line == line_exp, $sformatf(
                         "%s: error line %0d, expected %0d", name, model.static_line, line_exp));
    end
    if (tms_exp != "-") begin
      tb_util_pkg::check(tms_string() == tms_exp, $sformatf(
                         "%s: TMS %s, expected %s", name, tms_string(), tms_exp));
    end
    if (tdi_exp != "-") begin
      tb_util_pkg::check(tdi_string() == tdi_exp, $sformatf(
                         "%s: TDI %s, expected %s", name, tdi_string(), tdi_exp));
    end
  endfunction

  // Compile, play on the chain, and check the run-time verdict.
  task automatic expect_run(string name, string text, svf_cause_e cause_exp, int edge_exp,
                            int line_exp);
    bit tdo_q[$];
    svf_cause_e cause;
    int err_line;
    int err_cmd;
    int err_pos;
    int at;
    chain_reset();
    model.fol.power_on();
    model.fol.synced = 1'b1;
    model.compile(text, parked);
    tb_util_pkg::check(model.static_cause == CauseNone, $sformatf(
                       "%s: unexpected static error %s line %0d",
                       name,
                       cause_name(
                           model.static_cause
                       ),
                       model.static_line
                       ));
    play(0, model.edges.size(), tdo_q);
    at = model.first_runtime_error(tdo_q, cause, err_line, err_cmd, err_pos);
    tb_util_pkg::check(cause == cause_exp, $sformatf(
                       "%s: verdict %s, expected %s", name, cause_name(cause), cause_name(cause_exp)
                       ));
    if (cause_exp != CauseNone) begin
      tb_util_pkg::check(at == edge_exp && err_line == line_exp, $sformatf(
                         "%s: error at edge %0d line %0d, expected edge %0d line %0d",
                         name,
                         at,
                         err_line,
                         edge_exp,
                         line_exp
                         ));
    end
  endtask

  initial begin
    bit tms_q[$];
    bit tdi_q[$];
    int image_at[$];
    string ones201;
    tck   = 1'b0;
    tms   = 1'b1;
    tdi   = 1'b1;
    model = new();
    for (int c = 48; c <= 54; c++) model.fol.mask[c] = 1'b1;
    model.fol.safe[54] = 1'b1;
    model.fol.non_bsr_op[0] = 16'h0002;
    model.fol.non_bsr_en[0] = 1'b1;
    parked.state = TapReset;
    parked.synced = 1'b1;
    parked.bsr = 1'b0;

    // SIR from Test-Logic-Reset: Idle, Select-DR, Select-IR, Capture-IR, Shift-IR (0,1,1,0,0),
    // four bits of 2 LSB first (0,1,0,0, TMS on the last), Update-IR, Idle (1,0).
    expect_text("sir", "SIR 4 TDI (2);", "01100000110", "11111010011", CauseNone, 0);
    // SDR from Idle after it: 1,0,0, eight bits of A5 (1,0,1,0,0,1,0,1), 1,0.
    expect_text("sdr", "SIR 4 TDI (2);\nSDR 8 TDI (A5);", {"01100000110", "1000000000110"}, {
                "11111010011", "1111010010111"}, CauseNone, 0);
    // TDI persists at the same length.
    expect_text("persist_tdi", "SDR 4 TDI (3);\nSDR 4;", {"0100", "0001", "10", "100", "0001", "10"
                }, {"1111", "1100", "11", "111", "1100", "11"}, CauseNone, 0);
    expect_text("missing_tdi", "SDR 4 TDI (3);\nSDR 5 TDO (0);", "-", "-", CauseMissingTdi, 2);
    expect_text("missing_tdi_first", "! no TDI yet\nSIR 4;", "-", "-", CauseMissingTdi, 2);
    expect_text("beyond", "SDR 8 TDI (1FF);", "-", "-", CauseBeyondLength, 1);
    expect_text("leading_zero", "SDR 8 TDI (0FF);", "01000000000110", "11111111111111", CauseNone,
                0);
    expect_text("beyond_odd", "SDR 5 TDI (20);", "-", "-", CauseBeyondLength, 1);
    expect_text("too_long", "SDR 8193 TDI (0);", "-", "-", CauseTooLong, 1);
    // Header and trailer: header bits first, then body, then trailer; TMS on the very last bit.
    expect_text("hdr_tdr", "HDR 2 TDI (3);\nTDR 3 TDI (5);\nSDR 4 TDI (A);", {
                "0100", "000000001", "10"}, {"1111", "110101101", "11"}, CauseNone, 0);
    // HDR 0 removes the header.
    expect_text("hdr_zero", "HDR 2 TDI (3);\nHDR 0;\nSDR 2 TDI (1);", "01000110", "11111011",
                CauseNone, 0);
    // ENDDR DRPAUSE: Exit1-DR to Pause-DR (0); the next SDR leaves through Exit2, Update (1,1).
    expect_text("enddr_pause", "ENDDR DRPAUSE;\nSDR 1 TDI (1);\nSDR 1 TDI (0);", {
                "0100", "1", "0", "11100", "1", "0"}, {"1111", "1", "1", "11111", "0", "1"},
                CauseNone, 0);
    // STATE: default paths and an explicit path.
    expect_text("state_default", "STATE IDLE;\nSTATE DRPAUSE;\nSTATE IRPAUSE;\nSTATE IDLE;", {
                "0", "1010", "1111010", "110"}, "-", CauseNone, 0);
    expect_text("state_path", "STATE IDLE;\nSTATE DRSELECT DRCAPTURE DREXIT1 DRPAUSE;", {"0", "1010"
                }, "-", CauseNone, 0);
    expect_text("state_illegal", "STATE IDLE;\nSTATE DRSHIFT DRPAUSE;", "-", "-", CauseIllegalPath,
                2);
    expect_text("state_unstable", "STATE IDLE DRSELECT;", "-", "-", CauseIllegalPath, 1);
    expect_text("state_illegal_line", "STATE IDLE\nDRSELECT\nIDLE;", "-", "-", CauseIllegalPath, 3);
    expect_text("state_idle_idle", "STATE IDLE;\nSTATE IDLE IDLE;", {"0", "00"}, "-", CauseNone, 0);
    expect_text("state_same", "STATE DRPAUSE;\nSTATE DRPAUSE;", "01010", "-", CauseNone, 0);
    expect_text("state_17", {
                "STATE IDLE IDLE IDLE IDLE IDLE IDLE IDLE IDLE IDLE IDLE IDLE IDLE",
                " IDLE IDLE IDLE IDLE\nIDLE;"
                }, "-", "-", CauseSyntax, 2);
    expect_text(
        "state_16", {
        "STATE IDLE IDLE IDLE IDLE IDLE IDLE IDLE IDLE IDLE IDLE IDLE IDLE", " IDLE IDLE IDLE IDLE;"
        }, "0000000000000000", "-", CauseNone, 0);
    // RUNTEST forms.
    expect_text("runtest_count", "STATE IDLE;\nRUNTEST 10 TCK;", {"0", "0000000000"}, "-",
                CauseNone, 0);
    // The run state persists; Pause-DR to Pause-DR is the table's path through Update and Capture,
    // after the first run (run state to end state) and before the second.
    expect_text("runtest_state", "RUNTEST DRPAUSE 3 TCK;\nRUNTEST 2 TCK ENDSTATE IDLE;", {
                "01010", "000", "111010", "111010", "00", "110"}, "-", CauseNone, 0);
    expect_text("runtest_time", "RUNTEST 1E-3 SEC;", "0", "-", CauseNone, 0);
    tb_util_pkg::check(
        model.runs.size() == 1 && model.runs[0].min_cycles == 64'd400_000 &&
                       model.runs[0].count == 0,
        "runtest_time: 1E-3 SEC is 400000 PCLK cycles");
    expect_text("runtest_full", "RUNTEST IDLE 5 TCK 2.5E-6 SEC MAXIMUM 1 SEC ENDSTATE DRPAUSE;", {
                "0", "00000", "1010"}, "-", CauseNone, 0);
    tb_util_pkg::check(
        model.runs.size() == 1 && model.runs[0].min_cycles == 64'd1000 && model.runs[0].count == 5,
        "runtest_full: 5 TCK and 1000 PCLK cycles");
    expect_text("runtest_sck", "RUNTEST 4 SCK;", "0", "-", CauseNone, 0);
    tb_util_pkg::check(model.runs.size() == 1 && model.runs[0].sck == 4 && model.runs[0].count == 0,
                       "runtest_sck: four TCK periods without an edge");
    expect_text("runtest_integer", "RUNTEST 1E3 TCK;", "-", "-", CauseSyntax, 1);
    expect_text("runtest_neither", "RUNTEST IDLE;", "-", "-", CauseSyntax, 1);
    expect_text("runtest_overflow", "RUNTEST 4294967296 TCK;", "-", "-", CauseNumberOverflow, 1);
    expect_text("runtest_long", "RUNTEST 1E6 SEC;", "-", "-", CauseNumberOverflow, 1);
    expect_text("runtest_zeros", "RUNTEST 0.0000000010000000000000 SEC;", "0", "-", CauseNone, 0);
    tb_util_pkg::check(model.runs.size() == 1 && model.runs[0].min_cycles == 1,
                       "runtest_zeros: 1 ns is one PCLK cycle, dropped zeros keep the value");
    expect_text("runtest_bad", "RUNTEST 4 HZ;", "-", "-", CauseSyntax, 1);
    // FREQUENCY: TCK_DIV = ceil(PCLK / 2f), clamped to the legal range.
    expect_text("freq", "FREQUENCY 1E6 HZ;\nSTATE IDLE;", "0", "-", CauseNone, 0);
    tb_util_pkg::check(model.edges[0].tck_div == 200, $sformatf(
                       "freq: TCK_DIV %0d, expected 200", model.edges[0].tck_div));
    // Clamped to the TCK_DIV register (20 here), not to tck_div_min.
    expect_text("freq_clamp", "FREQUENCY 1E9 HZ;\nSTATE IDLE;", "0", "-", CauseNone, 0);
    tb_util_pkg::check(model.edges[0].tck_div == 20 && model.clamps == 1,
                       "freq_clamp: TCK_DIV clamped to the register");
    expect_text("freq_zero", "FREQUENCY 0 HZ;\nSTATE IDLE;", "0", "-", CauseNone, 0);
    tb_util_pkg::check(model.edges[0].tck_div == 65535 && model.clamps == 1,
                       "freq_zero: 0 Hz gives 65535, clamped");
    expect_text("freq_back", "FREQUENCY 1E5 HZ;\nFREQUENCY;\nSTATE IDLE;", "0", "-", CauseNone, 0);
    tb_util_pkg::check(model.edges[0].tck_div == 20, "freq_back: FREQUENCY alone restores TCK_DIV");
    expect_text("freq_odd", "FREQUENCY 3E6 HZ;\nSTATE IDLE;", "0", "-", CauseNone, 0);
    tb_util_pkg::check(model.edges[0].tck_div == 67, $sformatf(
                       "freq_odd: TCK_DIV %0d, expected 67", model.edges[0].tck_div));
    // Lexing: comments of both forms, mixed case, hex broken across lines.
    expect_text("lexing", "// head\n  sDr 8 tdi (A\n5) ! tail\n   // more\n;", "01000000000110",
                "11111010010111", CauseNone, 0);
    expect_text("syntax_paren", "SDR 8 TDI A5;", "-", "-", CauseSyntax, 1);
    expect_text("syntax_word", "STATE IDLE;\n\nFOO 3;", "-", "-", CauseSyntax, 3);
    expect_text("illegal_char", "STATE IDLE;\nSDR 8 TDI (A#);", "-", "-", CauseIllegalChar, 2);
    // A lone "." is a malformed number: a syntax error, unless an illegal character ends it.
    expect_text("lone_dot", "STATE IDLE;\nRUNTEST . 3 TCK;", "-", "-", CauseSyntax, 2);
    expect_text("lone_dot_illegal", "STATE IDLE;\nRUNTEST .# 3 TCK;", "-", "-", CauseIllegalChar,
                2);
    expect_text("lone_dot_eot", "STATE IDLE;\nRUNTEST .", "-", "-", CauseSyntax, 2);
    expect_text("illegal_slash", "STATE IDLE; / comment\n", "-", "-", CauseIllegalChar, 1);
    expect_text("illegal_paren", "SDR 8 TDI (A(5);", "-", "-", CauseIllegalChar, 1);
    expect_text("word_too_long", "STATE IDLE;\nFREQUENCYX 1 HZ;", "-", "-", CauseWordTooLong, 2);
    expect_text("word_nine", "STATE IRCAPTURE IREXIT1 IRPAUSE;", "-", "-", CauseIllegalPath, 1);
    expect_text("number_e", "RUNTEST 1E SEC;", "-", "-", CauseSyntax, 1);
    expect_text("number_dots", "\nRUNTEST 1.5.2 SEC;", "-", "-", CauseSyntax, 2);
    expect_text("number_letter", "SDR 8X TDI (1);", "-", "-", CauseSyntax, 1);
    expect_text("length_fraction", "SDR 8.0 TDI (1);", "-", "-", CauseSyntax, 1);
    // A word ends at the first byte that cannot continue it, so a "." right after a word starts
    // a number.
    expect_text("dot_after_word", "FREQUENCY.5E7 HZ;\nSTATE IDLE;", "0", "-", CauseNone, 0);
    tb_util_pkg::check(model.edges[0].tck_div == 40 && model.clamps == 0, $sformatf(
                       "dot_after_word: TCK_DIV %0d, expected 40 (5 MHz)", model.edges[0].tck_div));
    expect_text("dot_after_word_runtest", "STATE IDLE; RUNTEST.5E-6 SEC;", "0", "-", CauseNone, 0);
    tb_util_pkg::check(model.runs.size() == 1 && model.runs[0].min_cycles == 64'd200,
                       "dot_after_word_runtest: 0.5 us is 200 PCLK cycles");
    expect_text("dot_after_state", "RUNTEST IDLE.25E-6 SEC;", "0", "-", CauseNone, 0);
    tb_util_pkg::check(model.runs.size() == 1 && model.runs[0].min_cycles == 64'd100,
                       "dot_after_state: 0.25 us is 100 PCLK cycles");
    expect_text("dot_after_word_enddr", "STATE IDLE;\nENDDR.5;", "-", "-", CauseSyntax, 2);
    // A sign after the exponent's digits is outside the number: an illegal character. Right
    // after "E" and its own sign it is still a malformed number.
    expect_text("sign_after_exp_neg", "STATE IDLE;\nRUNTEST 5E-1+ SEC;", "-", "-", CauseIllegalChar,
                2);
    expect_text("sign_after_exp", "RUNTEST 5E1- SEC;", "-", "-", CauseIllegalChar, 1);
    expect_text("sign_after_exp_digit", "FREQUENCY 1E7+5 HZ;", "-", "-", CauseIllegalChar, 1);
    expect_text("sign_after_int", "RUNTEST 5+ SEC;", "-", "-", CauseIllegalChar, 1);
    expect_text("sign_twice", "RUNTEST 5E+-1 SEC;", "-", "-", CauseSyntax, 1);
    expect_text("e_semi", "RUNTEST 0E;", "-", "-", CauseSyntax, 1);
    expect_text("e_illegal", "RUNTEST 0E# SEC;", "-", "-", CauseIllegalChar, 1);
    expect_text("e_sign_illegal", "RUNTEST 0E+# SEC;", "-", "-", CauseIllegalChar, 1);
    expect_text("e_sign_eot", "STATE IDLE;\n\nRUNTEST 1E-", "-", "-", CauseSyntax, 3);
    // A "." needs a digit after it: "digits [. digits]". A fraction 0 that is dropped because
    // the mantissa is full is still a digit.
    expect_text("dot_no_digit", "FREQUENCY 1000000. HZ;", "-", "-", CauseSyntax, 1);
    expect_text("dot_then_e", "FREQUENCY 1000000.E1 HZ;", "-", "-", CauseSyntax, 1);
    expect_text("dot_no_digit_line", "RUNTEST 0.\n\n\n;", "-", "-", CauseSyntax, 1);
    expect_text("dot_no_digit_semi", "STATE IDLE;\nRUNTEST 1 TCK 1.;", "-", "-", CauseSyntax, 2);
    expect_text("dot_no_digit_eot", "STATE IDLE;\nRUNTEST 1.", "-", "-", CauseSyntax, 2);
    expect_text("dot_no_digit_sign", "RUNTEST 1.+ SEC;", "-", "-", CauseIllegalChar, 1);
    expect_text("dot_dropped_zero", "STATE IDLE;\nRUNTEST 4294967295.0E-16 SEC;", "0", "-",
                CauseNone, 0);
    tb_util_pkg::check(model.runs.size() == 1 && model.runs[0].min_cycles == 64'd172,
                       "dot_dropped_zero: 4294967295E-16 s is 172 PCLK cycles");
    expect_text("length_zero", "SDR 0 TDI (0);", "-", "-", CauseSyntax, 1);
    expect_text("ir_too_long", "SIR 1025 TDI (0);", "-", "-", CauseTooLong, 1);
    expect_text("hdr_too_long", "HDR 257 TDI (0);", "-", "-", CauseTooLong, 1);
    expect_text("field_twice", "SDR 4 TDI (1) TDI (2);", "-", "-", CauseSyntax, 1);
    expect_text("eot_statement", "STATE IDLE;\nSDR 8 TDI (A5)\n", "-", "-", CauseSyntax, 3);
    expect_text("eot_hex", "SDR 8 TDI (A5\n", "-", "-", CauseSyntax, 2);
    expect_text("paren_comment", "SDR 8 TDI (A ! four bits\n 5 // and four\n);", "01000000000110",
                "11111010010111", CauseNone, 0);
    expect_text("empty_hex", "SDR 4 TDI ();", "0100000110", "1111000011", CauseNone, 0);
    expect_text("beyond_line", "SDR 8 TDI (\n1\nFF);", "-", "-", CauseBeyondLength, 3);
    expect_text("smask_beyond", "SDR 4 TDI (1) SMASK (1F);", "-", "-", CauseBeyondLength, 1);
    expect_text("leading_zeros",
                "SDR 4 TDI (00000000000000000000000000000000000000000000000000005);", "0100000110",
                "1111101011", CauseNone, 0);
    // The example of the SVF player specification ("Compare"): 13 edges from Run-Test/Idle.
    expect_text("doc_example", "STATE IDLE;\nSDR 8 TDI (A5) TDO (3C) MASK (FF);", {
                "0", "1000000000110"}, {"1", "1111010010111"}, CauseNone, 0);
    begin
      string cmp;
      cmp = "";
      foreach (model.edges[k])
      cmp = {cmp, model.edges[k].cmp ? (model.edges[k].exp_tdo ? "1" : "0") : "-"};
      tb_util_pkg::check(cmp == "----00111100--", {"doc_example: TDO compare ", cmp});
    end
    expect_text("unsupported_pio", "PIO (HLUD);", "-", "-", CauseUnsupported, 1);
    expect_text("unsupported_trst", "TRST OFF;\nTRST ON;", "-", "-", CauseUnsupported, 2);
    expect_text("trst_ok", "TRST ABSENT;\nTRST Z;\nSTATE IDLE;", "0", "-", CauseNone, 0);
    // Overlay: under EXTEST the masked cells 48..53 shift 0 and cell 54 shifts 1.
    ones201 = "";
    for (int k = 0; k < 50; k++) ones201 = {ones201, "F"};
    ones201 = {"1", ones201};
    expect_text("overlay", {"SIR 4 TDI (0);\nSDR 201 TDI (", ones201, ");"}, "-", "-", CauseNone,
                0);
    begin
      bit overlay_ok;
      int first_bit;
      overlay_ok = 1'b1;
      first_bit  = 11 + 3;
      for (int i = 0; i < 201; i++) begin
        bit expect_tdi;
        expect_tdi = (i >= 48 && i <= 53) ? 1'b0 : 1'b1;
        if (model.edges[first_bit+i].tdi != expect_tdi) overlay_ok = 1'b0;
      end
      tb_util_pkg::check(overlay_ok && model.edges.size() == 11 + 3 + 201 + 2,
                         "overlay: masked cells carry their safe values");
    end
    // Guard: a 10-bit scan under EXTEST: at Exit1-DR the TMS high is forced low (Pause-DR).
    expect_text("guard", "SIR 4 TDI (0);\nSDR 10 TDI (0);", {"01100000110", "1000000000001", "00"},
                "-", CauseNone, 0);
    tb_util_pkg::check(model.edges[24].trip && !model.edges[23].trip,
                       "guard: the trip is at the exit edge");
    // Landing from Pause-DR under EXTEST: Exit2 (1), Shift (0), L image bits, five TMS high.
    begin
      fol_snap_t s;
      s.state = TapPauseDr;
      s.synced = 1'b1;
      s.bsr = 1'b1;
      model.landing(s, tms_q, tdi_q, image_at);
      tb_util_pkg::check(
          tms_q.size() == 2 + 201 + 5 && image_at.size() == 1 && image_at[0] == 2
                         && tdi_q[2+54] == 1'b1 && tdi_q[2+53] == 1'b0 && tms_q[2+200] == 1'b1,
          "landing DR_IMAGE from Pause-DR");
      s.synced = 1'b0;
      model.landing(s, tms_q, tdi_q, image_at);
      tb_util_pkg::check(tms_q.size() == 2 * 201 + 11, "landing UNKNOWN has 2L + 11 edges");
      s.synced = 1'b1;
      s.state = TapShiftIr;
      s.bsr = 1'b0;
      model.landing(s, tms_q, tdi_q, image_at);
      tb_util_pkg::check(tms_q.size() == 4 + 5, "landing IR_FILL from Shift-IR");
      s.state = TapIdle;
      model.landing(s, tms_q, tdi_q, image_at);
      tb_util_pkg::check(tms_q.size() == 5, "landing FIVE_HIGH from Run-Test/Idle");
    end

    // Against the chain: the IDCODE compare passes, a wrong bit 0 fails at the first data bit
    // (edge 11 + 3), a masked wrong bit passes, and the guard trips at edge 24.
    expect_run("idcode_pass", "SIR 4 TDI (2);\nSDR 32 TDI (0) TDO (12345093) MASK (FFFFFFFF);",
               CauseNone, -1, 0);
    expect_run("idcode_fail", "SIR 4 TDI (2);\nSDR 32 TDI (0) TDO (12345092);", CauseTdoMismatch,
               14, 2);
    expect_run("idcode_masked", "SIR 4 TDI (2);\nSDR 32 TDI (0) TDO (12345092) MASK (FFFFFFFE);",
               CauseNone, -1, 0);
    expect_run("idcode_bit31", "SIR 4 TDI (2);\n\nSDR 32 TDI (0) TDO (92345093);", CauseTdoMismatch,
               14 + 31, 3);
    // The IR capture pattern (...01) on TDO of a SIR.
    expect_run("ir_capture", "SIR 4 TDI (F) TDO (1) MASK (3);", CauseNone, -1, 0);
    expect_run("ir_capture_bad", "SIR 4 TDI (F) TDO (2) MASK (3);", CauseTdoMismatch, 5, 1);
    // TDO is compared only in the command that gives it; MASK persists.
    expect_run("tdo_once", "SIR 4 TDI (2);\nSDR 32 TDI (0) TDO (12345093);\nSDR 32;", CauseNone, -1,
               0);
    expect_run("guard_run", "SIR 4 TDI (0);\nSDR 10 TDI (0);", CauseGuardTrip, 24, 2);
    // SAMPLE/PRELOAD then capture of the latches' power-on values: all zero on this board.
    expect_run("sample", {"SIR 4 TDI (1);\nSDR 201 TDI (0) TDO (0) MASK (", ones201, ");"},
               CauseNone, -1, 0);
    tb_util_pkg::report("ref_selftest");
    $finish;
  end

endmodule
