// tb_ref_cases: the reference SVF interpreter on every hand-written case file, played against
// the SVF bench's three-device chain: each verdict (pass, or the error cause and line) must be the
// one the file states on its first line. This checks the files and the interpreter together.
module tb_ref_cases;

  timeunit 1ns; timeprecision 1ps;

  import fulcrum_pkg::*;
  import tb_svf_ref_pkg::*;

  localparam int BsrLen = 201;
  localparam realtime HalfPeriod = 5.0;
  localparam logic [31:0] TargetIdcode = 32'h1234_5093;

  logic clk;
  fol_snap_t parked;

  initial clk = 1'b0;
  always #(HalfPeriod) clk = ~clk;

  localparam logic [BsrLen-1:0] SafetyMask = CfgDefault.mask_rst[BsrLen-1:0];
  localparam logic [BsrLen-1:0] SafetySafe = CfgDefault.safe_rst[BsrLen-1:0];
  // The target's latches at power-on: gate pins safe, CE#, OE# and WE# (cells 39..41) high.
  localparam logic [BsrLen-1:0] PowerOnLatch = (SafetySafe & SafetyMask) | (BsrLen'(7) << 39);

  // The SVF bench's chain: device 0 (IR 5, nearest TDO), the target (IR 4), device 2 (IR 6,
  // no IDCODE register).
  localparam int DevIrLen[3] = '{5, 4, 6};
  localparam logic [31:0] DevIdcode[3] = '{32'h0495_5093, TargetIdcode, 32'h0BAD_C0DF};
  localparam bit DevHasIdcode[3] = '{1'b1, 1'b1, 1'b0};
  logic tck3;
  logic tms3;
  logic tdi3;
  logic tdo3;
  logic [BsrLen-1:0] update_latch3;
  logic bsr_drive3;
  logic bsr_selected3;
  logic [BsrLen-1:0] capture_pins3;
  logic [21:0] flash_addr3;
  logic [15:0] flash_data3;
  logic flash_ce_n3;
  logic flash_oe_n3;
  logic [5:0] gate_pins3;
  logic gate_drive3;

  tb_tap_chain #(
      .NumDevices(3),
      .TargetIndex(1),
      .BsrLen(BsrLen),
      .IrLen(DevIrLen),
      .Idcode(DevIdcode),
      .HasIdcode(DevHasIdcode),
      .PowerOnLatch(PowerOnLatch)
  ) chain3 (
      .tck_i(tck3),
      .tms_i(tms3),
      .tdi_i(tdi3),
      .tdo_o(tdo3),
      .update_latch_o(update_latch3),
      .bsr_drive_o(bsr_drive3),
      .bsr_selected_o(bsr_selected3),
      .capture_pins_i(capture_pins3)
  );

  tb_board #(
      .BsrLen(BsrLen)
  ) board3 (
      .update_latch_i(update_latch3),
      .bsr_drive_i(bsr_drive3),
      .flash_data_i(16'h0000),
      .flash_data_oe_i(1'b0),
      .flash_addr_o(flash_addr3),
      .flash_data_o(flash_data3),
      .flash_ce_n_o(flash_ce_n3),
      .flash_oe_n_o(flash_oe_n3),
      .capture_pins_o(capture_pins3),
      .gate_pins_o(gate_pins3),
      .gate_drive_o(gate_drive3)
  );

  tb_watchdog #(.MaxCycles(64'd20_000_000)) watchdog (.clk_i(clk));

  tb_safety_monitor #(
      .BsrLen(BsrLen),
      .Mask  (SafetyMask),
      .Safe  (SafetySafe)
  ) safety (
      .clk_i(clk),
      .update_latch_i(update_latch3),
      .update_dr_i(chain3.update_dr_o),
      .update_shift_i(chain3.update_shift_o),
      .bsr_selected_i(bsr_selected3)
  );

  task automatic play3(svf_ref m, ref bit tdo_q[$]);
    foreach (m.edges[k]) begin
      tms3 = m.edges[k].tms;
      tdi3 = m.edges[k].tdi;
      #(HalfPeriod);
      tdo_q.push_back(tdo3);
      tck3 = 1'b1;
      #(HalfPeriod);
      tck3 = 1'b0;
    end
  endtask

  task automatic chain3_reset();
    tms3 = 1'b1;
    tdi3 = 1'b1;
    repeat (5) begin
      #(HalfPeriod);
      tck3 = 1'b1;
      #(HalfPeriod);
      tck3 = 1'b0;
    end
  endtask

  // Every hand-written case file on the three-device chain: the verdict must be the one the
  // file states, and a legal file must make no Update-DR of an unsafe image.
  task automatic case_files();
    svf_ref m;
    string  names[$];
    m = new();
    m.fol.dr_pre = 1;
    m.fol.dr_post = 1;
    m.fol.ir_pre = 5;
    m.fol.ir_len = 4;
    m.fol.ir_post = 6;
    for (int c = 48; c <= 54; c++) m.fol.mask[c] = 1'b1;
    m.fol.safe[54] = 1'b1;
    m.fol.non_bsr_op[0] = 16'h0002;
    m.fol.non_bsr_en[0] = 1'b1;
    names.delete();
    for (int n = 0; n < CaseCount; n++) names.push_back(CaseNames[n]);
    for (int n = 0; n < NumberCaseCount; n++) names.push_back(NumberCaseNames[n]);
    foreach (names[n]) begin
      string text;
      bit ok;
      svf_cause_e exp_cause;
      int exp_line;
      svf_cause_e cause;
      int err_line;
      int err_cmd;
      int err_pos;
      int err_edge;
      bit tdo_q[$];
      int unsigned violations_before;
      text = read_text(case_path(names[n]), ok);
      tb_util_pkg::check(ok, {"case ", names[n], ": file not readable"});
      if (!ok) continue;
      ok = case_expectation(text, exp_cause, exp_line);
      tb_util_pkg::check(ok, {"case ", names[n], ": no expectation on the first line"});
      chain3_reset();
      violations_before = safety.count();
      m.fol.power_on();
      m.fol.synced = 1'b1;
      m.compile(text, parked);
      tdo_q.delete();
      play3(m, tdo_q);
      cause = m.verdict(tdo_q, err_line, err_cmd, err_pos, err_edge);
      tb_util_pkg::check(cause == exp_cause && (cause == CauseNone || err_line == exp_line),
                         $sformatf(
                         "case %s: verdict %s line %0d, expected %s line %0d",
                         names[n],
                         cause_name(
                             cause
                         ),
                         err_line,
                         cause_name(
                             exp_cause
                         ),
                         exp_line
                         ));
      if (cause != exp_cause && err_edge < m.edges.size()) begin
        string seen;
        seen = "";
        for (int k = 0; k < err_edge + 4 && k < m.edges.size(); k++) begin
          seen = {seen, m.edges[k].cmp ? (m.edges[k].exp_tdo ? "1" : "0") : "-"};
        end
        $display("  expected from edge %0d (pos %0d): %s", err_edge, err_pos, seen);
        seen = "";
        for (int k = 0; k < err_edge + 4 && k < tdo_q.size(); k++) begin
          seen = {seen, tdo_q[k] ? "1" : "0"};
        end
        $display("  seen                         : %s", seen);
      end
      // After an error the model plays on as if nothing stopped it (the player lands instead),
      // so only a legal file must leave the masked cells safe.
      if (exp_cause == CauseNone) begin
        tb_util_pkg::check(
            safety.count() == violations_before, $sformatf(
            "case %s: %0d safety violations", names[n], safety.count() - violations_before));
      end
      $display("case %-22s %5d edges, %3d commands, verdict %s line %0d", names[n], m.edges.size(),
               m.commands, cause_name(cause), err_line);
    end
  endtask

  initial begin
    tck3 = 1'b0;
    tms3 = 1'b1;
    tdi3 = 1'b1;
    parked.state = TapReset;
    parked.synced = 1'b1;
    parked.bsr = 1'b0;
    case_files();
    tb_util_pkg::report("ref_cases");
    $finish;
  end

endmodule
