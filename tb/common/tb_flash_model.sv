// tb_flash_model: behavioural AMD-style NOR flash for word programming: unlock decoding, address
// on the later falling edge of WE#/CE#, data on the first rising edge, data polling (DQ7, DQ6,
// DQ5), program time in timer ticks, failure modes, and counters of protocol errors.
module tb_flash_model #(
    parameter int AddrW = 22,
    parameter int DataW = 16,
    parameter int UnlockDecodeW = AddrW  // low address bits compared in the command cycles
) (
    input  logic [AddrW-1:0] addr_i,
    input  logic [DataW-1:0] data_i,
    output logic [DataW-1:0] data_o,
    output logic             data_oe_o,
    input  logic             ce_n_i,
    input  logic             oe_n_i,
    input  logic             we_n_i,
    input  logic             timer_tick_i
);

  timeunit 1ns; timeprecision 1ps;

  localparam logic [AddrW-1:0] Unlock1Addr = AddrW'(32'h555);
  localparam logic [AddrW-1:0] Unlock2Addr = AddrW'(32'h2AA);
  localparam logic [AddrW-1:0] CommandAddr = AddrW'(32'h555);
  localparam logic [7:0] Unlock1Data = 8'hAA;
  localparam logic [7:0] Unlock2Data = 8'h55;
  localparam logic [7:0] ProgramCmd = 8'hA0;
  localparam logic [7:0] ResetCmd = 8'hF0;
  localparam realtime MinWePulse = 190.0;  // ns: shortest WE# low time the part accepts
  localparam int DefaultProgramTicks = 400;
  localparam logic [AddrW-1:0] DecodeMask = (UnlockDecodeW >= AddrW) ? '1 :
      AddrW'((64'd1 << UnlockDecodeW) - 64'd1);

  typedef enum int {
    StRead,          // read array
    StUnlock1,       // 0xAA seen at 0x555
    StUnlock2,       // 0x55 seen at 0x2AA
    StProgramSetup,  // 0xA0 seen at 0x555: the next write is the word
    StBusy,          // embedded program running
    StFailed         // program failed (DQ5 high) until a reset command or a new unlock
  } flash_state_e;

  typedef enum int {
    ModeNormal,
    ModeNeverComplete,
    ModeFailDq5,
    ModeCorrupt
  } flash_mode_e;

  logic [DataW-1:0] mem[logic [AddrW-1:0]];
  flash_state_e state;
  flash_mode_e mode;
  int program_ticks;
  int ticks_left;
  logic [AddrW-1:0] write_addr;
  logic write_started;
  logic [AddrW-1:0] program_addr;
  logic [DataW-1:0] program_data;
  logic toggle_bit;
  int unsigned mem_version;
  realtime we_fall_time;
  bit we_fall_seen;

  // Counters for the tests.
  int unsigned seq_errors;  // writes that break or do not start a command sequence
  int unsigned short_we_pulses;  // WE# low for less than MinWePulse
  int unsigned programmed_words;  // programs that completed and stored a word
  int unsigned write_cycles;
  int unsigned read_cycles;

  logic write_active;
  logic read_active;

  assign write_active = ~we_n_i & ~ce_n_i & oe_n_i;
  assign read_active  = ~ce_n_i & ~oe_n_i & we_n_i;

  initial begin
    state = StRead;
    mode = ModeNormal;
    program_ticks = DefaultProgramTicks;
    ticks_left = 0;
    write_addr = '0;
    write_started = 1'b0;
    program_addr = '0;
    program_data = '0;
    toggle_bit = 1'b0;
    mem_version = 0;
    we_fall_time = 0.0;
    we_fall_seen = 1'b0;
    seq_errors = 0;
    short_we_pulses = 0;
    programmed_words = 0;
    write_cycles = 0;
    read_cycles = 0;
    if (DataW < 8) $fatal(1, "tb_flash_model: DataW %0d below 8", DataW);
  end

  function automatic logic [DataW-1:0] mem_read(input logic [AddrW-1:0] addr);
    if (mem.exists(addr)) return mem[addr];
    return '1;
  endfunction

  task automatic preload(input logic [AddrW-1:0] addr, input logic [DataW-1:0] data);
    mem[addr] = data;
    mem_version++;
  endtask

  task automatic erase();
    mem.delete();
    mem_version++;
  endtask

  task automatic set_program_ticks(input int n);
    if (n < 0) $fatal(1, "tb_flash_model: negative program time %0d", n);
    program_ticks = n;
  endtask

  task automatic set_mode(input string name);
    unique case (name)
      "normal": mode = ModeNormal;
      "never_complete": mode = ModeNeverComplete;
      "fail_dq5": mode = ModeFailDq5;
      "corrupt": mode = ModeCorrupt;
      default: $fatal(1, "tb_flash_model: unknown mode '%s'", name);
    endcase
  endtask

  // Hardware reset of the part: back to read mode, a running program is lost.
  task automatic hw_reset();
    state = StRead;
    ticks_left = 0;
  endtask

  function automatic bit is_busy();
    return state == StBusy;
  endfunction

  function automatic bit command_at(input logic [AddrW-1:0] addr, input logic [DataW-1:0] data,
                                    input logic [AddrW-1:0] expected_addr,
                                    input logic [7:0] expected_data);
    return ((addr & DecodeMask) == (expected_addr & DecodeMask)) && (data[7:0] == expected_data);
  endfunction

  function automatic void sequence_error(input string what, input logic [AddrW-1:0] addr,
                                         input logic [DataW-1:0] data);
    seq_errors++;
    $display("tb_flash_model: %s: write 0x%0h at 0x%0h at %0t", what, data, addr, $time);
  endfunction

  function automatic void finish_program();
    logic [DataW-1:0] stored;
    unique case (mode)
      ModeFailDq5: state = StFailed;
      ModeCorrupt: begin
        stored = mem_read(program_addr) & program_data;
        stored[0] = ~stored[0];
        mem[program_addr] = stored;
        programmed_words++;
        state = StRead;
      end
      default: begin
        mem[program_addr] = mem_read(program_addr) & program_data;
        programmed_words++;
        state = StRead;
      end
    endcase
    mem_version++;
  endfunction

  // One complete write cycle: the command state machine of the word-program sequence.
  function automatic void handle_write(input logic [AddrW-1:0] addr, input logic [DataW-1:0] data);
    logic is_reset;
    logic is_unlock1;
    write_cycles++;
    is_reset   = (data[7:0] == ResetCmd);
    is_unlock1 = command_at(addr, data, Unlock1Addr, Unlock1Data);
    unique case (state)
      StRead: begin
        if (is_unlock1) state = StUnlock1;
        else if (!is_reset) sequence_error("write outside a command", addr, data);
      end
      StUnlock1: begin
        if (command_at(addr, data, Unlock2Addr, Unlock2Data)) state = StUnlock2;
        else begin
          if (!is_reset) sequence_error("broken unlock, cycle 2", addr, data);
          state = StRead;
        end
      end
      StUnlock2: begin
        if (command_at(addr, data, CommandAddr, ProgramCmd)) state = StProgramSetup;
        else begin
          if (!is_reset) sequence_error("broken unlock, cycle 3", addr, data);
          state = StRead;
        end
      end
      StProgramSetup: begin
        program_addr = addr;
        program_data = data;
        ticks_left = program_ticks;
        state = StBusy;
        if (program_ticks == 0 && mode != ModeNeverComplete) finish_program();
      end
      StBusy: sequence_error("write while programming", addr, data);
      default: begin  // StFailed
        if (is_unlock1) state = StUnlock1;
        else if (is_reset) state = StRead;
        else sequence_error("write after a failed program", addr, data);
      end
    endcase
    mem_version++;
  endfunction

  // Address on the later falling edge of WE# and CE#, data on the first rising edge.
  always @(posedge write_active) begin
    write_addr = addr_i;
    write_started = 1'b1;
  end

  always @(negedge write_active) begin
    if (write_started) handle_write(write_addr, data_i);
    write_started = 1'b0;
  end

  // WE# pulse width, measured on the pin whatever CE# does.
  always @(negedge we_n_i) begin
    we_fall_time = $realtime;
    we_fall_seen = ($realtime > 0.0);
  end

  always @(posedge we_n_i) begin
    if (we_fall_seen && ($realtime - we_fall_time < MinWePulse)) begin
      short_we_pulses++;
      $display("tb_flash_model: WE# low for %0.1f ns (below %0.1f ns) at %0t",
               $realtime - we_fall_time, MinWePulse, $time);
    end
    we_fall_seen = 1'b0;
  end

  always @(posedge timer_tick_i) begin
    if (state == StBusy && mode != ModeNeverComplete) begin
      if (ticks_left > 0) ticks_left--;
      if (ticks_left == 0) finish_program();
    end
  end

  // DQ6 toggles on every read access while the embedded program runs.
  always @(posedge read_active) begin
    read_cycles++;
    if (state == StBusy || state == StFailed) toggle_bit = ~toggle_bit;
  end

  // Read mode: array data, or the status word while programming (DQ7 = complement of the
  // word's bit 7, DQ6 toggle, DQ5 high after a failure).
  always @(addr_i or read_active or state or toggle_bit or mem_version or program_data) begin
    data_oe_o = read_active;
    if (!read_active) begin
      data_o = '1;
    end else if (state == StBusy || state == StFailed) begin
      data_o = '0;
      data_o[7] = ~program_data[7];
      data_o[6] = toggle_bit;
      data_o[5] = (state == StFailed);
    end else begin
      data_o = mem_read(addr_i);
    end
  end

endmodule
