// tb_datapath: unit test of fulcrum_datapath. Four configurations run side by side: the defaults
// (BSR_LEN 201, eight IDCODE words, 32-bit IR shadow), the shortest BSR with one IDCODE word and
// a 64-bit IR shadow, a mid-size one with a 16-bit IR shadow, and the longest BSR (1024) with
// sixteen IDCODE words.
module tb_datapath;
  timeunit 1ns; timeprecision 1ps;
  import fulcrum_pkg::*;

  localparam realtime ClockPeriod = 2.5;
  localparam int unsigned NumEnvs = 4;

  function automatic cfg_t make_cfg(int unsigned bsr_len, int unsigned idcode_depth,
                                    int unsigned ir_shadow_w);
    cfg_t cfg;
    cfg = CfgDefault;
    cfg.bsr_len = 16'(bsr_len);
    if (cfg.max_chain < cfg.bsr_len + 16'd16) cfg.max_chain = cfg.bsr_len + 16'd16;
    cfg.idcode_depth = 8'(idcode_depth);
    cfg.ir_shadow_w  = 8'(ir_shadow_w);
    return cfg;
  endfunction

  localparam cfg_t CfgDefaultDp = make_cfg(201, 8, 32);
  localparam cfg_t CfgShortest = make_cfg(2, 1, 64);
  localparam cfg_t CfgMid = make_cfg(37, 3, 16);
  localparam cfg_t CfgLongest = make_cfg(1024, 16, 32);

  logic clk;
  bit   finished[NumEnvs];

  initial clk = 1'b0;
  always #(ClockPeriod / 2) clk = ~clk;

  tb_watchdog #(.MaxCycles(64'd8_000_000)) watchdog (.clk_i(clk));

  tb_datapath_env #(
      .Cfg  (CfgDefaultDp),
      .EnvId(0)
  ) env_default (
      .clk_i(clk),
      .finished_o(finished[0])
  );
  tb_datapath_env #(
      .Cfg(CfgShortest),
      .EnvId(1),
      .RandomShifts(100)
  ) env_shortest (
      .clk_i(clk),
      .finished_o(finished[1])
  );
  tb_datapath_env #(
      .Cfg(CfgMid),
      .EnvId(2),
      .RandomShifts(70)
  ) env_mid (
      .clk_i(clk),
      .finished_o(finished[2])
  );
  tb_datapath_env #(
      .Cfg(CfgLongest),
      .EnvId(3),
      .RandomShifts(14),
      .BypassMax(40)
  ) env_longest (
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
    tb_util_pkg::report({"datapath_", test});
    $finish;
  end

endmodule
