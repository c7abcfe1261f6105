// tb_tap_selftest: bit-bangs a three-device chain model (with the board and the flash model, no
// DUT) and checks it against an expected chain computed here from IEEE 1149.1: the controller's
// transitions, IR capture, BYPASS and IDCODE lengths, EXTEST update and capture, faults.
module tb_tap_selftest;
  timeunit 1ns; timeprecision 1ps;
  import fulcrum_pkg::*;

  localparam int NumDevices = 3;
  localparam int TargetIndex = 1;
  localparam int BsrLen = 201;
  localparam int IrLen[NumDevices] = '{5, 4, 3};
  localparam logic [31:0] Idcode[NumDevices] = '{32'h0A5C_3093, 32'h1234_5093, 32'h0000_0000};
  localparam bit HasIdcode[NumDevices] = '{1'b1, 1'b1, 1'b0};
  localparam logic [15:0] ExtestOp = 16'h0000;
  localparam logic [15:0] SampleOp = 16'h0001;
  localparam logic [15:0] IdcodeOp = 16'h0002;
  localparam logic [BsrLenMax-1:0] SafeFull = reference_safe();
  localparam logic [BsrLen-1:0] PowerOnLatch = SafeFull[BsrLen-1:0];
  localparam int MaxBits = 1024;
  localparam realtime Quarter = 5.0;  // ns: a quarter of the bit-banged TCK period
  localparam realtime ClockPeriod = 2.5;

  // Reference board cells (specification section 9).
  localparam int AddrCell = 0;
  localparam int DataCell = 22;
  localparam int DataDriveCell = 38;
  localparam int CeCell = 39;
  localparam int OeCell = 40;
  localparam int WeCell = 41;

  typedef logic [MaxBits-1:0] bits_t;
  typedef enum int {
    InsBypass,
    InsIdcode,
    InsExtest,
    InsSample
  } ins_e;

  logic clk;
  logic tck;
  logic tms;
  logic tdi;
  logic tdo;
  logic [BsrLen-1:0] update_latch;
  logic bsr_drive;
  logic bsr_selected;
  logic [BsrLen-1:0] capture_pins;
  logic [21:0] flash_addr;
  logic [15:0] flash_data_in;
  logic [15:0] flash_data_out;
  logic flash_data_oe;
  logic flash_ce_n;
  logic flash_oe_n;
  logic [5:0] gate_pins;
  logic gate_drive;

  // Expected chain, kept by this test.
  ins_e expected_ins[NumDevices];
  logic [BsrLen-1:0] expected_latch;
  int unsigned update_pulses;
  int unsigned tdo_timing_errors;
  bit fault_injection;
  realtime last_fall_time;
  int unsigned planted_races;
  int unsigned contentions_at_start;
  int unsigned seed;

  tb_watchdog #(.MaxCycles(64'd4_000_000)) u_watchdog (.clk_i(clk));

  tb_tap_chain #(
      .NumDevices(NumDevices),
      .TargetIndex(TargetIndex),
      .BsrLen(BsrLen),
      .IrLen(IrLen),
      .Idcode(Idcode),
      .HasIdcode(HasIdcode),
      .ExtestOp(ExtestOp),
      .SampleOp(SampleOp),
      .IdcodeOp(IdcodeOp),
      .PowerOnLatch(PowerOnLatch)
  ) chain (
      .tck_i(tck),
      .tms_i(tms),
      .tdi_i(tdi),
      .tdo_o(tdo),
      .update_latch_o(update_latch),
      .bsr_drive_o(bsr_drive),
      .bsr_selected_o(bsr_selected),
      .capture_pins_i(capture_pins)
  );

  tb_board #(
      .BsrLen(BsrLen)
  ) board (
      .update_latch_i(update_latch),
      .bsr_drive_i(bsr_drive),
      .flash_data_i(flash_data_out),
      .flash_data_oe_i(flash_data_oe),
      .flash_addr_o(flash_addr),
      .flash_data_o(flash_data_in),
      .flash_ce_n_o(flash_ce_n),
      .flash_oe_n_o(flash_oe_n),
      .capture_pins_o(capture_pins),
      .gate_pins_o(gate_pins),
      .gate_drive_o(gate_drive)
  );

  // The flash WE# stays high: this test only reads the flash through the BSR.
  tb_flash_model #(
      .AddrW(22),
      .DataW(16)
  ) flash (
      .addr_i(flash_addr),
      .data_i(flash_data_in),
      .data_o(flash_data_out),
      .data_oe_o(flash_data_oe),
      .ce_n_i(flash_ce_n),
      .oe_n_i(flash_oe_n),
      .we_n_i(1'b1),
      .timer_tick_i(clk)
  );

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  // TDO may change only on a falling TCK edge (1149.1), apart from injected faults.
  always @(negedge tck) last_fall_time = $realtime;
  always @(tdo) begin
    if ($realtime > 0.0 && !fault_injection && $realtime != last_fall_time) begin
      tdo_timing_errors++;
      $display("TDO changed away from a falling TCK edge at %0t", $time);
    end
  end

  always @(posedge chain.update_dr_o) update_pulses++;

  // ---------------------------------------------------------------------------------------------
  // The 1149.1 controller, written here from the standard's state diagram.
  // ---------------------------------------------------------------------------------------------
  function automatic tap_state_e standard_next(tap_state_e state, bit tms_level);
    case (state)
      TapReset: standard_next = tms_level ? TapReset : TapIdle;
      TapIdle: standard_next = tms_level ? TapSelectDr : TapIdle;
      TapSelectDr: standard_next = tms_level ? TapSelectIr : TapCaptureDr;
      TapCaptureDr: standard_next = tms_level ? TapExit1Dr : TapShiftDr;
      TapShiftDr: standard_next = tms_level ? TapExit1Dr : TapShiftDr;
      TapExit1Dr: standard_next = tms_level ? TapUpdateDr : TapPauseDr;
      TapPauseDr: standard_next = tms_level ? TapExit2Dr : TapPauseDr;
      TapExit2Dr: standard_next = tms_level ? TapUpdateDr : TapShiftDr;
      TapUpdateDr: standard_next = tms_level ? TapSelectDr : TapIdle;
      TapSelectIr: standard_next = tms_level ? TapReset : TapCaptureIr;
      TapCaptureIr: standard_next = tms_level ? TapExit1Ir : TapShiftIr;
      TapShiftIr: standard_next = tms_level ? TapExit1Ir : TapShiftIr;
      TapExit1Ir: standard_next = tms_level ? TapUpdateIr : TapPauseIr;
      TapPauseIr: standard_next = tms_level ? TapExit2Ir : TapPauseIr;
      TapExit2Ir: standard_next = tms_level ? TapUpdateIr : TapShiftIr;
      default: standard_next = tms_level ? TapSelectDr : TapIdle;  // TapUpdateIr
    endcase
  endfunction

  // Instruction decode as the standard and the chain's parameters define it.
  function automatic ins_e expected_decode(int device, logic [15:0] opcode);
    logic [15:0] all_ones;
    logic [15:0] mask;
    mask = 16'((32'd1 << IrLen[device]) - 1);
    all_ones = mask;
    opcode = opcode & mask;
    if (opcode == all_ones) return InsBypass;
    if (device == TargetIndex && opcode == (ExtestOp & mask)) return InsExtest;
    if (device == TargetIndex && opcode == (SampleOp & mask)) return InsSample;
    if (HasIdcode[device] && opcode == (IdcodeOp & mask)) return InsIdcode;
    return InsBypass;
  endfunction

  function automatic ins_e reset_instruction(int device);
    return HasIdcode[device] ? InsIdcode : InsBypass;
  endfunction

  function automatic int ir_total();
    int total = 0;
    for (int d = 0; d < NumDevices; d++) total += IrLen[d];
    return total;
  endfunction

  // What the BSR captures from the board with the latches as they are.
  function automatic logic [BsrLen-1:0] expected_pins(logic [BsrLen-1:0] latch, ins_e target_ins,
                                                      logic [15:0] flash_word);
    logic [BsrLen-1:0] pins;
    pins = latch;
    if (target_ins == InsExtest && !latch[CeCell] && !latch[OeCell]) begin
      pins[DataCell+:16] = flash_word;
    end
    return pins;
  endfunction

  // Capture vector of the whole DR path in TDO order, and its length.
  function automatic void expected_dr_capture(logic [15:0] flash_word, output bits_t capture,
                                              output int length);
    capture = '0;
    length  = 0;
    for (int d = 0; d < NumDevices; d++) begin
      unique case (expected_ins[d])
        InsIdcode: begin
          capture[length+:32] = Idcode[d];
          length += 32;
        end
        InsExtest, InsSample: begin
          capture[length+:BsrLen] = expected_pins(expected_latch, expected_ins[d], flash_word);
          length += BsrLen;
        end
        default: begin
          capture[length] = 1'b0;
          length += 1;
        end
      endcase
    end
  endfunction

  function automatic int target_dr_offset();
    int offset = 0;
    for (int d = 0; d < TargetIndex; d++) begin
      unique case (expected_ins[d])
        InsIdcode: offset += 32;
        InsExtest, InsSample: offset += BsrLen;
        default: offset += 1;
      endcase
    end
    return offset;
  endfunction

  function automatic void expected_ir_capture(output bits_t capture, output int length);
    capture = '0;
    length  = 0;
    for (int d = 0; d < NumDevices; d++) begin
      capture[length] = 1'b1;  // ...01: bit 0 one, the rest zero
      length += IrLen[d];
    end
  endfunction

  function automatic bits_t low_bits(bits_t value, int n);
    bits_t mask;
    mask = '0;
    for (int i = 0; i < n; i++) mask[i] = 1'b1;
    return value & mask;
  endfunction

  // A scan of n bits through a path of the given length and capture: TDO stream and final path.
  function automatic void expected_scan(bits_t capture, int length, bits_t data_in, int n,
                                        output bits_t data_out, output bits_t final_path);
    bits_t path;
    path = capture;
    data_out = '0;
    for (int i = 0; i < n; i++) begin
      data_out[i] = path[0];
      path = path >> 1;
      path[length-1] = data_in[i];
    end
    final_path = path;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Bit-banging.
  // ---------------------------------------------------------------------------------------------
  // One TCK period: TMS/TDI set while TCK is low, TDO read before the rising edge.
  task automatic clock(input bit tms_level, input bit tdi_level, output bit tdo_level);
    #(Quarter);
    tms = tms_level;
    tdi = tdi_level;
    #(Quarter);
    tdo_level = tdo;
    tck = 1'b1;
    #(2 * Quarter);
    tck = 1'b0;
  endtask

  task automatic tms_clock(input bit tms_level);
    bit unused_tdo;
    clock(tms_level, 1'b1, unused_tdo);
  endtask

  task automatic tap_reset();
    for (int i = 0; i < 5; i++) tms_clock(1'b1);
    for (int d = 0; d < NumDevices; d++) expected_ins[d] = reset_instruction(d);
  endtask

  // From Run-Test/Idle through Capture, Shift (n bits, TMS high on the last), Update, back to
  // Run-Test/Idle.
  task automatic raw_scan(input bit is_ir, input bits_t data_in, input int n,
                          output bits_t data_out);
    bit tdo_bit;
    data_out = '0;
    tms_clock(1'b1);
    if (is_ir) tms_clock(1'b1);
    tms_clock(1'b0);
    tms_clock(1'b0);
    for (int i = 0; i < n; i++) begin
      clock(i == n - 1, data_in[i], tdo_bit);
      data_out[i] = tdo_bit;
    end
    tms_clock(1'b1);
    tms_clock(1'b0);
  endtask

  // IR scan of one opcode per device, checked against the expected capture; updates expected_ins.
  task automatic ir_scan(input logic [15:0] opcode[NumDevices], input string what);
    bits_t capture, data_in, data_out, expected_out, final_path;
    int length, position;
    expected_ir_capture(capture, length);
    data_in  = '0;
    position = 0;
    for (int d = 0; d < NumDevices; d++) begin
      for (int b = 0; b < IrLen[d]; b++) data_in[position+b] = opcode[d][b];
      position += IrLen[d];
    end
    raw_scan(1'b1, data_in, length, data_out);
    expected_scan(capture, length, data_in, length, expected_out, final_path);
    tb_util_pkg::check(low_bits(data_out, length) == low_bits(expected_out, length), $sformatf(
                       "%s: IR capture 'h%0h, expected 'h%0h",
                       what,
                       low_bits(
                           data_out, length
                       ),
                       low_bits(
                           expected_out, length
                       )
                       ));
    for (int d = 0; d < NumDevices; d++) begin
      expected_ins[d] = expected_decode(d, opcode[d]);
      tb_util_pkg::check(
          chain.device_ir[d] == (opcode[d] & 16'((32'd1 << IrLen[d]) - 1)), $sformatf(
          "%s: device %0d instruction 'h%0h, loaded 'h%0h", what, d, chain.device_ir[d], opcode[d]
          ));
    end
  endtask

  // DR scan of n bits, checked against the expected path; updates the expected latches.
  task automatic dr_scan(input bits_t data_in, input int n, input logic [15:0] flash_word,
                         input string what);
    bits_t capture, data_out, expected_out, final_path;
    int length;
    int unsigned pulses_before;
    expected_dr_capture(flash_word, capture, length);
    pulses_before = update_pulses;
    raw_scan(1'b0, data_in, n, data_out);
    expected_scan(capture, length, data_in, n, expected_out, final_path);
    tb_util_pkg::check(low_bits(data_out, n) == low_bits(expected_out, n), $sformatf(
                       "%s: DR stream 'h%0h, expected 'h%0h",
                       what,
                       low_bits(
                           data_out, n
                       ),
                       low_bits(
                           expected_out, n
                       )
                       ));
    tb_util_pkg::check(update_pulses == pulses_before + 1, $sformatf(
                       "%s: %0d Update-DR pulses, expected 1", what, update_pulses - pulses_before
                       ));
    if (expected_ins[TargetIndex] inside {InsExtest, InsSample}) begin
      expected_latch = final_path[target_dr_offset()+:BsrLen];
      tb_util_pkg::check(chain.update_shift_o == expected_latch, $sformatf(
                         "%s: update_shift_o differs from the shifted image", what));
    end
    tb_util_pkg::check(
        update_latch == expected_latch, $sformatf(
        "%s: update latches 'h%0h, expected 'h%0h", what, update_latch, expected_latch));
  endtask

  function automatic logic [BsrLen-1:0] random_image();
    logic [BsrLen-1:0] image;
    for (int bit_index = 0; bit_index < BsrLen; bit_index++) image[bit_index] = 1'($urandom);
    return image;
  endfunction

  // Chain-order DR stream: bypass bits of the devices around the target, the image in between.
  function automatic bits_t dr_stream(logic [BsrLen-1:0] image, output int length);
    bits_t stream;
    stream = '0;
    length = 0;
    for (int d = 0; d < NumDevices; d++) begin
      unique case (expected_ins[d])
        InsIdcode: length += 32;
        InsExtest, InsSample: begin
          stream[length+:BsrLen] = image;
          length += BsrLen;
        end
        default:   length += 1;
      endcase
    end
    return stream;
  endfunction

  function automatic bits_t random_bits();
    bits_t value;
    for (int i = 0; i < MaxBits; i += 32) value[i+:32] = $urandom;
    return value;
  endfunction

  task automatic check_all_states(tap_state_e expected, string what);
    for (int d = 0; d < NumDevices; d++) begin
      tb_util_pkg::check(chain.device_state[d] == expected, $sformatf(
                         "%s: device %0d in %s, expected %s",
                         what,
                         d,
                         chain.device_state[d].name(),
                         expected.name()
                         ));
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Test cases.
  // ---------------------------------------------------------------------------------------------
  task automatic test_power_on();
    check_all_states(TapReset, "power on");
    tb_util_pkg::check(update_latch == PowerOnLatch, "power on: update latches not PowerOnLatch");
    tb_util_pkg::check(chain.target_ir == IdcodeOp, "power on: target not in IDCODE");
    tb_util_pkg::check(!bsr_drive && !bsr_selected, "power on: BSR selected");
  endtask

  // Every state and both TMS levels: reach the state from Test-Logic-Reset, make one edge.
  task automatic test_state_machine();
    tap_state_e path_state;
    bit path_tms[$];
    for (int start = 0; start < 16; start++) begin
      for (int level = 0; level < 2; level++) begin
        // Breadth-first search over the standard's diagram for a path from Test-Logic-Reset.
        tap_state_e frontier[$];
        bit seen[16];
        bit via_tms[16];
        tap_state_e via_state[16];
        seen = '{default: 1'b0};
        frontier.delete();
        frontier.push_back(TapReset);
        seen[TapReset] = 1'b1;
        while (frontier.size() > 0) begin
          tap_state_e here;
          here = frontier.pop_front();
          for (int t = 0; t < 2; t++) begin
            tap_state_e there;
            there = standard_next(here, t[0]);
            if (!seen[there]) begin
              seen[there] = 1'b1;
              via_tms[there] = t[0];
              via_state[there] = here;
              frontier.push_back(there);
            end
          end
        end
        path_tms.delete();
        path_state = tap_state_e'(start);
        while (path_state != TapReset) begin
          path_tms.push_front(via_tms[path_state]);
          path_state = via_state[path_state];
        end
        tap_reset();
        foreach (path_tms[i]) tms_clock(path_tms[i]);
        check_all_states(tap_state_e'(start), "state walk");
        tms_clock(level[0]);
        path_state = tap_state_e'(start);
        check_all_states(standard_next(path_state, level[0]), $sformatf(
                         "from %s with TMS %0d", path_state.name(), level));
      end
    end
    tap_reset();
    check_all_states(TapReset, "after the state walk");
    tms_clock(1'b0);
  endtask

  task automatic test_ir_capture_and_bypass();
    logic [15:0] ops[NumDevices];
    ops = '{16'hFFFF, 16'hFFFF, 16'hFFFF};
    ir_scan(ops, "all BYPASS");
    tb_util_pkg::check(chain.target_ir == 16'h000F, "all BYPASS: target IR not all ones");
    dr_scan(random_bits(), 40, 16'h0, "all BYPASS: one bit per device");
    // Each device alone in BYPASS, the others in IDCODE (device 2 has none: BYPASS).
    for (int d = 0; d < NumDevices; d++) begin
      for (int k = 0; k < NumDevices; k++) ops[k] = (k == d) ? 16'hFFFF : IdcodeOp;
      ir_scan(ops, $sformatf("device %0d in BYPASS", d));
      dr_scan(random_bits(), 120, 16'h0, $sformatf("device %0d in BYPASS", d));
    end
    // Unassigned opcodes select BYPASS.
    ops = '{16'h0007, 16'h0005, 16'h0003};
    ir_scan(ops, "unassigned opcodes");
    for (int d = 0; d < NumDevices; d++) begin
      tb_util_pkg::check(expected_ins[d] == InsBypass, "unassigned opcode not decoded as BYPASS");
    end
    dr_scan(random_bits(), 30, 16'h0, "unassigned opcodes: one bit per device");
  endtask

  task automatic test_idcode();
    bits_t data_out;
    tap_reset();
    tms_clock(1'b0);
    dr_scan(random_bits(), 80, 16'h0, "IDCODE after reset");
    // The two words read explicitly: device 0 first from TDO, then device 1.
    raw_scan(1'b0, '1, 65, data_out);
    tb_util_pkg::check(data_out[31:0] == Idcode[0], $sformatf(
                       "IDCODE of device 0: 'h%08h, expected 'h%08h", data_out[31:0], Idcode[0]));
    tb_util_pkg::check(data_out[63:32] == Idcode[1], $sformatf(
                       "IDCODE of device 1: 'h%08h, expected 'h%08h", data_out[63:32], Idcode[1]));
    tb_util_pkg::check(data_out[64] == 1'b0, "device 2 without IDCODE: bypass bit not 0");
  endtask

  // SAMPLE/PRELOAD an image that reads the flash, EXTEST, capture the flash's word, then drive the
  // data bus and the gate pins and capture the bus again.
  task automatic test_extest();
    logic [15:0] ops[NumDevices];
    logic [BsrLen-1:0] image;
    logic [21:0] address;
    logic [15:0] flash_word;
    logic [15:0] bus_word;
    int length;
    bits_t stream;
    address = 22'($urandom);
    flash_word = 16'($urandom);
    bus_word = 16'($urandom);
    flash.preload(address, flash_word);
    ops = '{16'hFFFF, SampleOp, 16'hFFFF};
    ir_scan(ops, "SAMPLE/PRELOAD");
    tb_util_pkg::check(bsr_selected && !bsr_drive, "SAMPLE/PRELOAD: BSR selection wrong");
    image = random_image();
    image[AddrCell+:22] = address;
    image[DataDriveCell] = 1'b0;
    image[CeCell] = 1'b0;
    image[OeCell] = 1'b0;
    image[WeCell] = 1'b1;
    stream = dr_stream(image, length);
    dr_scan(stream, length, flash_word, "preload a read image");
    tb_util_pkg::check(update_latch == image, "preload: latches differ from the image");
    tb_util_pkg::check(flash_ce_n && flash_oe_n, "SAMPLE/PRELOAD: board not in system mode");
    ops = '{16'hFFFF, ExtestOp, 16'hFFFF};
    ir_scan(ops, "EXTEST");
    tb_util_pkg::check(bsr_selected && bsr_drive, "EXTEST: BSR not driving");
    #(Quarter);
    tb_util_pkg::check(
        flash_addr == address && !flash_ce_n && !flash_oe_n, $sformatf(
        "EXTEST: board address 'h%0h CE# %0b OE# %0b", flash_addr, flash_ce_n, flash_oe_n));
    tb_util_pkg::check(flash_data_oe && flash_data_out == flash_word, "EXTEST: flash not driving");
    tb_util_pkg::check(gate_drive == image[GateCtrlCell], "EXTEST: gate drive differs");
    // Capture the flash's word, load an image that drives the bus and the gate pins.
    image = random_image();
    image[DataCell+:16] = bus_word;
    image[DataDriveCell] = 1'b1;
    image[CeCell] = 1'b1;
    image[OeCell] = 1'b1;
    image[GateCtrlCell] = 1'b1;
    stream = dr_stream(image, length);
    dr_scan(stream, length, flash_word, "EXTEST capture of the flash word");
    #(Quarter);
    tb_util_pkg::check(!flash_data_oe, "EXTEST: flash drives with CE# high");
    tb_util_pkg::check(flash_data_in == bus_word, $sformatf(
                       "EXTEST: data bus 'h%04h, expected 'h%04h", flash_data_in, bus_word));
    tb_util_pkg::check(
        gate_drive && gate_pins == image[GateCellFirst+:GateCellCount], $sformatf(
        "EXTEST: gate pins 'h%0h, expected 'h%0h", gate_pins, image[GateCellFirst+:GateCellCount]));
    // Capture the bus driven by the BSR's own data latches; leave the flash deselected.
    image = random_image();
    image[CeCell] = 1'b1;
    image[OeCell] = 1'b1;
    stream = dr_stream(image, length);
    dr_scan(stream, length, flash_word, "EXTEST capture of the bus");
  endtask

  // Test-Logic-Reset in the middle of a BSR shift: the five TMS-high edges pass Update-DR with
  // the partly shifted path, as 1149.1 defines, then reset the instruction.
  task automatic test_reset_mid_shift();
    bits_t capture, data_in, data_out, expected_out, final_path;
    int length;
    bit tdo_bit;
    data_in = random_bits();
    expected_dr_capture(16'h0, capture, length);
    tms_clock(1'b1);
    tms_clock(1'b0);
    tms_clock(1'b0);
    for (int i = 0; i < 100; i++) begin
      clock(1'b0, data_in[i], tdo_bit);
      data_out[i] = tdo_bit;
    end
    data_in[100] = 1'b1;  // tms_clock drives TDI 1 on the edge that leaves Shift-DR
    for (int i = 0; i < 5; i++) tms_clock(1'b1);
    #(Quarter);  // the instruction resets on the falling edge in Test-Logic-Reset
    expected_scan(capture, length, data_in, 101, expected_out, final_path);
    tb_util_pkg::check(data_out[99:0] == expected_out[99:0], "reset mid-shift: DR stream differs");
    expected_latch = final_path[target_dr_offset()+:BsrLen];
    tb_util_pkg::check(update_latch == expected_latch, "reset mid-shift: Update-DR not as 1149.1");
    check_all_states(TapReset, "reset mid-shift");
    tb_util_pkg::check(chain.target_ir == IdcodeOp && !bsr_drive && !bsr_selected,
                       "reset mid-shift: instruction not reset to IDCODE");
    for (int d = 0; d < NumDevices; d++) expected_ins[d] = reset_instruction(d);
    tms_clock(1'b0);
  endtask

  task automatic test_faults();
    logic [15:0] ops[NumDevices];
    bits_t data_in, data_out, capture, expected_out, final_path;
    int length;
    fault_injection = 1'b1;
    chain.set_tdo_stuck(1'b1, 1'b0);
    raw_scan(1'b1, '1, 16, data_out);
    tb_util_pkg::check(data_out[15:0] == 16'h0000, "TDO stuck at 0: TDO not all zeros");
    chain.set_tdo_stuck(1'b1, 1'b1);
    raw_scan(1'b1, '1, 16, data_out);
    tb_util_pkg::check(data_out[15:0] == 16'hFFFF, "TDO stuck at 1: TDO not all ones");
    chain.set_tdo_stuck(1'b0, 1'b0);
    chain.set_open(1'b1);
    raw_scan(1'b1, '1, 16, data_out);
    tb_util_pkg::check(data_out[15:0] == 16'hFFFF, "open chain: TDO not all ones");
    chain.set_open(1'b0);
    #(Quarter);
    fault_injection = 1'b0;
    for (int d = 0; d < NumDevices; d++) expected_ins[d] = InsBypass;
    ops = '{16'hFFFF, 16'hFFFF, 16'hFFFF};
    ir_scan(ops, "after the stuck faults");
    // Three extra flops: the all-BYPASS path reads three bits later.
    fault_injection = 1'b1;
    chain.set_extra_bits(3);
    #(Quarter);
    fault_injection = 1'b0;
    data_in = random_bits();
    expected_dr_capture(16'h0, capture, length);
    raw_scan(1'b0, data_in, 40, data_out);
    expected_scan(capture, length, data_in, 40, expected_out, final_path);
    tb_util_pkg::check(data_out[39:3] == expected_out[36:0], $sformatf(
                       "extra bits: stream 'h%0h, expected 'h%0h three bits later",
                       data_out[39:0],
                       expected_out[39:0]
                       ));
    tb_util_pkg::check(data_out[39:2] != expected_out[37:0] || data_out[39:4] != expected_out[35:0],
                       "extra bits: delay not distinguishable");
    fault_injection = 1'b1;
    chain.set_extra_bits(0);
    #(Quarter);
    fault_injection = 1'b0;
    raw_scan(1'b0, data_in, 40, data_out);
    tb_util_pkg::check(data_out[39:0] == expected_out[39:0], "extra bits removed: stream differs");
  endtask

  // Planted race (deliberate stimulus bug): TMS changes at the time of a rising TCK edge.
  task automatic planted_setup_race();
    int unsigned violations_before;
    violations_before = chain.setup_violations;
    #(Quarter);
    tck = 1'b1;
    tms = ~tms;
    planted_races++;
    #(2 * Quarter);
    tck = 1'b0;
    tb_util_pkg::check(chain.setup_violations == violations_before + 1, $sformatf(
                       "planted setup race: %0d violations counted, expected %0d",
                       chain.setup_violations,
                       violations_before + 1
                       ));
    tap_reset();
    tms_clock(1'b0);
  endtask

  initial begin
    bit random_start;
    tck = 1'b0;
    tms = 1'b1;
    tdi = 1'b1;
    update_pulses = 0;
    tdo_timing_errors = 0;
    fault_injection = 1'b0;
    last_fall_time = -1.0;
    planted_races = 0;
    contentions_at_start = 0;
    expected_latch = PowerOnLatch;
    for (int d = 0; d < NumDevices; d++) expected_ins[d] = reset_instruction(d);
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    random_start = $test$plusargs("tap_random_state");
    #(10 * ClockPeriod);
    if (random_start) begin
      // Unknown start: five TMS-high edges must reach Test-Logic-Reset from every state. The
      // latches may have been updated on the way; they are whatever the start state left.
      tap_reset();
      check_all_states(TapReset, "random start after five TMS-high edges");
      expected_latch = update_latch;
      contentions_at_start = board.bus_contentions;
    end else begin
      test_power_on();
      tap_reset();
    end
    tms_clock(1'b0);
    test_state_machine();
    test_ir_capture_and_bypass();
    test_idcode();
    test_extest();
    test_reset_mid_shift();
    test_faults();
    planted_setup_race();
    tb_util_pkg::check(tdo_timing_errors == 0, $sformatf(
                       "TDO changed %0d times away from a falling edge", tdo_timing_errors));
    tb_util_pkg::check(chain.setup_violations == planted_races, $sformatf(
                       "%0d setup violations, %0d planted", chain.setup_violations, planted_races));
    tb_util_pkg::check(board.bus_contentions == contentions_at_start,
                       "data bus contention on the board");
    tb_util_pkg::report("tap_selftest");
    $finish;
  end

endmodule
