// fulcrum_tck_gen: free-running tick for the TAP driver and the safe landing. One registered
// one-cycle tick every tck_div_i PCLK cycles (two ticks per TCK period); a new divider takes
// effect at the next reload, and a divider of 0 behaves as 1.
module fulcrum_tck_gen
  import fulcrum_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic [15:0] tck_div_i,
    output logic        tick_o
);

  localparam logic [15:0] CountOne = 16'd1;

  // Cycles left in the current period; the period ends in the cycle the count is 1 (or 0).
  logic [15:0] count_q;
  logic        tick_q;
  logic        reload;

  // Comparing with 1 instead of decrementing the divider keeps the reload path free of an adder.
  assign reload = (count_q <= CountOne);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= Cfg.tck_div_rst;
      tick_q  <= 1'b0;
    end else begin
      tick_q <= reload;
      if (reload) begin
        count_q <= tck_div_i;
      end else begin
        count_q <= count_q - CountOne;
      end
    end
  end

  assign tick_o = tick_q;

`ifndef SYNTHESIS
  // A net of its own keeps the reset's asynchronous use in the flops apart from the checks.
  logic in_reset;
  assign in_reset = !rst_ni;

  // A tick marks a reload: the count holds the divider sampled in the previous cycle.
  assert property (@(posedge clk_i) disable iff (in_reset) tick_o |-> count_q == $past(tck_div_i))
  else $error("fulcrum_tck_gen: tick without a reload");

  // Between reloads the count steps down by one, so the period is exactly the divider.
  assert property (@(posedge clk_i) disable iff (in_reset) !reload |=> !tick_o && count_q == $past(
      count_q
  ) - CountOne)
  else $error("fulcrum_tck_gen: count did not step down by one");

  // A divider of 2 or more gives a one-cycle pulse.
  assert property (@(posedge clk_i) disable iff (in_reset) tick_o && count_q > CountOne |=> !tick_o)
  else $error("fulcrum_tck_gen: tick longer than one cycle");
`endif

endmodule
