// tb_landing: unit test of fulcrum_safe_landing. Four configurations run side by side: BSR_LEN
// 201 with and without resync_en, the shortest BSR (2) and the longest (1024).
module tb_landing;
  timeunit 1ns; timeprecision 1ps;
  import fulcrum_pkg::*;

  localparam realtime ClockPeriod = 2.5;
  localparam int unsigned NumEnvs = 4;

  function automatic cfg_t make_cfg(int unsigned bsr_len, bit resync);
    cfg_t c;
    c = CfgDefault;
    c.bsr_len = 16'(bsr_len);
    if (c.max_chain < c.bsr_len + 16'd16) c.max_chain = c.bsr_len + 16'd16;
    c.resync_en = resync;
    return c;
  endfunction

  localparam cfg_t CfgResync = make_cfg(201, 1'b1);
  localparam cfg_t CfgNoResync = make_cfg(201, 1'b0);
  localparam cfg_t CfgShort = make_cfg(2, 1'b0);
  localparam cfg_t CfgLong = make_cfg(1024, 1'b1);

  logic clk;
  bit   finished[NumEnvs];

  initial clk = 1'b0;
  always #(ClockPeriod / 2) clk = ~clk;

  tb_watchdog #(.MaxCycles(64'd20_000_000)) watchdog (.clk_i(clk));

  tb_landing_env #(
      .Cfg  (CfgResync),
      .EnvId(0)
  ) env_resync (
      .clk_i(clk),
      .finished_o(finished[0])
  );
  tb_landing_env #(
      .Cfg  (CfgNoResync),
      .EnvId(1)
  ) env_noresync (
      .clk_i(clk),
      .finished_o(finished[1])
  );
  tb_landing_env #(
      .Cfg  (CfgShort),
      .EnvId(2)
  ) env_short (
      .clk_i(clk),
      .finished_o(finished[2])
  );
  tb_landing_env #(
      .Cfg(CfgLong),
      .EnvId(3),
      .StatesStride(4)
  ) env_long (
      .clk_i(clk),
      .finished_o(finished[3])
  );

  initial begin
    string test;
    if (!$value$plusargs("test=%s", test)) test = "random";
    wait (finished[0] && finished[1] && finished[2] && finished[3]);
    tb_util_pkg::report({"landing_", test});
    $finish;
  end

endmodule
