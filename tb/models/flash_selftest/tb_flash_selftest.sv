// tb_flash_selftest: drives the flash model's pins directly and checks it against a scoreboard
// kept here: word program through the unlock cycles, the polling responses while programming,
// each failure mode, broken sequences, short WE# pulses and the edges that latch address and data.
module tb_flash_selftest;
  timeunit 1ns; timeprecision 1ps;

  localparam int AddrW = 22;
  localparam int DataW = 16;
  localparam int PartialDecodeW = 11;  // a part that decodes A10..A0 in command cycles
  localparam realtime ClockPeriod = 2.5;
  localparam realtime Settle = 0.1;
  localparam realtime WePulse = 200.0;
  localparam int ProgramTicks = 50;
  localparam int RandomWords = 40;

  logic clk;
  logic [AddrW-1:0] addr;
  logic [DataW-1:0] data_in;
  logic ce_n;
  logic oe_n;
  logic we_n;
  logic [DataW-1:0] data_out;
  logic data_oe;
  logic [DataW-1:0] partial_data_out;
  logic partial_data_oe;

  // Scoreboard of the full-decode part, written from the AMD word-program behaviour.
  logic [DataW-1:0] expected_mem[logic [AddrW-1:0]];
  int unsigned seed;

  tb_watchdog #(.MaxCycles(64'd2_000_000)) u_watchdog (.clk_i(clk));

  tb_flash_model #(
      .AddrW(AddrW),
      .DataW(DataW)
  ) flash (
      .addr_i(addr),
      .data_i(data_in),
      .data_o(data_out),
      .data_oe_o(data_oe),
      .ce_n_i(ce_n),
      .oe_n_i(oe_n),
      .we_n_i(we_n),
      .timer_tick_i(clk)
  );

  // Same pins: a part that ignores the upper address bits in the command cycles.
  tb_flash_model #(
      .AddrW(AddrW),
      .DataW(DataW),
      .UnlockDecodeW(PartialDecodeW)
  ) flash_partial (
      .addr_i(addr),
      .data_i(data_in),
      .data_o(partial_data_out),
      .data_oe_o(partial_data_oe),
      .ce_n_i(ce_n),
      .oe_n_i(oe_n),
      .we_n_i(we_n),
      .timer_tick_i(clk)
  );

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  function automatic logic [DataW-1:0] expected_read(logic [AddrW-1:0] address);
    return expected_mem.exists(address) ? expected_mem[address] : '1;
  endfunction

  // Start of a clock cycle, away from the edge: program time is counted in clock edges.
  task automatic align();
    @(posedge clk);
    #(Settle);
  endtask

  // A WE#-controlled write cycle: address before WE# falls, data before WE# rises.
  task automatic bus_write(input logic [AddrW-1:0] address, input logic [DataW-1:0] word,
                           input realtime width = WePulse);
    addr = address;
    data_in = word;
    ce_n = 1'b0;
    #(ClockPeriod);
    we_n = 1'b0;
    #(width);
    we_n = 1'b1;
    #(ClockPeriod);
    ce_n = 1'b1;
  endtask

  // A read access shorter than a clock period when started by align().
  task automatic bus_read(input logic [AddrW-1:0] address, output logic [DataW-1:0] word);
    addr = address;
    ce_n = 1'b0;
    oe_n = 1'b0;
    #(0.5);
    tb_util_pkg::check(data_oe === 1'b1, "read: data not driven with CE# and OE# low");
    word = data_out;
    oe_n = 1'b1;
    ce_n = 1'b1;
    #(0.5);
    tb_util_pkg::check(data_oe === 1'b0, "read: data still driven after the access");
  endtask

  task automatic read_expect(input logic [AddrW-1:0] address, input string what);
    logic [DataW-1:0] word;
    align();
    bus_read(address, word);
    tb_util_pkg::check(
        word == expected_read(address), $sformatf(
        "%s: read 'h%04h at 'h%06h, expected 'h%04h", what, word, address, expected_read(address)));
  endtask

  task automatic unlock_cycles(input logic [AddrW-1:0] base);
    bus_write(base + AddrW'(32'h555), 16'h00AA);
    bus_write(base + AddrW'(32'h2AA), 16'h0055);
    bus_write(base + AddrW'(32'h555), 16'h00A0);
  endtask

  // The four cycles; the data latch (WE# rising) ends just after a clock edge.
  task automatic program_cycles(input logic [AddrW-1:0] address, input logic [DataW-1:0] word);
    align();
    unlock_cycles('0);
    addr = address;
    data_in = word;
    ce_n = 1'b0;
    align();
    we_n = 1'b0;
    #(WePulse);
    we_n = 1'b1;
    ce_n = 1'b1;
  endtask

  // A status read while programming: DQ7 complement of the word's bit 7, DQ5 as given.
  task automatic status_expect(input logic [AddrW-1:0] address, input logic [DataW-1:0] word,
                               input bit dq5, output bit dq6, input string what);
    logic [DataW-1:0] status;
    align();
    bus_read(address, status);
    tb_util_pkg::check(status[7] == ~word[7] && status[5] == dq5, $sformatf(
                       "%s: status 'h%04h, expected DQ7 %0b DQ5 %0b", what, status, ~word[7], dq5));
    dq6 = status[6];
  endtask

  task automatic wait_ticks(input int n);
    repeat (n) @(posedge clk);
    #(Settle);
  endtask

  // ---------------------------------------------------------------------------------------------
  task automatic test_erased_and_read_mode();
    logic [AddrW-1:0] address;
    for (int i = 0; i < 8; i++) begin
      address = AddrW'($urandom);
      read_expect(address, "erased");
    end
    // The data bus is driven only with CE# and OE# low and WE# high.
    align();
    ce_n = 1'b0;
    #(Settle);
    tb_util_pkg::check(!data_oe, "drives with OE# high");
    oe_n = 1'b0;
    we_n = 1'b0;
    #(Settle);
    tb_util_pkg::check(!data_oe, "drives with WE# low");
    we_n = 1'b1;
    ce_n = 1'b1;
    #(Settle);
    tb_util_pkg::check(!data_oe, "drives with CE# high");
    oe_n = 1'b1;
    tb_util_pkg::check(flash.seq_errors == 0, "read-mode accesses counted as sequence errors");
  endtask

  task automatic test_word_program();
    logic [AddrW-1:0] address;
    logic [DataW-1:0] word;
    logic [DataW-1:0] second;
    bit dq6_first, dq6_second, dq6_third;
    int unsigned words_before;
    address = AddrW'($urandom);
    word = 16'($urandom) | 16'h0080;  // bit 7 one: the status shows it zero
    words_before = flash.programmed_words;
    flash.set_program_ticks(ProgramTicks);
    program_cycles(address, word);
    // The clock edge of align() at the start of each status read is one program tick.
    status_expect(address, word, 1'b0, dq6_first, "programming");
    status_expect(address + 1, word, 1'b0, dq6_second, "programming, other address");
    status_expect(address, word, 1'b0, dq6_third, "programming");
    tb_util_pkg::check(dq6_second == ~dq6_first && dq6_third == dq6_first,
                       "DQ6 does not toggle on each read");
    wait_ticks(ProgramTicks - 5);
    status_expect(address, word, 1'b0, dq6_first, "one tick before the program time");
    expected_mem[address] = expected_read(address) & word;
    read_expect(address, "at the program time");
    tb_util_pkg::check(flash.programmed_words == words_before + 1, "programmed word not counted");
    tb_util_pkg::check(flash.mem_read(address) == expected_read(address), "mem_read differs");
    // Programming only clears bits.
    second = 16'($urandom) & 16'hFF7F;  // bit 7 zero: DQ7 reads one while busy
    program_cycles(address, second);
    status_expect(address, second, 1'b0, dq6_first, "second program");
    wait_ticks(ProgramTicks);
    expected_mem[address] = expected_read(address) & second;
    read_expect(address, "programmed twice");
  endtask

  task automatic test_failure_modes();
    logic [AddrW-1:0] address;
    logic [DataW-1:0] word;
    bit dq6;
    int unsigned words_before;
    int unsigned errors_before;
    // never_complete: the status never ends.
    address = AddrW'($urandom);
    word = 16'($urandom);
    flash.set_mode("never_complete");
    program_cycles(address, word);
    wait_ticks(10 * ProgramTicks);
    status_expect(address, word, 1'b0, dq6, "never_complete");
    tb_util_pkg::check(flash.is_busy(), "never_complete: not busy");
    flash.hw_reset();
    flash.set_mode("normal");
    read_expect(address, "never_complete after reset");
    // fail_dq5: DQ5 rises after the program time, the word is not stored; F0 returns to read.
    words_before  = flash.programmed_words;
    errors_before = flash.seq_errors;
    flash.set_mode("fail_dq5");
    program_cycles(address, word);
    status_expect(address, word, 1'b0, dq6, "fail_dq5 before the program time");
    wait_ticks(ProgramTicks);
    status_expect(address, word, 1'b1, dq6, "fail_dq5 after the program time");
    wait_ticks(ProgramTicks);
    status_expect(address, word, 1'b1, dq6, "fail_dq5 stays failed");
    align();
    bus_write(address, 16'h00F0);
    read_expect(address, "fail_dq5 after the reset command");
    // A new unlock also leaves the failed state, and starts a program.
    program_cycles(address, word);
    wait_ticks(2 * ProgramTicks);
    status_expect(address, word, 1'b1, dq6, "fail_dq5 again");
    flash.set_mode("normal");
    program_cycles(address, word);
    wait_ticks(ProgramTicks);
    expected_mem[address] = expected_read(address) & word;
    read_expect(address, "program after a failure");
    tb_util_pkg::check(flash.programmed_words == words_before + 1, "failed programs counted");
    tb_util_pkg::check(flash.seq_errors == errors_before, "failure recovery counted as errors");
    // corrupt: completes with bit 0 flipped.
    address = address + 7;
    word = 16'($urandom);
    flash.set_mode("corrupt");
    program_cycles(address, word);
    wait_ticks(ProgramTicks);
    expected_mem[address] = (expected_read(address) & word) ^ 16'h0001;
    read_expect(address, "corrupt");
    flash.set_mode("normal");
  endtask

  task automatic test_wrong_sequences();
    logic [AddrW-1:0] address;
    logic [DataW-1:0] word;
    int unsigned errors_before;
    int unsigned words_before;
    address = AddrW'($urandom) | AddrW'(32'h1000);
    word = 16'h0000;
    errors_before = flash.seq_errors;
    words_before = flash.programmed_words;
    // Wrong second-cycle address: the sequence breaks, A0 and the word are stray writes.
    align();
    bus_write(AddrW'(32'h555), 16'h00AA);
    bus_write(AddrW'(32'h2AB), 16'h0055);
    bus_write(AddrW'(32'h555), 16'h00A0);
    bus_write(address, word);
    tb_util_pkg::check(
        flash.seq_errors == errors_before + 3, $sformatf(
        "wrong address: %0d sequence errors, expected 3", flash.seq_errors - errors_before));
    // Wrong command byte.
    bus_write(AddrW'(32'h555), 16'h00AA);
    bus_write(AddrW'(32'h2AA), 16'h0055);
    bus_write(AddrW'(32'h555), 16'h00A1);
    tb_util_pkg::check(flash.seq_errors == errors_before + 4, "wrong command byte not counted");
    // A reset command inside the sequence is legal and returns to read mode.
    bus_write(AddrW'(32'h555), 16'h00AA);
    bus_write(AddrW'(32'h2AA), 16'h00F0);
    tb_util_pkg::check(flash.seq_errors == errors_before + 4, "reset command counted as error");
    read_expect(address, "after the broken sequences");
    tb_util_pkg::check(flash.programmed_words == words_before, "a broken sequence programmed");
    // The upper data byte is ignored in the command cycles.
    align();
    bus_write(AddrW'(32'h555), 16'h5AAA);
    bus_write(AddrW'(32'h2AA), 16'hA555);
    bus_write(AddrW'(32'h555), 16'h3CA0);
    bus_write(address, word);
    wait_ticks(ProgramTicks);
    expected_mem[address] = expected_read(address) & word;
    read_expect(address, "upper command byte ignored");
    // A write while programming is ignored and counted.
    errors_before = flash.seq_errors;
    flash.set_program_ticks(4 * ProgramTicks);  // longer than the stray write cycle
    program_cycles(address + 1, 16'h1234);
    align();
    bus_write(address + 2, 16'h0000);
    tb_util_pkg::check(flash.is_busy(), "program time over before the stray write");
    wait_ticks(4 * ProgramTicks);
    flash.set_program_ticks(ProgramTicks);
    expected_mem[address+1] = expected_read(address + 1) & 16'h1234;
    read_expect(address + 1, "write while programming");
    read_expect(address + 2, "write while programming, its address");
    tb_util_pkg::check(flash.seq_errors == errors_before + 1, "write while busy not counted");
    // Commands decoded on all address bits versus on A10..A0 only.
    errors_before = flash.seq_errors;
    flash_partial.hw_reset();
    flash_partial.erase();
    flash_partial.set_program_ticks(ProgramTicks);
    align();
    unlock_cycles(AddrW'(32'h20_0000));
    bus_write(AddrW'(32'h20_0123), 16'h00C3);
    wait_ticks(ProgramTicks);
    tb_util_pkg::check(flash.seq_errors == errors_before + 4, "full decode accepted a base");
    tb_util_pkg::check(flash_partial.mem_read(AddrW'(32'h20_0123)) == 16'h00C3,
                       "partial decode did not program at a base");
    read_expect(AddrW'(32'h20_0123), "full decode at a base");
    align();
    addr = AddrW'(32'h20_0123);
    ce_n = 1'b0;
    oe_n = 1'b0;
    #(0.5);
    tb_util_pkg::check(partial_data_oe && partial_data_out == 16'h00C3, $sformatf(
                       "partial decode: read 'h%04h", partial_data_out));
    oe_n = 1'b1;
    ce_n = 1'b1;
  endtask

  task automatic test_pulse_widths();
    int unsigned short_before;
    int unsigned writes_before;
    short_before = flash.short_we_pulses;
    align();
    bus_write(AddrW'(32'h0100), 16'h00F0, 100.0);
    bus_write(AddrW'(32'h0100), 16'h00F0, 189.0);
    tb_util_pkg::check(flash.short_we_pulses == short_before + 2, "short WE# pulses not counted");
    bus_write(AddrW'(32'h0100), 16'h00F0, 190.0);
    bus_write(AddrW'(32'h0100), 16'h00F0, 200.0);
    tb_util_pkg::check(flash.short_we_pulses == short_before + 2, "190 ns counted as short");
    // WE# alone (CE# high) is measured but makes no write cycle.
    writes_before = flash.write_cycles;
    we_n = 1'b0;
    #(10.0);
    we_n = 1'b1;
    #(10.0);
    tb_util_pkg::check(flash.short_we_pulses == short_before + 3, "CE#-high pulse not measured");
    tb_util_pkg::check(flash.write_cycles == writes_before, "WE# with CE# high wrote");
  endtask

  // CE#-controlled fourth cycle: the address at the later falling edge (CE#), the data at the
  // first rising edge (CE#).
  task automatic test_latch_edges();
    logic [AddrW-1:0] early_address, late_address;
    logic [DataW-1:0] early_word, late_word;
    early_address = AddrW'($urandom) | AddrW'(32'h2000);
    late_address = early_address ^ AddrW'(32'h0040);
    early_word = 16'($urandom);
    late_word = ~early_word;
    align();
    unlock_cycles('0);
    addr = early_address;
    data_in = early_word;
    we_n = 1'b0;
    #(20.0);
    addr = late_address;
    #(20.0);
    ce_n = 1'b0;
    #(WePulse);
    ce_n = 1'b1;
    #(5.0);  // data hold after the latching edge
    data_in = late_word;
    #(20.0);
    we_n = 1'b1;
    wait_ticks(ProgramTicks + 2);
    expected_mem[late_address] = expected_read(late_address) & early_word;
    read_expect(late_address, "CE#-controlled write, late address");
    read_expect(early_address, "CE#-controlled write, early address");
  endtask

  // Reset of the part in the middle of a program: read mode, the word is lost.
  task automatic test_reset_mid_program();
    logic [AddrW-1:0] address;
    bit dq6;
    address = AddrW'($urandom) | AddrW'(32'h3000);
    program_cycles(address, 16'h0000);
    wait_ticks(ProgramTicks / 2);
    status_expect(address, 16'h0000, 1'b0, dq6, "before the reset");
    flash.hw_reset();
    read_expect(address, "after a reset in the middle of a program");
    wait_ticks(ProgramTicks);
    read_expect(address, "after a reset, program time over");
  endtask

  task automatic test_random_words();
    logic [AddrW-1:0] address[RandomWords];
    logic [DataW-1:0] word;
    int ticks;
    flash.erase();
    expected_mem.delete();
    for (int i = 0; i < RandomWords; i++) begin
      // Some words land on an address already programmed.
      address[i] = (i > 0 && $urandom_range(0, 3) == 0) ? address[$urandom_range(0, i-1)] :
          AddrW'($urandom);
      word = 16'($urandom);
      ticks = $urandom_range(0, 8);
      flash.set_program_ticks(ticks);
      program_cycles(address[i], word);
      wait_ticks(ticks);
      expected_mem[address[i]] = expected_read(address[i]) & word;
      read_expect(address[i], $sformatf("random word %0d", i));
    end
    foreach (address[i]) begin
      tb_util_pkg::check(flash.mem_read(address[i]) == expected_read(address[i]),
                         "mem_read differs from the scoreboard");
    end
    flash.preload(address[0], 16'hBEEF);
    expected_mem[address[0]] = 16'hBEEF;
    read_expect(address[0], "preload");
    flash.erase();
    expected_mem.delete();
    read_expect(address[0], "after erase");
  endtask

  initial begin
    addr = '0;
    data_in = '0;
    ce_n = 1'b1;
    oe_n = 1'b1;
    we_n = 1'b1;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    #(10 * ClockPeriod);
    test_erased_and_read_mode();
    test_word_program();
    test_failure_modes();
    test_wrong_sequences();
    test_pulse_widths();
    test_latch_edges();
    test_reset_mid_program();
    test_random_words();
    tb_util_pkg::report("flash_selftest");
    $finish;
  end

endmodule
