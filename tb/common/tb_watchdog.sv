// tb_watchdog: ends a test that runs longer than its cycle budget, as a failure.
module tb_watchdog #(
    parameter longint unsigned MaxCycles = 64'd10_000_000
) (
    input logic clk_i
);

  longint unsigned cycles_seen;

  initial cycles_seen = 0;

  always @(posedge clk_i) begin
    cycles_seen = cycles_seen + 1;
    if (cycles_seen >= MaxCycles) begin
      $display("TB_RESULT FAIL watchdog: %0d cycles without completion", cycles_seen);
      $finish;
    end
  end

endmodule
