// fulcrum_sync_2ff: two-flop synchronizer for signals asynchronous to PCLK (TDO).
// The only place in the design where an asynchronous input is sampled.
module fulcrum_sync_2ff #(
    parameter int unsigned Width = 1,
    parameter logic [Width-1:0] ResetValue = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o
);

  if (Width < 1) begin : gen_width_check
    $error("fulcrum_sync_2ff: Width must be at least 1");
  end

  // The first flop may go metastable; the second gives it a full cycle to resolve.
  logic [Width-1:0] meta_q;
  logic [Width-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= ResetValue;
      sync_q <= ResetValue;
    end else begin
      meta_q <= d_i;
      sync_q <= meta_q;
    end
  end

  assign q_o = sync_q;

`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset only to switch the checks off, not as logic.
  /* verilator lint_off SYNCASYNCNET */
  default clocking cb_checks @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Cleared by the asynchronous reset itself, so a reset pulse between two clock edges also
  // switches the checks off for the cycle after it.
  logic checks_armed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checks_armed_q <= 1'b0;
    end else begin
      checks_armed_q <= 1'b1;
    end
  end

  // The output is the input delayed by exactly two cycles: no bypass, no extra stage.
  assert property (checks_armed_q |-> meta_q == $past(d_i))
  else $error("fulcrum_sync_2ff: first stage does not follow the input");
  assert property (checks_armed_q |-> sync_q == $past(meta_q))
  else $error("fulcrum_sync_2ff: second stage does not follow the first");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
