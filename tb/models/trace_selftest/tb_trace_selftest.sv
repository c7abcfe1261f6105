// tb_trace_selftest: the pin-trace recorder and comparator. Two recordings of the same random
// pin activity must compare equal; copies with deliberate test bugs planted in them (a flipped
// TDI bit, a missing edge, a moved WE# pulse, a flipped TMS bit) must each be flagged.
module tb_trace_selftest;
  timeunit 1ns; timeprecision 1ps;

  import tb_trace_pkg::*;

  localparam int unsigned Edges = 300;
  localparam int unsigned WePulses = 4;

  logic clk;
  logic tck;
  logic tms;
  logic tdi;
  logic tdo;
  logic we_n;

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  tb_watchdog #(.MaxCycles(64'd1_000_000)) watchdog (.clk_i(clk));

  tb_trace_recorder rec (
      .tck_i (tck),
      .tms_i (tms),
      .tdi_i (tdi),
      .tdo_i (tdo),
      .we_n_i(we_n)
  );

  // One pass of pin activity from a fixed seed: TMS/TDI set while TCK is low, TDO after the
  // falling edge, WE# pulses between edges.
  task automatic play(int unsigned seed);
    int unsigned state;
    state = seed;
    // Every pass starts from the same levels, so two passes record the same trace.
    tdo   = 1'b1;
    we_n  = 1'b1;
    for (int unsigned k = 0; k < Edges; k++) begin
      state = state * 32'd1664525 + 32'd1013904223;
      tms   = state[20];
      tdi   = state[21];
      #5 tck = 1'b1;
      #5 tck = 1'b0;
      tdo = state[22];
      if ((k % (Edges / WePulses)) == 7) begin
        #2 we_n = 1'b0;
        #3 we_n = 1'b1;
      end
      #2;
    end
  endtask

  task automatic record(int unsigned seed, output trace_t trace);
    rec.start();
    play(seed);
    rec.stop();
    rec.get(trace);
  endtask

  initial begin
    trace_t first;
    trace_t second;
    trace_t planted;
    int unsigned seed;
    int unsigned failed_before;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    tck  = 1'b0;
    tms  = 1'b1;
    tdi  = 1'b1;
    tdo  = 1'b1;
    we_n = 1'b1;
    #10;
    record(seed, first);
    record(seed, second);
    tb_util_pkg::check(first.edges.size() == Edges, $sformatf(
                       "recorded %0d edges, expected %0d", first.edges.size(), Edges));
    tb_util_pkg::check(first.we_pos.size() == WePulses, $sformatf(
                       "recorded %0d WE# pulses, expected %0d", first.we_pos.size(), WePulses));
    rec.compare(first, second, "identical recordings");

    // Deliberate test bug 1: one TDI bit flipped in a copy.
    planted = second;
    planted.edges[123][TraceTdi] = ~planted.edges[123][TraceTdi];
    failed_before = tb_util_pkg::checks_failed;
    rec.compare(first, planted, "planted: TDI flipped at edge 123");
    tb_util_pkg::expect_planted(failed_before, "TDI flipped at edge 123");

    // Deliberate test bug 2: the last edge dropped from a copy.
    planted = second;
    void'(planted.edges.pop_back());
    failed_before = tb_util_pkg::checks_failed;
    rec.compare(first, planted, "planted: last edge missing");
    tb_util_pkg::expect_planted(failed_before, "last edge missing");

    // Deliberate test bug 3: a WE# pulse moved by one edge in a copy.
    planted = second;
    planted.we_pos[2] = planted.we_pos[2] + 1;
    failed_before = tb_util_pkg::checks_failed;
    rec.compare(first, planted, "planted: WE# pulse 2 one edge late");
    tb_util_pkg::expect_planted(failed_before, "WE# pulse 2 one edge late");

    // Deliberate test bug 4: one TMS bit flipped in a copy.
    planted = second;
    planted.edges[0][TraceTms] = ~planted.edges[0][TraceTms];
    failed_before = tb_util_pkg::checks_failed;
    rec.compare(first, planted, "planted: TMS flipped at edge 0");
    tb_util_pkg::expect_planted(failed_before, "TMS flipped at edge 0");

    tb_util_pkg::report("trace_selftest");
    $finish;
  end

endmodule
