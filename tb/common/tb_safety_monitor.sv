// tb_safety_monitor: counts every moment a masked BSR cell of the target holds, or is updated
// with, a value other than its safe value: the update latches every clock cycle, and the shift
// register at every Update-DR under a BSR-selecting instruction.
module tb_safety_monitor #(
    parameter int BsrLen = 201,
    parameter logic [BsrLen-1:0] Mask = '0,
    parameter logic [BsrLen-1:0] Safe = '0
) (
    input logic              clk_i,
    input logic [BsrLen-1:0] update_latch_i,
    input logic              update_dr_i,
    input logic [BsrLen-1:0] update_shift_i,
    input logic              bsr_selected_i
);

  timeunit 1ns; timeprecision 1ps;

  int unsigned              violations;  // latch episodes plus unsafe Update-DRs
  int unsigned              latch_violations;  // episodes: a new unsafe masked latch value
  int unsigned              update_violations;  // Update-DRs that loaded an unsafe image
  int unsigned              unsafe_cycles;  // clock cycles with an unsafe masked latch
  int unsigned              updates_checked;
  logic                     latch_was_unsafe;
  logic        [BsrLen-1:0] last_unsafe_latch;

  initial begin
    violations = 0;
    latch_violations = 0;
    update_violations = 0;
    unsafe_cycles = 0;
    updates_checked = 0;
    latch_was_unsafe = 1'b0;
    last_unsafe_latch = '0;
  end

  function automatic int unsigned count();
    return violations;
  endfunction

  function automatic logic [BsrLen-1:0] unsafe_cells(input logic [BsrLen-1:0] image);
    return (image ^ Safe) & Mask;
  endfunction

  // A latch episode is counted once, when the masked latches turn unsafe or change to another
  // unsafe value; every unsafe cycle is also counted separately.
  always @(posedge clk_i) begin
    if (unsafe_cells(update_latch_i) != '0) begin
      unsafe_cycles++;
      if (!latch_was_unsafe || (update_latch_i & Mask) != (last_unsafe_latch & Mask)) begin
        violations++;
        latch_violations++;
        $display("tb_safety_monitor: masked update latches unsafe at %0t, cells 'h%0h", $time,
                 unsafe_cells(update_latch_i));
      end
      latch_was_unsafe  = 1'b1;
      last_unsafe_latch = update_latch_i;
    end else begin
      latch_was_unsafe = 1'b0;
    end
  end

  always @(posedge update_dr_i) begin
    if (bsr_selected_i) begin
      updates_checked++;
      if (unsafe_cells(update_shift_i) != '0) begin
        violations++;
        update_violations++;
        $display("tb_safety_monitor: Update-DR loads unsafe masked cells at %0t, cells 'h%0h",
                 $time, unsafe_cells(update_shift_i));
      end
    end
  end

endmodule
