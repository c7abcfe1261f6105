// tb_sync_2ff_env: one fulcrum_sync_2ff instance against a two-stage reference pipeline written
// from the specification (two flops, both reset to ResetValue by the asynchronous reset).
module tb_sync_2ff_env #(
    parameter int unsigned Width = 1,
    parameter logic [Width-1:0] ResetValue = '0,
    parameter int unsigned EnvId = 0,
    parameter int unsigned RandomCycles = 20000
) (
    input  logic clk_i,
    output bit   finished_o
);
  timeunit 1ns; timeprecision 1ps;

  localparam realtime ClockPeriod = 2.5;
  localparam int unsigned MaxReported = 10;

  logic             rst_n;
  logic [Width-1:0] data_in;
  logic [Width-1:0] data_out;

  fulcrum_sync_2ff #(
      .Width(Width),
      .ResetValue(ResetValue)
  ) dut (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .d_i   (data_in),
      .q_o   (data_out)
  );

  // Reference: the value sampled at each rising edge, delayed by one more edge.
  logic        [Width-1:0] stage1_exp;
  logic        [Width-1:0] stage2_exp;
  int unsigned             mismatches;
  bit                      checking;

  always @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      stage1_exp <= ResetValue;
      stage2_exp <= ResetValue;
    end else begin
      stage1_exp <= data_in;
      stage2_exp <= stage1_exp;
    end
  end

  // Compare in the middle of every cycle, when the flops have settled.
  always @(negedge clk_i) begin
    if (checking) compare("cycle");
  end

  function automatic void compare(string where);
    if (data_out !== stage2_exp) begin
      mismatches++;
      if (mismatches <= MaxReported) begin
        tb_util_pkg::check(1'b0, $sformatf(
                           "sync_2ff env %0d (%s): q_o %h, expected %h (input two edges ago)",
                           EnvId,
                           where,
                           data_out,
                           stage2_exp
                           ));
      end
    end else begin
      tb_util_pkg::check(1'b1, "");
    end
  endfunction

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] value;
    for (int unsigned b = 0; b < Width; b++) value[b] = 1'($urandom_range(0, 1));
    return value;
  endfunction

  // Changes the input at a random point inside the next cycle (never at a clock edge), sometimes
  // twice, as an asynchronous input does.
  task automatic async_cycle(logic [Width-1:0] value);
    @(posedge clk_i);
    #(0.1 + 0.01 * $urandom_range(0, 100));
    data_in = value;
    if ($urandom_range(0, 7) == 0) begin
      #(0.2);
      data_in = ~value;
      #(0.2);
      data_in = value;
    end
  endtask

  // Asserts the reset at an arbitrary point of a cycle, checks that both flops take ResetValue at
  // once (asynchronous assertion), holds it over at least one edge and releases it just after an
  // edge (the integrator's synchronous deassertion).
  task automatic reset_now(int unsigned cycles);
    @(posedge clk_i);
    #(0.3 + 0.01 * $urandom_range(0, 150));
    rst_n = 1'b0;
    #(0.05);
    tb_util_pkg::check(data_out === ResetValue, $sformatf(
                       "sync_2ff env %0d: q_o %h right after reset assertion, expected %h",
                       EnvId,
                       data_out,
                       ResetValue
                       ));
    repeat (cycles) begin
      data_in = random_word();
      @(posedge clk_i);
      #(0.1);
      tb_util_pkg::check(
          data_out === ResetValue, $sformatf(
          "sync_2ff env %0d: q_o %h during reset, expected %h", EnvId, data_out, ResetValue));
    end
    rst_n = 1'b1;
  endtask

  // After the release, q_o keeps ResetValue until the second edge, which shows the input
  // sampled at the first edge.
  task automatic directed_release();
    logic [Width-1:0] first;
    logic [Width-1:0] second;
    first  = ~ResetValue;
    second = random_word();
    reset_now(3);
    data_in = first;  // released just after an edge: the next edge samples this value
    @(negedge clk_i);
    tb_util_pkg::check(
        data_out === ResetValue, $sformatf(
        "sync_2ff env %0d: q_o %h after the release, expected %h", EnvId, data_out, ResetValue));
    @(negedge clk_i);
    tb_util_pkg::check(data_out === ResetValue, $sformatf(
                       "sync_2ff env %0d: q_o %h one edge after the release, expected %h",
                       EnvId,
                       data_out,
                       ResetValue
                       ));
    data_in = second;
    @(negedge clk_i);
    tb_util_pkg::check(
        data_out === first, $sformatf(
        "sync_2ff env %0d: q_o %h two edges after sampling %h", EnvId, data_out, first));
    @(negedge clk_i);
    tb_util_pkg::check(
        data_out === second, $sformatf(
        "sync_2ff env %0d: q_o %h two edges after sampling %h", EnvId, data_out, second));
  endtask

  // A one-cycle pulse on the input appears exactly two edges later, for exactly one cycle.
  task automatic directed_pulse();
    logic [Width-1:0] base;
    logic [Width-1:0] pulse;
    logic [Width-1:0] seen  [5];
    base  = random_word();
    pulse = ~base;
    @(negedge clk_i);
    data_in = base;
    repeat (3) @(negedge clk_i);
    data_in = pulse;
    for (int k = 0; k < 5; k++) begin
      @(negedge clk_i);
      seen[k] = data_out;
      data_in = base;
    end
    // The pulse was sampled at the first edge after it was set: q_o shows it after the second.
    tb_util_pkg::check(
        seen[0] === base && seen[1] === pulse && seen[2] === base &&
                           seen[3] === base && seen[4] === base,
        $sformatf(
        "sync_2ff env %0d: pulse %h over %h seen as %h %h %h %h %h",
        EnvId,
        pulse,
        base,
        seen[0],
        seen[1],
        seen[2],
        seen[3],
        seen[4]
        ));
  endtask

  initial begin
    string test;
    finished_o = 1'b0;
    checking = 1'b0;
    mismatches = 0;
    data_in = ResetValue;
    rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test)) test = "random";
    #(ClockPeriod * 3.3);
    tb_util_pkg::check(
        data_out === ResetValue, $sformatf(
        "sync_2ff env %0d: q_o %h in the first reset, expected %h", EnvId, data_out, ResetValue));
    rst_n = 1'b1;
    checking = 1'b1;
    if (test == "directed") begin
      directed_release();
      directed_pulse();
      directed_pulse();
      for (int k = 0; k < 200; k++) async_cycle(random_word());
      directed_release();
      directed_pulse();
    end else begin
      // Random input changing between edges, with the reset asserted in the middle of operation.
      for (int unsigned k = 0; k < RandomCycles; k++) begin
        if ($urandom_range(0, 999) == 0) reset_now($urandom_range(1, 4));
        else async_cycle(random_word());
      end
    end
    @(negedge clk_i);
    tb_util_pkg::check(mismatches == 0, $sformatf(
                       "sync_2ff env %0d: %0d cycle mismatches in all", EnvId, mismatches));
    checking   = 1'b0;
    finished_o = 1'b1;
  end

endmodule
