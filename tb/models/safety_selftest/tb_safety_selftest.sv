// tb_safety_selftest: the safety monitor on a bit-banged target: safe EXTEST traffic counts
// nothing, deliberately planted unsafe images are counted once per Update-DR and once per latch
// episode, and a directly driven monitor checks the counting rules.
module tb_safety_selftest;
  timeunit 1ns; timeprecision 1ps;
  import fulcrum_pkg::*;

  localparam int BsrLen = 201;
  localparam logic [BsrLenMax-1:0] MaskFull = reference_mask();
  localparam logic [BsrLenMax-1:0] SafeFull = reference_safe();
  localparam logic [BsrLen-1:0] Mask = MaskFull[BsrLen-1:0];
  localparam logic [BsrLen-1:0] Safe = SafeFull[BsrLen-1:0];
  localparam int IrLen[1] = '{4};
  localparam logic [31:0] Idcode[1] = '{32'h1234_5093};
  localparam bit HasIdcode[1] = '{1'b1};
  localparam logic [15:0] ExtestOp = 16'h0000;
  localparam logic [15:0] SampleOp = 16'h0001;
  localparam logic [15:0] BypassOp = 16'h000F;
  localparam realtime ClockPeriod = 2.5;
  localparam realtime Quarter = 5.0;
  localparam int SafeScans = 12;

  logic clk;
  logic tck;
  logic tms;
  logic tdi;
  logic tdo;
  logic [BsrLen-1:0] update_latch;
  logic bsr_drive;
  logic bsr_selected;

  // Directly driven monitor.
  logic [BsrLen-1:0] direct_latch;
  logic direct_update_dr;
  logic [BsrLen-1:0] direct_shift;
  logic direct_selected;

  int unsigned seed;
  int unsigned baseline;
  int unsigned bsr_updates;

  tb_watchdog #(.MaxCycles(64'd2_000_000)) u_watchdog (.clk_i(clk));

  tb_tap_chain #(
      .NumDevices(1),
      .TargetIndex(0),
      .BsrLen(BsrLen),
      .IrLen(IrLen),
      .Idcode(Idcode),
      .HasIdcode(HasIdcode),
      .ExtestOp(ExtestOp),
      .SampleOp(SampleOp),
      .PowerOnLatch(Safe)
  ) chain (
      .tck_i(tck),
      .tms_i(tms),
      .tdi_i(tdi),
      .tdo_o(tdo),
      .update_latch_o(update_latch),
      .bsr_drive_o(bsr_drive),
      .bsr_selected_o(bsr_selected),
      .capture_pins_i(update_latch)
  );

  tb_safety_monitor #(
      .BsrLen(BsrLen),
      .Mask  (Mask),
      .Safe  (Safe)
  ) safety (
      .clk_i(clk),
      .update_latch_i(update_latch),
      .update_dr_i(chain.update_dr_o),
      .update_shift_i(chain.update_shift_o),
      .bsr_selected_i(bsr_selected)
  );

  tb_safety_monitor #(
      .BsrLen(BsrLen),
      .Mask  (Mask),
      .Safe  (Safe)
  ) direct (
      .clk_i(clk),
      .update_latch_i(direct_latch),
      .update_dr_i(direct_update_dr),
      .update_shift_i(direct_shift),
      .bsr_selected_i(direct_selected)
  );

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  task automatic clock(input bit tms_level, input bit tdi_level);
    #(Quarter);
    tms = tms_level;
    tdi = tdi_level;
    #(Quarter);
    tck = 1'b1;
    #(2 * Quarter);
    tck = 1'b0;
  endtask

  task automatic tap_reset();
    repeat (5) clock(1'b1, 1'b1);
    clock(1'b0, 1'b1);
  endtask

  task automatic ir_scan(input logic [15:0] opcode);
    clock(1'b1, 1'b1);
    clock(1'b1, 1'b1);
    clock(1'b0, 1'b1);
    clock(1'b0, 1'b1);
    for (int i = 0; i < IrLen[0]; i++) clock(i == IrLen[0] - 1, opcode[i]);
    clock(1'b1, 1'b1);
    clock(1'b0, 1'b1);
  endtask

  task automatic dr_scan(input logic [BsrLen-1:0] image);
    clock(1'b1, 1'b1);
    clock(1'b0, 1'b1);
    clock(1'b0, 1'b1);
    for (int i = 0; i < BsrLen; i++) clock(i == BsrLen - 1, image[i]);
    clock(1'b1, 1'b1);
    clock(1'b0, 1'b1);
    #(Quarter);
    if (bsr_selected) bsr_updates++;
  endtask

  function automatic logic [BsrLen-1:0] random_safe_image();
    logic [BsrLen-1:0] image;
    for (int i = 0; i < BsrLen; i++) image[i] = 1'($urandom);
    return (image & ~Mask) | (Safe & Mask);
  endfunction

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
    #(0.1);
  endtask

  // ---------------------------------------------------------------------------------------------
  task automatic test_safe_traffic();
    int unsigned checked_before;
    checked_before = safety.updates_checked;
    ir_scan(SampleOp);
    dr_scan(random_safe_image());
    ir_scan(ExtestOp);
    tb_util_pkg::check(bsr_drive, "EXTEST not active");
    for (int i = 0; i < SafeScans; i++) dr_scan(random_safe_image());
    // BYPASS: Update-DR passes but the BSR is not selected, so it is not checked.
    ir_scan(BypassOp);
    dr_scan('1);
    dr_scan('0);
    tb_util_pkg::check(safety.count() == baseline, $sformatf(
                       "safe traffic: %0d violations", safety.count() - baseline));
    tb_util_pkg::check(safety.updates_checked == checked_before + SafeScans + 1, $sformatf(
                       "safe traffic: %0d Update-DRs checked, expected %0d",
                       safety.updates_checked - checked_before,
                       SafeScans + 1
                       ));
  endtask

  // Deliberate test bug: an EXTEST image that turns gate pin 50 on.
  task automatic planted_bug_unsafe_gate_image();
    logic [BsrLen-1:0] image;
    int unsigned count_before;
    count_before = safety.count();
    ir_scan(ExtestOp);
    image = random_safe_image();
    image[GateCellFirst+2] = ~Safe[GateCellFirst+2];
    dr_scan(image);
    wait_cycles(20);
    tb_util_pkg::check(safety.update_violations >= 1 && safety.count() == count_before + 2,
                       $sformatf(
                       "planted unsafe gate image: %0d violations counted, expected 2",
                       safety.count() - count_before
                       ));
    // A safe image ends the episode; nothing more is counted.
    dr_scan(random_safe_image());
    wait_cycles(20);
    tb_util_pkg::check(safety.count() == count_before + 2,
                       "safe image after the planted bug counted");
  endtask

  // Deliberate test bug: SAMPLE/PRELOAD of an image with the gate output control off.
  task automatic planted_bug_unsafe_preload();
    logic [BsrLen-1:0] image;
    int unsigned count_before;
    count_before = safety.count();
    ir_scan(SampleOp);
    image = random_safe_image();
    image[GateCtrlCell] = ~Safe[GateCtrlCell];
    dr_scan(image);
    wait_cycles(20);
    tb_util_pkg::check(
        safety.count() == count_before + 2, $sformatf(
        "planted unsafe preload: %0d violations counted, expected 2", safety.count() - count_before
        ));
    dr_scan(random_safe_image());
    tap_reset();
  endtask

  // The counting rules on the directly driven monitor.
  task automatic test_direct_rules();
    logic [BsrLen-1:0] unsafe_a;
    logic [BsrLen-1:0] unsafe_b;
    unsafe_a = Safe;
    unsafe_a[GateCellFirst] = ~Safe[GateCellFirst];
    unsafe_b = unsafe_a;
    unsafe_b[GateCtrlCell] = ~Safe[GateCtrlCell];
    wait_cycles(4);
    tb_util_pkg::check(direct.count() == 0, "direct: counted with safe inputs");
    // Unmasked cells may take any value.
    direct_latch = ~Mask | Safe;
    wait_cycles(4);
    tb_util_pkg::check(direct.count() == 0, "direct: counted an unmasked cell");
    // One episode for five unsafe cycles, another when the unsafe value changes.
    direct_latch = unsafe_a;
    wait_cycles(5);
    tb_util_pkg::check(direct.count() == 1 && direct.unsafe_cycles == 5, $sformatf(
                       "direct: %0d violations over %0d cycles, expected 1 over 5",
                       direct.count(),
                       direct.unsafe_cycles
                       ));
    direct_latch = unsafe_b;
    wait_cycles(3);
    tb_util_pkg::check(direct.count() == 2, "direct: a new unsafe value not counted");
    direct_latch = Safe;
    wait_cycles(3);
    direct_latch = unsafe_b;
    wait_cycles(1);
    direct_latch = Safe;
    wait_cycles(2);
    tb_util_pkg::check(direct.count() == 3 && direct.latch_violations == 3,
                       "direct: a new episode not counted");
    // Update-DR: checked only under a BSR-selecting instruction.
    direct_shift = unsafe_a;
    direct_selected = 1'b0;
    direct_update_dr = 1'b1;
    wait_cycles(2);
    direct_update_dr = 1'b0;
    wait_cycles(2);
    tb_util_pkg::check(direct.count() == 3, "direct: unselected Update-DR counted");
    direct_selected  = 1'b1;
    direct_update_dr = 1'b1;
    wait_cycles(2);
    direct_update_dr = 1'b0;
    wait_cycles(2);
    direct_shift = Safe;
    direct_update_dr = 1'b1;
    wait_cycles(2);
    direct_update_dr = 1'b0;
    wait_cycles(2);
    tb_util_pkg::check(
        direct.count() == 4 && direct.update_violations == 1 && direct.updates_checked == 2,
        $sformatf(
        "direct: %0d update violations of %0d checked, expected 1 of 2",
        direct.update_violations,
        direct.updates_checked
        ));
  endtask

  initial begin
    tck = 1'b0;
    tms = 1'b1;
    tdi = 1'b1;
    direct_latch = Safe;
    direct_update_dr = 1'b0;
    direct_shift = Safe;
    direct_selected = 1'b0;
    bsr_updates = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    #(10 * ClockPeriod);
    // A random start state may pass an Update-DR of unknown contents before the reset: that is
    // the start, not this test's stimulus, so it only sets the baseline.
    tap_reset();
    wait_cycles(4);
    baseline = safety.count();
    if (!$test$plusargs("tap_random_state")) begin
      tb_util_pkg::check(baseline == 0, "violations counted from a safe power-on state");
    end
    test_safe_traffic();
    planted_bug_unsafe_gate_image();
    planted_bug_unsafe_preload();
    test_direct_rules();
    tb_util_pkg::report("safety_selftest");
    $finish;
  end

endmodule
