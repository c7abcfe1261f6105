// tb_tck_gen: unit test of fulcrum_tck_gen against a reference model of section 10: one tick every
// tck_div_i cycles, free running, a new value taken at the next reload, 0 behaving as 1.
module tb_tck_gen;
  timeunit 1ns; timeprecision 1ps;
  import fulcrum_pkg::*;

  localparam realtime ClockPeriod = 2.5;
  localparam cfg_t Cfg = CfgDefault;
  localparam int unsigned FirstTickSlack = 2;  // cycles beyond the larger divider after reset
  localparam int unsigned NumModels = 2;

  logic        clk;
  logic        rst_n;
  logic [15:0] div;
  logic        tick;

  fulcrum_tck_gen #(
      .Cfg(Cfg)
  ) dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .tck_div_i(div),
      .tick_o   (tick)
  );

  tb_watchdog #(.MaxCycles(64'd3_000_000)) watchdog (.clk_i(clk));

  initial clk = 1'b0;
  always #(ClockPeriod / 2) clk = ~clk;

  function automatic longint unsigned period_of(logic [15:0] value);
    return (value == 16'd0) ? 1 : longint'(value);
  endfunction

  // -----------------------------------------------------------------------------------------
  // Reference model. The specification fixes the period (the divider present at the reload)
  // but not whether the reload cycle is the tick's cycle or the one before it. Two models run,
  // one per reading; the design must match one of them from the first tick to the end.
  // -----------------------------------------------------------------------------------------
  longint unsigned        cyc;
  longint unsigned        release_cyc;
  logic            [15:0] div_prev;
  logic            [15:0] div_at_release;
  bit                     in_reset;
  bit                     synced;
  bit                     alive             [NumModels];
  longint unsigned        next_tick         [NumModels];
  bit                     mismatch_reported;
  longint unsigned        ticks_seen;
  longint unsigned        last_tick_cyc;

  initial begin
    cyc = 0;
    release_cyc = 0;
    div_prev = '0;
    div_at_release = '0;
    in_reset = 1'b1;
    synced = 1'b0;
    mismatch_reported = 1'b0;
    ticks_seen = 0;
    last_tick_cyc = 0;
    foreach (alive[m]) begin
      alive[m] = 1'b1;
      next_tick[m] = 0;
    end
  end

  // Samples the settled values of each cycle at its closing clock edge.
  always @(posedge clk) begin
    if (!rst_n) begin
      in_reset = 1'b1;
      synced   = 1'b0;
    end else begin
      if (in_reset) begin
        in_reset = 1'b0;
        release_cyc = cyc;
        div_at_release = div;
      end
      if (!synced) begin
        if (tick) begin
          longint unsigned bound;
          bound = period_of(Cfg.tck_div_rst);
          if (period_of(div_at_release) > bound) bound = period_of(div_at_release);
          tb_util_pkg::check(cyc - release_cyc <= bound + FirstTickSlack, $sformatf(
                             "first tick %0d cycles after reset (at most %0d)",
                             cyc - release_cyc,
                             bound + FirstTickSlack
                             ));
          synced = 1'b1;
        end else if (cyc - release_cyc > 64'd65535 + FirstTickSlack) begin
          tb_util_pkg::check(1'b0, "no tick after reset");
          synced = 1'b1;
        end
      end else begin
        for (int m = 0; m < NumModels; m++) begin
          if (alive[m] && (tick != (cyc == next_tick[m]))) alive[m] = 1'b0;
        end
        if (tick || (cyc == next_tick[0]) || (cyc == next_tick[1])) begin
          tb_util_pkg::check(alive[0] || alive[1] || mismatch_reported, $sformatf(
                             "tick %0b at cycle %0d: expected ticks at %0d (divider at the tick) or %0d (divider before it), last tick %0d",
                             tick,
                             cyc,
                             next_tick[0],
                             next_tick[1],
                             last_tick_cyc
                             ));
          if (!alive[0] && !alive[1]) mismatch_reported = 1'b1;
        end
      end
      if (tick) begin
        next_tick[0] = cyc + period_of(div);
        next_tick[1] = cyc + period_of(div_prev);
        ticks_seen++;
        last_tick_cyc = cyc;
      end
    end
    div_prev = div;
    cyc++;
  end

  // -----------------------------------------------------------------------------------------
  // Stimulus.
  // -----------------------------------------------------------------------------------------
  // Waits for the next tick; returns the cycle at which it was sampled.
  task automatic wait_tick(output longint unsigned at_cyc);
    longint unsigned limit;
    limit = cyc + 64'd70000;
    do @(negedge clk); while (!tick && cyc < limit);
    tb_util_pkg::check(tick, "a tick arrived");
    at_cyc = cyc;
  endtask

  // Holds a value, lets it load at a reload, then measures periods directly.
  task automatic measure(logic [15:0] value, int unsigned periods);
    longint unsigned t0;
    longint unsigned t1;
    @(negedge clk);
    div = value;
    wait_tick(t0);  // the reload of this period may have taken the old value
    wait_tick(t0);
    for (int unsigned p = 0; p < periods; p++) begin
      wait_tick(t1);
      tb_util_pkg::check(
          t1 - t0 == period_of(value), $sformatf(
          "divider %0d: period %0d cycles, expected %0d", value, t1 - t0, period_of(value)));
      t0 = t1;
    end
  endtask

  // A change in the middle of a period: the running period keeps the old value.
  task automatic change_mid_period(logic [15:0] old_value, logic [15:0] new_value,
                                   int unsigned after);
    longint unsigned t0;
    longint unsigned t1;
    measure(old_value, 1);
    wait_tick(t0);
    repeat (after) @(negedge clk);
    div = new_value;
    wait_tick(t1);
    tb_util_pkg::check(t1 - t0 == period_of(old_value), $sformatf(
                       "change %0d -> %0d after %0d cycles: running period %0d, expected %0d",
                       old_value,
                       new_value,
                       after,
                       t1 - t0,
                       period_of(
                           old_value
                       )
                       ));
    t0 = t1;
    wait_tick(t1);
    tb_util_pkg::check(t1 - t0 == period_of(new_value), $sformatf(
                       "change %0d -> %0d: next period %0d, expected %0d",
                       old_value,
                       new_value,
                       t1 - t0,
                       period_of(
                           new_value
                       )
                       ));
  endtask

  task automatic reset_for(int unsigned n);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (n) @(negedge clk);
    rst_n = 1'b1;
  endtask

  function automatic logic [15:0] random_divider();
    int unsigned r;
    r = $urandom_range(0, 99);
    if (r < 10) return 16'd0;
    if (r < 70) return 16'($urandom_range(1, 40));
    if (r < 98) return 16'($urandom_range(41, 600));
    return 16'($urandom_range(601, 20000));
  endfunction

  task automatic run_directed();
    longint unsigned t0;
    // The reset value, then every small divider, 0 behaving as 1, and the extremes.
    measure(Cfg.tck_div_rst, 3);
    for (int v = 0; v <= 40; v++) measure(16'(v), 3);
    measure(16'd1000, 2);
    measure(16'd0, 20);
    measure(16'd65535, 1);
    measure(16'd2, 5);
    // New values take effect at the next reload, never in the running period.
    change_mid_period(16'd1000, 16'd8, 100);
    change_mid_period(16'd8, 16'd1000, 3);
    change_mid_period(16'd20, 16'd0, 10);
    change_mid_period(16'd2, 16'd37, 1);
    change_mid_period(16'd300, 16'd1, 299 - 2);
    // Several changes inside one period: only the value at the reload counts.
    measure(16'd200, 1);
    wait_tick(t0);
    for (int k = 0; k < 50; k++) begin
      @(negedge clk);
      div = 16'($urandom_range(1, 500));
    end
    div = 16'd33;
    wait_tick(t0);
    measure(16'd33, 2);
    // Reset in the middle of a period, with several dividers.
    for (int k = 0; k < 6; k++) begin
      @(negedge clk);
      div = 16'(5 + 7 * k);
      repeat ($urandom_range(1, 60)) @(negedge clk);
      reset_for($urandom_range(1, 5));
      measure(div, 3);
    end
  endtask

  task automatic run_random();
    for (int k = 0; k < 600; k++) begin
      int unsigned hold;
      longint unsigned t0;
      // Some changes land in a tick's cycle or right after it.
      if ($urandom_range(0, 2) == 0) begin
        wait_tick(t0);
        repeat ($urandom_range(0, 1)) @(negedge clk);
      end else begin
        @(negedge clk);
      end
      div  = random_divider();
      hold = $urandom_range(1, 3 * int'(period_of(div)) + 5);
      repeat (hold) @(negedge clk);
      if ($urandom_range(0, 39) == 0) reset_for($urandom_range(1, 8));
    end
    measure(random_divider(), 3);
  endtask

  initial begin
    string test;
    int unsigned seed;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    div   = Cfg.tck_div_rst;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    if (test == "directed") run_directed();
    else run_random();
    repeat (10) @(negedge clk);
    tb_util_pkg::check(ticks_seen > 0 && (alive[0] || alive[1]),
                       "the design matched one reading of the reload to the end");
    $display("tck_gen %s: %0d ticks, matches divider at the tick %0b, before the tick %0b", test,
             ticks_seen, alive[0], alive[1]);
    tb_util_pkg::report({"tck_gen_", test});
    $finish;
  end

endmodule
