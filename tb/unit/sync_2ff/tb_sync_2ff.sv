// tb_sync_2ff: unit test of fulcrum_sync_2ff: the two-cycle delay and the reset value, for the
// TDO configuration (one bit, reset 1) and two wider ones with other reset values.
module tb_sync_2ff;
  timeunit 1ns; timeprecision 1ps;

  localparam realtime ClockPeriod = 2.5;
  localparam int unsigned NumEnvs = 3;

  logic clk;
  bit   finished[NumEnvs];

  initial clk = 1'b0;
  always #(ClockPeriod / 2) clk = ~clk;

  tb_watchdog #(.MaxCycles(64'd200_000)) watchdog (.clk_i(clk));

  tb_sync_2ff_env #(
      .Width(1),
      .ResetValue(1'b1),
      .EnvId(0)
  ) env_tdo (
      .clk_i(clk),
      .finished_o(finished[0])
  );
  tb_sync_2ff_env #(
      .Width(8),
      .ResetValue(8'hA5),
      .EnvId(1)
  ) env_byte (
      .clk_i(clk),
      .finished_o(finished[1])
  );
  tb_sync_2ff_env #(
      .Width(3),
      .ResetValue(3'b000),
      .EnvId(2)
  ) env_zero (
      .clk_i(clk),
      .finished_o(finished[2])
  );

  initial begin
    string test;
    int unsigned seed;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    do @(posedge clk); while (!(finished[0] && finished[1] && finished[2]));
    tb_util_pkg::report({"sync_2ff_", test});
    $finish;
  end

endmodule
