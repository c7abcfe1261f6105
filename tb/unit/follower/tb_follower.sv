// tb_follower: unit test of fulcrum_tap_follower against the reference model tb_follower_ref,
// for the default configuration, a short BSR with wide bypass geometry and the largest BSR.
module tb_follower;
  timeunit 1ns; timeprecision 1ps;
  import fulcrum_pkg::*;

  localparam realtime ClockPeriod = 2.5;
  localparam int unsigned NumEnvs = 3;

  function automatic cfg_t small_cfg();
    cfg_t cfg;
    cfg = CfgDefault;
    cfg.bsr_len = 16'd9;
    cfg.max_chain = 16'd60;
    cfg.ir_shadow_w = 8'd20;
    cfg.mask_rst = '0;
    cfg.mask_rst[8:0] = 9'b1_0011_0010;
    cfg.safe_rst = '0;
    cfg.safe_rst[8:0] = 9'b1_0001_0000;
    return cfg;
  endfunction

  function automatic cfg_t large_cfg();
    cfg_t cfg;
    cfg = CfgDefault;
    cfg.bsr_len = 16'd1024;
    cfg.max_chain = 16'd1100;
    cfg.ir_shadow_w = 8'd64;
    cfg.mask_rst = '0;
    cfg.mask_rst[1023:1016] = '1;
    cfg.mask_rst[3:0] = '1;
    cfg.safe_rst = '0;
    cfg.safe_rst[1023] = 1'b1;
    cfg.safe_rst[1] = 1'b1;
    return cfg;
  endfunction

  localparam cfg_t CfgSmall = small_cfg();
  localparam cfg_t CfgLarge = large_cfg();

  logic clk;
  bit   finished[NumEnvs];

  initial clk = 1'b0;
  always #(ClockPeriod / 2) clk = ~clk;

  tb_watchdog #(.MaxCycles(64'd20_000_000)) watchdog (.clk_i(clk));

  tb_follower_env #(
      .Cfg(CfgDefault),
      .EnvId(0),
      .MaxPre(4),
      .MaxPost(4),
      .RandomSteps(2500)
  ) env_default (
      .clk_i(clk),
      .finished_o(finished[0])
  );
  tb_follower_env #(
      .Cfg(CfgSmall),
      .EnvId(1),
      .MaxPre(20),
      .MaxPost(20),
      .RandomSteps(8000)
  ) env_small (
      .clk_i(clk),
      .finished_o(finished[1])
  );
  tb_follower_env #(
      .Cfg(CfgLarge),
      .EnvId(2),
      .MaxPre(30),
      .MaxPost(40),
      .RandomSteps(500)
  ) env_large (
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
    tb_util_pkg::report({"follower_", test});
    $finish;
  end

endmodule
