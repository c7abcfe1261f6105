// tb_engine_meter: an independent record of the target-side pins for the scan-engine tests: every
// rising TCK edge (PCLK cycle, TMS, TDI, TDO) and every WE# pulse (edge index, fall, rise cycles).
module tb_engine_meter (
    input logic clk_i,
    input logic tck_i,  // effective levels at the target (board pull-ups applied)
    input logic tms_i,
    input logic tdi_i,
    input logic tdo_i,
    input logic we_n_i
);
  timeunit 1ns; timeprecision 1ps;

  longint unsigned cycle;  // PCLK rising edges since time zero
  int unsigned rises;  // rising TCK edges since clear()
  longint unsigned rise_cycle[$];
  bit rise_tms[$];
  bit rise_tdi[$];
  bit rise_tdo[$];
  int unsigned we_fall_edge[$];  // rising edges seen before each WE# falling edge
  int unsigned we_rise_edge[$];  // rising edges seen before each WE# rising edge
  longint unsigned we_fall_cycle[$];
  longint unsigned we_rise_cycle[$];
  bit enabled;  // record only while set (the pin levels are tracked regardless)
  logic tck_seen;
  logic we_n_seen;

  initial begin
    cycle = 0;
    enabled = 1'b1;
    tck_seen = 1'b0;
    we_n_seen = 1'b1;
    clear();
  end

  function automatic void clear();
    rises = 0;
    rise_cycle.delete();
    rise_tms.delete();
    rise_tdi.delete();
    rise_tdo.delete();
    we_fall_edge.delete();
    we_rise_edge.delete();
    we_fall_cycle.delete();
    we_rise_cycle.delete();
  endfunction

  always @(posedge clk_i) cycle = cycle + 1;

  // The pins are flops on the PCLK rising edge; sampling on the falling edge sees them settled,
  // and the target's TDO (which moves on falling TCK) still holds the level of the rising edge.
  always @(negedge clk_i) begin
    if (enabled && tck_i === 1'b1 && tck_seen !== 1'b1) begin
      rises++;
      rise_cycle.push_back(cycle);
      rise_tms.push_back(tms_i);
      rise_tdi.push_back(tdi_i);
      rise_tdo.push_back(tdo_i);
    end
    if (enabled && we_n_i === 1'b0 && we_n_seen !== 1'b0) begin
      we_fall_edge.push_back(rises);
      we_fall_cycle.push_back(cycle);
    end
    if (enabled && we_n_i === 1'b1 && we_n_seen === 1'b0) begin
      we_rise_edge.push_back(rises);
      we_rise_cycle.push_back(cycle);
    end
    tck_seen  = tck_i;
    we_n_seen = we_n_i;
  end

  // Rising edges recorded between two edge indices (first inclusive, last exclusive) whose TMS
  // level is high.
  function automatic int unsigned tms_high_count(int unsigned first, int unsigned last);
    int unsigned count;
    count = 0;
    for (int unsigned i = first; i < last && i < rises; i++) if (rise_tms[i]) count++;
    return count;
  endfunction

endmodule
