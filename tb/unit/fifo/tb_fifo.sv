// tb_fifo: unit test of fulcrum_fifo. Four geometries run side by side: the default (16 x 16),
// the smallest depth (2), a short one (4) and the largest (128, with an odd width).
module tb_fifo;
  timeunit 1ns; timeprecision 1ps;

  localparam realtime ClockPeriod = 2.5;
  localparam int unsigned NumEnvs = 4;

  logic clk;
  bit   finished[NumEnvs];

  initial clk = 1'b0;
  always #(ClockPeriod / 2) clk = ~clk;

  tb_watchdog #(.MaxCycles(64'd400_000)) watchdog (.clk_i(clk));

  tb_fifo_env #(
      .Width(16),
      .Depth(16),
      .EnvId(0)
  ) env_default (
      .clk_i(clk),
      .finished_o(finished[0])
  );
  tb_fifo_env #(
      .Width(8),
      .Depth(2),
      .EnvId(1)
  ) env_smallest (
      .clk_i(clk),
      .finished_o(finished[1])
  );
  tb_fifo_env #(
      .Width(16),
      .Depth(4),
      .EnvId(2)
  ) env_short (
      .clk_i(clk),
      .finished_o(finished[2])
  );
  tb_fifo_env #(
      .Width(5),
      .Depth(128),
      .EnvId(3),
      .RandomCycles(30000)
  ) env_largest (
      .clk_i(clk),
      .finished_o(finished[3])
  );

  initial begin
    string test;
    int unsigned seed;
    if (!$value$plusargs("test=%s", test)) test = "all";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    wait (finished[0] && finished[1] && finished[2] && finished[3]);
    tb_util_pkg::report({"fifo_", test});
    $finish;
  end

endmodule
