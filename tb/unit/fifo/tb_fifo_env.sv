// tb_fifo_env: one fulcrum_fifo against a queue model written from the specification: Depth
// entries, valid/ready on both sides, the first word falls through, flush empties it, level_o is
// the number of entries. Directed full/empty/flush cases, random traffic, a reset in operation.
module tb_fifo_env #(
    parameter int unsigned Width = 16,
    parameter int unsigned Depth = 16,
    parameter int unsigned EnvId = 0,
    parameter int unsigned RandomCycles = 6000
) (
    input  logic clk_i,
    output bit   finished_o
);
  timeunit 1ns; timeprecision 1ps;

  // The specification gives no figure for the fall-through time. The test requires the head
  // word on pop_valid_o/pop_data_o at most this many cycles after the cycle in which it became
  // the head (pushed into an empty FIFO, or the word before it popped).
  localparam int unsigned HeadLatencyMax = 1;
  localparam int unsigned LevelW = 8;

  logic              rst_n;
  logic              push_valid;
  logic [ Width-1:0] push_data;
  logic              push_ready;
  logic              pop_valid;
  logic [ Width-1:0] pop_data;
  logic              pop_ready;
  logic              flush;
  logic [LevelW-1:0] level;

  fulcrum_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .push_valid_i(push_valid),
      .push_data_i (push_data),
      .push_ready_o(push_ready),
      .pop_valid_o (pop_valid),
      .pop_data_o  (pop_data),
      .pop_ready_i (pop_ready),
      .flush_i     (flush),
      .level_o     (level)
  );

  logic [Width-1:0] model_queue[$];
  longint unsigned cycle;
  longint unsigned head_since;  // first cycle in which the current head was the head
  int unsigned pushes_accepted;
  int unsigned pops_done;
  int unsigned full_cycles;
  int unsigned flushes_nonempty;
  int unsigned refused_pushes;

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] value;
    for (int unsigned bit_index = 0; bit_index < Width; bit_index++) begin
      value[bit_index] = 1'($urandom());
    end
    return value;
  endfunction

  // Checker: runs on the rising edge and sees the values of the cycle that ends there.
  always @(posedge clk_i) begin
    bit push_done;
    bit pop_done;
    bit head_changed;
    cycle++;
    if (!rst_n) begin
      model_queue.delete();
      tb_util_pkg::check(
          level === '0 && pop_valid === 1'b0, $sformatf(
          "fifo env %0d: level %0d / pop_valid %b during reset", EnvId, level, pop_valid));
      head_since = cycle + 1;
    end else begin
      tb_util_pkg::check(
          level === LevelW'(model_queue.size()), $sformatf(
          "fifo env %0d: level %0d, model holds %0d", EnvId, level, model_queue.size()));
      tb_util_pkg::check(push_ready === (model_queue.size() < Depth), $sformatf(
                         "fifo env %0d: push_ready %b with %0d of %0d entries",
                         EnvId,
                         push_ready,
                         model_queue.size(),
                         Depth
                         ));
      if (pop_valid === 1'b1) begin
        if (model_queue.size() == 0) begin
          tb_util_pkg::check(1'b0, $sformatf("fifo env %0d: pop_valid while empty", EnvId));
        end else begin
          tb_util_pkg::check(pop_data === model_queue[0], $sformatf(
                             "fifo env %0d: head %h, expected %h", EnvId, pop_data, model_queue[0]
                             ));
        end
      end else if (model_queue.size() != 0 && cycle >= head_since + HeadLatencyMax) begin
        tb_util_pkg::check(1'b0, $sformatf(
                           "fifo env %0d: head not shown %0d cycles after it became the head",
                           EnvId,
                           cycle - head_since
                           ));
      end
      if (model_queue.size() == Depth) full_cycles++;
      if (push_valid && !push_ready) refused_pushes++;
      push_done = push_valid && push_ready;
      pop_done = pop_valid && pop_ready && model_queue.size() != 0;
      head_changed = 1'b0;
      if (pop_done) begin
        void'(model_queue.pop_front());
        pops_done++;
        head_changed = 1'b1;
      end
      if (push_done && model_queue.size() < Depth) begin
        if (model_queue.size() == 0) head_changed = 1'b1;
        model_queue.push_back(push_data);
        pushes_accepted++;
      end else if (push_done) begin
        tb_util_pkg::check(1'b0, $sformatf("fifo env %0d: push accepted while full", EnvId));
      end
      if (flush) begin
        if (model_queue.size() != 0) flushes_nonempty++;
        model_queue.delete();
        head_changed = 1'b1;
      end
      if (head_changed) head_since = cycle + 1;
    end
  end

  task automatic idle_inputs();
    push_valid = 1'b0;
    push_data  = random_word();
    pop_ready  = 1'b0;
    flush      = 1'b0;
  endtask

  task automatic apply_reset(int unsigned cycles);
    @(negedge clk_i);
    rst_n = 1'b0;
    idle_inputs();
    repeat (cycles) @(negedge clk_i);
    rst_n = 1'b1;
  endtask

  // One cycle of traffic; a push is never offered in a flush cycle (the specification does not
  // say whether such a push survives the flush).
  task automatic drive_cycle(bit do_push, bit do_pop, bit do_flush);
    @(negedge clk_i);
    idle_inputs();
    flush      = do_flush;
    push_valid = do_push && !do_flush;
    pop_ready  = do_pop;
  endtask

  task automatic wait_cycles(int unsigned cycles);
    repeat (cycles) drive_cycle(1'b0, 1'b0, 1'b0);
  endtask

  task automatic directed();
    int unsigned accepted_before;
    // Empty after reset; a pop request on an empty FIFO does nothing.
    repeat (4) drive_cycle(1'b0, 1'b1, 1'b0);
    // One word falls through without a pop request.
    drive_cycle(1'b1, 1'b0, 1'b0);
    wait_cycles(4);
    drive_cycle(1'b0, 1'b1, 1'b0);
    wait_cycles(2);
    // Fill to full and keep pushing: the extra pushes are refused and lose nothing.
    accepted_before = pushes_accepted;
    repeat (Depth + 3) drive_cycle(1'b1, 1'b0, 1'b0);
    wait_cycles(2);
    tb_util_pkg::check(pushes_accepted - accepted_before == Depth, $sformatf(
                       "fifo env %0d: %0d pushes accepted into an empty FIFO of %0d",
                       EnvId,
                       pushes_accepted - accepted_before,
                       Depth
                       ));
    // Push and pop together while full (the push is refused), then drain back to back.
    repeat (2) drive_cycle(1'b1, 1'b1, 1'b0);
    repeat (Depth + 2) drive_cycle(1'b0, 1'b1, 1'b0);
    wait_cycles(2);
    // Push and pop together with one entry, then with Depth - 1 entries.
    drive_cycle(1'b1, 1'b0, 1'b0);
    wait_cycles(2);
    repeat (8) drive_cycle(1'b1, 1'b1, 1'b0);
    repeat (Depth) drive_cycle(1'b1, 1'b0, 1'b0);
    drive_cycle(1'b0, 1'b1, 1'b0);
    wait_cycles(2);
    repeat (4) drive_cycle(1'b1, 1'b1, 1'b0);
    // Flush when full, then new words come out in order with nothing stale.
    repeat (Depth) drive_cycle(1'b1, 1'b0, 1'b0);
    drive_cycle(1'b0, 1'b0, 1'b1);
    wait_cycles(2);
    repeat (3) drive_cycle(1'b1, 1'b0, 1'b0);
    repeat (4) drive_cycle(1'b0, 1'b1, 1'b0);
    // Flush with a pop in the same cycle, and a flush of an empty FIFO.
    repeat (3) drive_cycle(1'b1, 1'b0, 1'b0);
    drive_cycle(1'b0, 1'b1, 1'b1);
    drive_cycle(1'b0, 1'b0, 1'b1);
    wait_cycles(3);
    // A flush right after a push into the empty FIFO, before the head has settled.
    drive_cycle(1'b1, 1'b0, 1'b0);
    drive_cycle(1'b0, 1'b0, 1'b1);
    wait_cycles(3);
    drive_cycle(1'b1, 1'b0, 1'b0);
    drive_cycle(1'b0, 1'b1, 1'b0);
    wait_cycles(3);
  endtask

  task automatic random_phase(int unsigned cycles, int unsigned push_percent,
                              int unsigned pop_percent, int unsigned flush_permille);
    for (int unsigned i = 0; i < cycles; i++) begin
      drive_cycle(1'($urandom_range(0, 99) < push_percent), 1'($urandom_range(0, 99) < pop_percent),
                  1'($urandom_range(0, 999) < flush_permille));
    end
  endtask

  initial begin
    int unsigned reset_phase;
    finished_o = 1'b0;
    cycle = 0;
    pushes_accepted = 0;
    pops_done = 0;
    full_cycles = 0;
    flushes_nonempty = 0;
    refused_pushes = 0;
    // Reset falls after time 0, so the asynchronous reset sees an edge from any start state.
    rst_n = 1'b1;
    idle_inputs();
    #0.5 rst_n = 1'b0;
    repeat (3) @(negedge clk_i);
    rst_n = 1'b1;
    directed();
    reset_phase = $urandom_range(0, 5);
    for (int unsigned phase = 0; phase < 6; phase++) begin
      if (phase == reset_phase) begin
        // Reset with entries held: the FIFO comes back empty.
        random_phase(RandomCycles / 12, 80, 20, 0);
        apply_reset($urandom_range(1, 4));
      end
      case (phase % 3)
        0: random_phase(RandomCycles / 6, 70, 30, 3);
        1: random_phase(RandomCycles / 6, 30, 70, 3);
        default: random_phase(RandomCycles / 6, 50, 50, 6);
      endcase
    end
    wait_cycles(4);
    tb_util_pkg::check(
        full_cycles > 0 && flushes_nonempty > 0 && refused_pushes > 0 && pops_done > Depth * 4,
        $sformatf(
        "fifo env %0d: weak run (full %0d, flushes %0d, refused %0d, pops %0d)",
        EnvId,
        full_cycles,
        flushes_nonempty,
        refused_pushes,
        pops_done
        ));
    finished_o = 1'b1;
  end

endmodule
