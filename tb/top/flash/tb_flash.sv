// tb_flash: top-level tests of flash erase and unlock-bypass block programming (+test=NAME
// +seed=N): erases, erase polling and its faults, ABORT and reset in an erase, the bypass block,
// the bypass reset owed after a fault, ABORT in and around a word command's window, in a bypass
// block's entry and held while the next word is queued, counters, PSLVERR, the per-word figure.
// Expected values come from the flash model, its log, a scoreboard, the reference routines, pins.
module tb_flash;
  timeunit 1ns; timeprecision 1ps;
  import fulcrum_pkg::*;
  import tb_engine_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // Figures of the configuration and of the tests.
  // ---------------------------------------------------------------------------------------------
  localparam cfg_t Cfg = CfgDefault;
  localparam int BsrLen = int'(Cfg.bsr_len);
  localparam int ChainLen = int'(Cfg.dr_pre_rst) + BsrLen + int'(Cfg.dr_post_rst);  // L
  localparam int ScanEdges = ChainLen + 5;  // a DR scan: TMS 1,0,0; L bits; TMS 1,0
  localparam int EraseEdges = 6 * ScanEdges;  // six bus writes
  localparam int FifoDepth = int'(Cfg.fifo_depth);
  localparam int unsigned TckDivLean = 8;
  localparam int unsigned TckDivFigure = 20;
  localparam int unsigned BypassTargetTck = 425;  // per bypass word, excluding polling
  localparam int unsigned EraseTicks = 1500;  // TCK edges: several polling scans
  localparam int unsigned ProgramTicks = 150;  // TCK edges: done by the first status scan
  localparam int unsigned ResetCycles = 8;
  localparam realtime MidCycleDelay = 0.6;
  localparam int unsigned OpTimeout = 1_000_000;  // PCLK cycles
  localparam longint unsigned BlockTimeout = 12_000_000;
  localparam int unsigned SectorLsb = 15;  // the flash model's sectors: 32 Ki words
  localparam logic [21:0] SectorWords = 22'(1) << SectorLsb;
  localparam logic [31:0] AllFaults = 32'((32'd1 << FaultW) - 1);
  localparam image_t MaskImage = Cfg.mask_rst;
  localparam image_t SafeImage = Cfg.safe_rst;
  localparam logic [31:0] EraseCmdReset = {
    8'h0, Cfg.erase_chip_rst, Cfg.erase_sector_rst, Cfg.erase_setup_rst
  };
  localparam logic [31:0] BypassCmdReset = {
    8'h0, Cfg.bypass_reset2_rst, Cfg.bypass_reset1_rst, Cfg.bypass_enter_rst
  };

  // STATUS fields (specification section 7).
  localparam int unsigned StBusy = 0;
  localparam int unsigned StSynced = 3;
  localparam int unsigned StBsrClass = 4;
  localparam int unsigned StFault = 6;
  localparam int unsigned StTapLsb = 8;
  localparam int unsigned StOpLsb = 12;
  localparam int unsigned StFifoLsb = 16;

  // ---------------------------------------------------------------------------------------------
  // Harness and the pin meter.
  // ---------------------------------------------------------------------------------------------
  tb_harness #(
      .Cfg(Cfg),
      .MaxCycles(64'd60_000_000)
  ) h ();

  tb_engine_meter meter (
      .clk_i (h.dut.pclk_i),
      .tck_i (h.dut.tck_o & h.dut.jtag_oe_o),
      .tms_i (h.dut.jtag_oe_o ? h.dut.tms_o : 1'b1),
      .tdi_i (h.dut.jtag_oe_o ? h.dut.tdi_o : 1'b1),
      .tdo_i (h.dut.tdo_i),
      .we_n_i(h.dut.flash_we_n_o)
  );

  string test_name;
  int unsigned seed;
  image_t write_template;
  image_t read_template;
  logic [15:0] flash_expect[int unsigned];  // scoreboard: word address -> content
  tb_trace_pkg::trace_t engine_trace;
  tb_trace_pkg::trace_t reference_trace;
  int unsigned strobe_hold_now;  // STROBE_HOLD as last written

  // ---------------------------------------------------------------------------------------------
  // Register access (the harness runs every APB transfer in one process).
  // ---------------------------------------------------------------------------------------------
  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data);
    h.apb_write_expect(addr, data, 4'hF, 1'b0);
  endtask

  task automatic reg_write_refused(input logic [11:0] addr, input logic [31:0] data);
    h.apb_write_expect(addr, data, 4'hF, 1'b1);
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    h.apb_read_expect(addr, data, 1'b0);
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] expected,
                            input string what);
    logic [31:0] data;
    reg_read(addr, data);
    tb_util_pkg::check(
        data === expected, $sformatf(
        "%s: register 0x%03h reads 0x%08h, expected 0x%08h", what, addr, data, expected));
  endtask

  task automatic command(input op_e op);
    h.apb_write_expect(RegCmd, 32'(op), 4'hF, 1'b0);
  endtask

  task automatic command_refused(input op_e op);
    h.apb_write_expect(RegCmd, 32'(op), 4'hF, 1'b1);
  endtask

  // With idle_poll_gap set, STATUS is read that many PCLK cycles apart until busy clears (fewer
  // APB transfers in long sweeps), then as usual; 0 (the default) reads it back to back.
  int unsigned idle_poll_gap = 0;

  task automatic wait_idle(input int unsigned max_cycles);
    if (idle_poll_gap > 0) begin
      logic [31:0] status;
      longint unsigned limit;
      limit = h.cycle + max_cycles;
      forever begin
        reg_read(RegStatus, status);
        if (!status[StBusy] || h.cycle >= limit) break;
        repeat (idle_poll_gap) @(posedge h.dut.pclk_i);
      end
    end
    h.wait_not_busy(int'(max_cycles));
  endtask

  task automatic wait_pclk(input int unsigned cycles);
    repeat (cycles) @(posedge h.dut.pclk_i);
  endtask

  // Model settings that change a net the block samples are made mid-cycle.
  task automatic at_mid_cycle();
    @(posedge h.dut.pclk_i);
    #(MidCycleDelay);
  endtask

  function automatic void expect_equal(input logic [63:0] actual, input logic [63:0] expected,
                                       input string what);
    tb_util_pkg::check(actual === expected, $sformatf(
                       "%s: 0x%0h, expected 0x%0h", what, actual, expected));
  endfunction

  task automatic expect_status(input string what, input bit busy, input tap_state_e state,
                               input bit bsr_class, input bit fault);
    logic [31:0] status;
    reg_read(RegStatus, status);
    tb_util_pkg::check(
        status[StBusy] == busy && status[StSynced] && status[StTapLsb+:4] == state
                       && status[StBsrClass] == bsr_class && status[StFault] == fault,
        $sformatf(
        "%s: STATUS 0x%08h: busy %0d, state %0d, class %0d, fault %0d expected",
        what,
        status,
        busy,
        state,
        bsr_class,
        fault
        ));
    tb_util_pkg::check(
        h.chain.target_state == state, $sformatf(
        "%s: target TAP in %s, expected %s", what, h.chain.target_state.name(), state.name()));
  endtask

  task automatic expect_parked(input string what);
    expect_status(what, 1'b0, TapIdle, 1'b1, 1'b0);
  endtask

  task automatic expect_landed(input string what, input bit fault);
    expect_status(what, 1'b0, TapReset, 1'b0, fault);
  endtask

  task automatic expect_bypass_owed(input bit owed, input string what);
    logic [31:0] status;
    reg_read(RegStatus, status);
    tb_util_pkg::check(
        status[StatusBypassBit] == owed, $sformatf(
        "%s: STATUS[24] (bypass reset owed) %0d, expected %0d", what, status[StatusBypassBit], owed
        ));
  endtask

  task automatic expect_fault(input int unsigned cause, input op_e op, input string what);
    expect_reg(RegFault, 32'(1 << cause), {what, ": FAULT"});
    expect_reg(RegFaultOp, 32'(op), {what, ": FAULT_OP"});
  endtask

  task automatic clear_fault_and_irq();
    reg_write(RegFault, AllFaults);
    reg_write(RegIrqStatus, 32'h3);
    expect_reg(RegFault, 32'h0, "FAULT after clear");
  endtask

  // ---------------------------------------------------------------------------------------------
  // Board set-up.
  // ---------------------------------------------------------------------------------------------
  function automatic image_t random_image();
    image_t image;
    image = '0;
    for (int i = 0; i < BsrLen; i++) image[i] = 1'($urandom);
    return image;
  endfunction

  // Gate cells unsafe on purpose: the overlay must replace them in every BSR shift.
  function automatic image_t unsafe_gates(input image_t image);
    image_t result;
    result = image;
    for (int unsigned k = 0; k < GateCellCount; k++) result[GateCellFirst+k] = 1'b1;
    result[GateCtrlCell] = 1'b0;
    return result;
  endfunction

  task automatic load_window(input logic [11:0] base, input image_t image);
    for (int w = 0; w < (BsrLen + 31) / 32; w++) begin
      logic [31:0] word;
      word = '0;
      for (int b = 0; b < 32; b++) if (32 * w + b < BsrLen) word[b] = image[32*w+b];
      reg_write(base + 12'(4 * w), word);
    end
  endtask

  task automatic load_map();
    for (int w = 0; w < (BsrLen + 3) / 4; w++) begin
      logic [31:0] word;
      word = '0;
      for (int j = 0; j < 4; j++) begin
        if (4 * w + j < BsrLen) word[8*j+:8] = board_map_entry(4 * w + j);
      end
      reg_write(WinMap + 12'(4 * w), word);
    end
  endtask

  // The block's registers after PRESETn, the board's images, the flash on the TCK timer.
  task automatic load_board(input int unsigned tck_div);
    reg_write(RegTckDiv, 32'(tck_div));
    load_window(WinWimg, write_template);
    load_window(WinRimg, read_template);
    load_map();
  endtask

  task automatic setup_board(input int unsigned tck_div);
    write_template = board_template(1'b1, unsafe_gates(random_image()));
    read_template  = board_template(1'b0, random_image());
    h.reset_dut(int'(ResetCycles));
    expect_landed("after reset", 1'b0);
    strobe_hold_now = Cfg.strobe_hold_rst;
    load_board(tck_div);
    h.ref_routines.set_write_template(write_template[BsrLen-1:0]);
    h.ref_routines.set_read_template(read_template[BsrLen-1:0]);
    at_mid_cycle();
    h.use_tck_timer(1'b1);
    h.flash.hw_reset();
    h.flash.set_mode("normal");
    h.flash.set_erase_mode("normal");
    h.flash.set_program_ticks(int'(ProgramTicks));
    h.flash.set_erase_ticks(int'(EraseTicks));
    h.flash.erase();
    h.flash.clear_log();
    flash_expect.delete();
  endtask

  task automatic extest_enter();
    command(OpExtestEnter);
    wait_idle(OpTimeout);
    expect_parked("after EXTEST_ENTER");
  endtask

  // ---------------------------------------------------------------------------------------------
  // Flash scoreboard and the flash's write log.
  // ---------------------------------------------------------------------------------------------
  function automatic int unsigned sector_of(input int unsigned addr);
    return addr >> SectorLsb;
  endfunction

  function automatic void expect_programmed(input int unsigned addr, input logic [15:0] data);
    logic [15:0] previous;
    previous = flash_expect.exists(addr) ? flash_expect[addr] : 16'hFFFF;
    flash_expect[addr] = previous & data;
  endfunction

  function automatic void expect_sector_erased(input int unsigned addr);
    int unsigned keys[$];
    foreach (flash_expect[a]) if (sector_of(a) == sector_of(addr)) keys.push_back(a);
    foreach (keys[k]) flash_expect.delete(keys[k]);
  endfunction

  // Words placed by the back door, recorded in the scoreboard: some in the given sector (its
  // first and last word among them), some in the sectors beside it.
  task automatic preload_around(input int unsigned sector);
    for (int s = -1; s <= 1; s++) begin
      int unsigned base;
      if (int'(sector) + s < 0 || int'(sector) + s >= (1 << (22 - SectorLsb))) continue;
      base = 32'(int'(sector) + s) << SectorLsb;
      for (int k = 0; k < 8; k++) begin
        int unsigned addr;
        logic [15:0] word;
        addr = (k == 0) ?
            base : ((k == 1) ? base + SectorWords - 1 : base + $urandom_range(1, SectorWords - 2));
        word = 16'($urandom) & 16'h7FFE;
        h.flash.preload(22'(addr), word);
        flash_expect[addr] = word;
      end
    end
  endtask

  // Every scoreboard word, and random words of the erased sectors, against the flash.
  function automatic void check_flash(input string what);
    int unsigned mismatches;
    mismatches = 0;
    foreach (flash_expect[addr]) begin
      logic [15:0] actual;
      actual = 16'(h.flash.mem_read(22'(addr)));
      if (actual !== flash_expect[addr]) begin
        mismatches++;
        if (mismatches <= 8) begin
          $display("%s: flash word 0x%06h holds 0x%04h, expected 0x%04h", what, addr, actual,
                   flash_expect[addr]);
        end
      end
    end
    foreach (h.flash.mem[addr]) begin
      if (!flash_expect.exists(32'(addr)) && h.flash.mem[addr] !== 16'hFFFF) begin
        mismatches++;
        if (mismatches <= 8) begin
          $display("%s: flash word 0x%06h holds 0x%04h, not in the scoreboard", what, addr,
                   h.flash.mem[addr]);
        end
      end
    end
    tb_util_pkg::check(mismatches == 0, $sformatf(
                       "%s: %0d flash words differ from the scoreboard", what, mismatches));
  endfunction

  // The expected bus writes, appended to a list that is then compared with the flash's log.
  logic [21:0] exp_addr[$];
  logic [15:0] exp_data[$];

  function automatic void exp_clear();
    exp_addr.delete();
    exp_data.delete();
  endfunction

  function automatic void exp_write(input logic [31:0] addr, input logic [31:0] data);
    exp_addr.push_back(22'(addr));
    exp_data.push_back(16'(data));
  endfunction

  // Default unlock offsets and command bytes (specification section 7), BASE 0.
  function automatic void exp_unlock2();
    exp_write(Cfg.unlock_addr1_rst, Cfg.unlock_cmd1_rst);
    exp_write(Cfg.unlock_addr2_rst, Cfg.unlock_cmd2_rst);
  endfunction

  function automatic void exp_erase(input logic [31:0] addr, input bit chip);
    exp_unlock2();
    exp_write(Cfg.unlock_addr3_rst, Cfg.erase_setup_rst);
    exp_unlock2();
    if (chip) exp_write(Cfg.unlock_addr3_rst, Cfg.erase_chip_rst);
    else exp_write(addr, Cfg.erase_sector_rst);
  endfunction

  function automatic void exp_program_word(input logic [31:0] addr, input logic [15:0] data);
    exp_unlock2();
    exp_write(Cfg.unlock_addr3_rst, Cfg.unlock_cmd3_rst);
    exp_write(addr, data);
  endfunction

  function automatic void exp_bypass_reset();
    exp_write(Cfg.flash_base_rst, Cfg.bypass_reset1_rst);
    exp_write(Cfg.flash_base_rst, Cfg.bypass_reset2_rst);
  endfunction

  function automatic void check_log(input string what);
    int unsigned errors;
    int first;
    errors = 0;
    first  = -1;
    for (int k = 0; k < exp_addr.size() || k < h.flash.log_addr.size(); k++) begin
      if (k >= exp_addr.size() || k >= h.flash.log_addr.size() ||
          h.flash.log_addr[k] !== exp_addr[k] || h.flash.log_data[k] !== exp_data[k]) begin
        errors++;
        if (first < 0) first = k;
      end
    end
    if (first >= 0) begin
      $display("%s: flash write %0d: %s, expected %s", what, first,
               (first < h.flash.log_addr.size()) ? $sformatf
               ("0x%04h at 0x%06h", h.flash.log_data[first], h.flash.log_addr[first]) : "none",
               (first < exp_addr.size()) ? $sformatf("0x%04h at 0x%06h", exp_data[first],
                                                     exp_addr[first]) : "none");
    end
    tb_util_pkg::check(errors == 0, $sformatf(
                       "%s: %0d of %0d flash write cycles differ from the specification's sequence",
                       what,
                       errors,
                       exp_addr.size()
                       ));
  endfunction

  function automatic void check_flash_protocol(input string what);
    tb_util_pkg::check(h.flash.seq_errors == 0 && h.flash.short_we_pulses == 0, $sformatf(
                       "%s: flash %0d wrong sequences, %0d short WE# pulses",
                       what,
                       h.flash.seq_errors,
                       h.flash.short_we_pulses
                       ));
  endfunction

  function automatic logic [21:0] random_addr_in(input int unsigned sector);
    return 22'((sector << SectorLsb) + $urandom_range(32'h800, SectorWords - 1));
  endfunction

  // A sector away from the unlock addresses (sector 0) with both neighbours present.
  function automatic int unsigned random_sector();
    return $urandom_range(2, (1 << (22 - SectorLsb)) - 2);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Pin checks.
  // ---------------------------------------------------------------------------------------------
  // WE# pulse p falls after the scan of bus write p: edges first + (p + 1) * ScanEdges.
  function automatic void expect_we_after_scans(input int unsigned first, input int unsigned pulses,
                                                input string what);
    int unsigned errors;
    errors = 0;
    if (meter.we_fall_edge.size() != pulses) errors++;
    for (int unsigned p = 0; p < pulses && p < meter.we_fall_edge.size(); p++) begin
      if (meter.we_fall_edge[p] != first + (p + 1) * ScanEdges) errors++;
      if (p < meter.we_rise_cycle.size() &&
          meter.we_rise_cycle[p] - meter.we_fall_cycle[p] != Cfg.strobe_width_rst)
        errors++;
    end
    tb_util_pkg::check(errors == 0, $sformatf(
                       "%s: %0d WE# pulses, expected %0d, each after a scan of L + 5 edges",
                       what,
                       meter.we_fall_edge.size(),
                       pulses
                       ));
  endfunction

  // TMS of whole DR scans between two edges of the meter's record.
  function automatic void expect_scans_tms(input int unsigned first, input int unsigned last,
                                           input string what);
    int unsigned errors;
    errors = 0;
    if ((last - first) % ScanEdges != 0) errors++;
    for (int unsigned k = first; k < last && k < meter.rises; k++) begin
      int unsigned j;
      bit expected;
      j = (k - first) % ScanEdges;
      expected = (j == 0) || (j == ChainLen + 2) || (j == ChainLen + 3);
      if (meter.rise_tms[k] != expected) errors++;
    end
    tb_util_pkg::check(errors == 0, $sformatf(
                       "%s: edges %0d..%0d are not whole DR scans of L + 5 edges", what, first, last
                       ));
  endfunction

  // The DR_IMAGE landing from a fault or ABORT in the DR column under EXTEST: to Shift-DR without
  // Update-DR, the safe image with TMS high on its last bit, five TMS-high edges (section 5).
  function automatic void expect_landing_from(input int unsigned first, input string what);
    tap_state_e state;
    int unsigned errors;
    bit tms_expected[$];
    bit tdi_check[$];
    bit tdi_expected[$];
    state = TapIdle;
    for (int unsigned k = 0; k < first && k < meter.rises; k++) begin
      state = tap_next(state, meter.rise_tms[k]);
    end
    if (tap_in_dr_body(state)) begin
      while (state != TapShiftDr) begin
        bit tms;
        tms = (state == TapPauseDr);
        tms_expected.push_back(tms);
        tdi_check.push_back(1'b0);
        tdi_expected.push_back(1'b1);
        state = tap_next(state, tms);
      end
      for (int i = 0; i < ChainLen; i++) begin
        tms_expected.push_back(i == ChainLen - 1);
        tdi_check.push_back(1'b1);
        tdi_expected.push_back(SafeImage[i]);
      end
    end
    repeat (5) begin
      tms_expected.push_back(1'b1);
      tdi_check.push_back(1'b0);
      tdi_expected.push_back(1'b1);
    end
    tb_util_pkg::check(meter.rises == first + tms_expected.size(), $sformatf(
                       "%s: %0d edges after edge %0d, the landing from %s makes %0d",
                       what,
                       meter.rises - first,
                       first,
                       state.name(),
                       tms_expected.size()
                       ));
    errors = 0;
    foreach (tms_expected[k]) begin
      if (first + k < meter.rises) begin
        if (meter.rise_tms[first+k] != tms_expected[k]) errors++;
        if (tdi_check[k] && meter.rise_tdi[first+k] != tdi_expected[k]) errors++;
      end
    end
    tb_util_pkg::check(errors == 0, $sformatf(
                       "%s: %0d edges differ from the landing sequence", what, errors));
  endfunction

  // The DR_IMAGE landing's safe image and five TMS-high edges at the end of the record.
  function automatic void expect_safe_image_at_end(input string what);
    int unsigned first;
    int unsigned errors;
    errors = 0;
    if (meter.rises < ScanEdges) begin
      tb_util_pkg::check(1'b0, {what, ": too few edges for a safe-image landing"});
      return;
    end
    first = meter.rises - ChainLen - 5;
    for (int i = 0; i < ChainLen + 5; i++) begin
      if (meter.rise_tms[first+i] != (i >= ChainLen - 1)) errors++;
      if (i < ChainLen && meter.rise_tdi[first+i] != SafeImage[i]) errors++;
    end
    tb_util_pkg::check(errors == 0, $sformatf(
                       "%s: %0d edges differ from the DR_IMAGE landing's safe image", what, errors
                       ));
  endfunction

  function automatic void expect_latches_safe(input string what);
    logic [BsrLen-1:0] latch;
    latch = h.chain.update_latch_o;
    tb_util_pkg::check(
        (latch & MaskImage[BsrLen-1:0]) === (SafeImage[BsrLen-1:0] & MaskImage[BsrLen-1:0]),
        $sformatf("%s: masked cells of the update latches not safe", what));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Operations.
  // ---------------------------------------------------------------------------------------------
  // SECTOR_ERASE at addr or CHIP_ERASE; the scoreboard follows the specification.
  task automatic erase(input logic [21:0] addr, input bit chip);
    reg_write(RegFlashAddr, 32'(addr));
    command(chip ? OpChipErase : OpSectorErase);
    wait_idle(OpTimeout);
    if (chip) flash_expect.delete();
    else expect_sector_erased(addr);
  endtask

  task automatic program_word(input logic [21:0] addr, input logic [15:0] data);
    reg_write(RegFlashAddr, 32'(addr));
    reg_write(RegFlashWdata, 32'(data));
    command(OpProgramWord);
    wait_idle(OpTimeout);
    expect_programmed(addr, data);
  endtask

  // A block program: pushes while the engine runs; returns the FIFO entries it pushed. With
  // stop_after_pulses the caller takes over once that many WE# pulses were seen (no wait).
  task automatic run_block(input logic [21:0] start, input logic [7:0] bytes[],
                           input int unsigned stop_after_pulses, output logic [15:0] words[]);
    int unsigned count;
    int unsigned nwords;
    int unsigned pushed;
    longint unsigned start_cycle;
    logic [31:0] status;
    count  = bytes.size();
    nwords = (count + 1) / 2;
    words  = new[nwords];
    for (int unsigned w = 0; w < nwords; w++) begin
      if (2 * w + 1 < count) words[w] = {bytes[2*w+1], bytes[2*w]};
      else words[w] = {8'($urandom), bytes[2*w]};  // the upper byte is not used
    end
    reg_write(RegFlashAddr, 32'(start));
    reg_write(RegByteCount, count);
    pushed = 0;
    while (pushed < nwords && pushed < FifoDepth) begin
      reg_write(RegFifoPush, 32'(words[pushed]));
      pushed++;
    end
    command(OpProgramBlock);
    start_cycle = meter.cycle;
    forever begin
      h.apb_read_expect(RegStatus, status, 1'b0);
      if (!status[StBusy]) break;
      if (stop_after_pulses > 0 && meter.we_fall_edge.size() >= stop_after_pulses) break;
      if (pushed < nwords) begin
        int unsigned room;
        room = FifoDepth - int'(status[StFifoLsb+:8]);
        while (room > 0 && pushed < nwords) begin
          reg_write(RegFifoPush, 32'(words[pushed]));
          pushed++;
          room--;
        end
      end
      if (meter.cycle - start_cycle > BlockTimeout) begin
        tb_util_pkg::check(1'b0, "block program did not finish");
        break;
      end
    end
    if (stop_after_pulses == 0) expect_equal(pushed, nwords, "block program: words pushed");
  endtask

  function automatic logic [15:0] block_word(input logic [15:0] entry, input int unsigned w,
                                             input int unsigned count);
    return (2 * w + 1 < count) ? entry : {8'hFF, entry[7:0]};
  endfunction

  // A whole block, checked against the scoreboard and the specification's bus writes.
  task automatic block_and_check(input logic [21:0] start, input int unsigned count,
                                 input bit bypass, input string what);
    logic [7:0] bytes[];
    logic [15:0] words[];
    int unsigned nwords;
    int unsigned programmed_before;
    bytes = new[count];
    foreach (bytes[k]) bytes[k] = 8'($urandom);
    nwords = (count + 1) / 2;
    programmed_before = h.flash.programmed_words;
    h.flash.clear_log();
    exp_clear();
    meter.clear();
    run_block(start, bytes, 0, words);
    if (bypass) begin
      exp_unlock2();
      exp_write(Cfg.unlock_addr3_rst, Cfg.bypass_enter_rst);
    end
    for (int unsigned w = 0; w < nwords; w++) begin
      logic [15:0] word;
      word = block_word(words[w], w, count);
      expect_programmed(32'(start) + w, word);
      if (bypass) begin
        exp_write(32'(start) + w, Cfg.unlock_cmd3_rst);
        exp_write(32'(start) + w, word);
      end else begin
        exp_program_word(32'(start) + w, word);
      end
    end
    if (bypass) exp_bypass_reset();
    check_log(what);
    expect_equal(h.flash.programmed_words - programmed_before, nwords, {
                 what, ": flash words programmed"});
    expect_equal(meter.we_fall_edge.size(), exp_addr.size(), {what, ": WE# pulses"});
    expect_reg(RegCntWords, nwords, {what, ": CNT_WORDS"});
    expect_reg(RegCntWordTck, (bypass ? 2 : 4) * ScanEdges, {what, ": CNT_WORD_TCK"});
    expect_reg(RegFault, 32'h0, {what, ": FAULT"});
    expect_bypass_owed(1'b0, {what, ": after the block"});
    check_flash(what);
    tb_util_pkg::check(!h.flash.in_bypass, {what, ": the flash was left in unlock bypass"});
  endtask

  // ---------------------------------------------------------------------------------------------
  // Reference routines: every call runs in this one process (each is elaborated once).
  // ---------------------------------------------------------------------------------------------
  typedef enum int {
    RefSectorErase,
    RefChipErase,
    RefBypassBlock,
    RefProgramWordWrites  // PROGRAM_WORD's four i386_WriteCycle calls, no polling
  } ref_e;

  bit ref_request;
  ref_e ref_kind;
  logic [31:0] ref_addr;
  logic [7:0] ref_bytes[];
  logic [15:0] ref_word;
  bit ref_ok;

  initial begin : reference_process
    ref_request = 1'b0;
    forever begin
      wait (ref_request);
      unique case (ref_kind)
        RefSectorErase: h.ref_routines.FLASH_AMD_Erase(Cfg.flash_base_rst, ref_addr, 1'b0, ref_ok);
        RefChipErase: h.ref_routines.FLASH_AMD_Erase(Cfg.flash_base_rst, ref_addr, 1'b1, ref_ok);
        RefProgramWordWrites: begin
          h.ref_routines.i386_WriteCycle(Cfg.unlock_addr1_rst, Cfg.unlock_cmd1_rst);
          h.ref_routines.i386_WriteCycle(Cfg.unlock_addr2_rst, Cfg.unlock_cmd2_rst);
          h.ref_routines.i386_WriteCycle(Cfg.unlock_addr3_rst, Cfg.unlock_cmd3_rst);
          h.ref_routines.i386_WriteCycle(ref_addr, 32'(ref_word));
          ref_ok = 1'b1;
        end
        default:
        h.ref_routines.FLASH_AMD_ProgramBlockBypass(Cfg.flash_base_rst, ref_addr, ref_bytes,
                                                    ref_bytes.size(), ref_ok);
      endcase
      ref_request = 1'b0;
    end
  end

  task automatic run_reference(input ref_e kind);
    ref_kind = kind;
    ref_request = 1'b1;
    wait (!ref_request);
  endtask

  // The reference routines' port copy starts from the levels the hand-over left.
  task automatic sync_reference();
    logic [31:0] legacy;
    reg_read(RegLegacy, legacy);
    h.ref_routines.gLptData = legacy[7:0];
    h.ref_routines.gLptCtrl = legacy[23:16];
  endtask

  // One engine run of the subject (the FIFO filled first for a block).
  task automatic run_engine(input ref_e kind);
    reg_write(RegFlashAddr, ref_addr);
    if (kind == RefBypassBlock) begin
      reg_write(RegByteCount, ref_bytes.size());
      for (int w = 0; w < (ref_bytes.size() + 1) / 2; w++) begin
        reg_write(RegFifoPush, {
                  16'h0, (2 * w + 1 < ref_bytes.size()) ? ref_bytes[2*w+1] : 8'h00, ref_bytes[2*w]
                  });
      end
      command(OpProgramBlock);
    end else begin
      command(kind == RefChipErase ? OpChipErase : OpSectorErase);
    end
    wait_idle(OpTimeout);
  endtask

  // A warm-up engine run (both recorded runs start from the same board and flash state), then
  // the engine and the reference routine recorded and compared edge by edge.
  task automatic compare_with_reference(input ref_e kind, input string what);
    logic toggle_at_start;
    int unsigned short_before;
    run_engine(kind);
    sync_reference();
    toggle_at_start = h.flash.toggle_bit;
    meter.clear();
    h.rec.start();
    run_engine(kind);
    h.rec.stop();
    h.rec.get(engine_trace);
    check_flash_protocol({what, ", engine runs"});
    short_before  = h.flash.short_we_pulses;
    meter.enabled = 1'b0;
    sync_reference();
    h.flash.toggle_bit = toggle_at_start;
    h.rec.start();
    run_reference(kind);
    repeat (LegacyPinLatency + 2) @(posedge h.dut.pclk_i);
    h.rec.stop();
    meter.enabled = 1'b1;
    h.rec.get(reference_trace);
    h.rec.compare(reference_trace, engine_trace, what);
    // The post's JTAG_Strobe_WE makes WE# as short as two port writes: counted, not an error.
    $display("%s: reference run made %0d WE# pulses shorter than the flash's minimum", what,
             h.flash.short_we_pulses - short_before);
    tb_util_pkg::check(h.flash.seq_errors == 0, {what, ": wrong sequences in the reference run"});
    tb_util_pkg::check(ref_ok, {what, ": the reference routine reported an error"});
    tb_util_pkg::check(engine_trace.edges.size() > 0, {what, ": the engine made no edge"});
  endtask

  // ---------------------------------------------------------------------------------------------
  // Tests: erase.
  // ---------------------------------------------------------------------------------------------
  // One erase with every check of a good run: bus writes, pins, counter, scoreboard.
  task automatic erase_and_check(input logic [21:0] addr, input bit chip, input string what);
    int unsigned erases_before;
    int unsigned erase_time;
    logic [31:0] poll;
    logic [31:0] word_counters[4];
    erases_before = chip ? h.flash.chip_erases : h.flash.sector_erases;
    read_word_counters(word_counters);
    h.flash.clear_log();
    exp_clear();
    exp_erase(32'(addr), chip);
    meter.clear();
    erase(addr, chip);
    check_log(what);
    expect_equal((chip ? h.flash.chip_erases : h.flash.sector_erases) - erases_before, 1, {
                 what, ": erases completed by the flash"});
    expect_we_after_scans(0, 6, what);
    // Polling: whole read scans after the sixth strobe, as many as the erase time needs.
    expect_scans_tms(0, meter.rises, what);
    // The address scan, the status scans until the erase time has passed, the verify read.
    erase_time = h.flash.erase_ticks;
    tb_util_pkg::check(
        meter.rises >= EraseEdges + (erase_time / ScanEdges + 2) * ScanEdges &&
                           meter.rises <= EraseEdges + (erase_time / ScanEdges + 4) * ScanEdges,
        $sformatf(
        "%s: %0d polling edges for an erase of %0d edges",
        what,
        meter.rises - EraseEdges,
        erase_time
        ));
    reg_read(RegCntErasePollTck, poll);
    expect_equal(poll, meter.rises - EraseEdges, {what, ": CNT_ERASE_POLL against the pins"});
    expect_word_counters(word_counters, {what, ": the word counters"});
    expect_reg(RegFault, 32'h0, {what, ": FAULT"});
    expect_parked({"after ", what});
    check_flash(what);
  endtask

  // CNT_WORD_TCK, CNT_WORD_PCLK, CNT_POLL_TCK, CNT_WORDS: erases change none of them.
  task automatic read_word_counters(output logic [31:0] values[4]);
    reg_read(RegCntWordTck, values[0]);
    reg_read(RegCntWordPclk, values[1]);
    reg_read(RegCntPollTck, values[2]);
    reg_read(RegCntWords, values[3]);
  endtask

  task automatic expect_word_counters(input logic [31:0] previous[4], input string what);
    logic [31:0] current[4];
    read_word_counters(current);
    tb_util_pkg::check(current == previous, $sformatf(
                       "%s changed: %0d %0d %0d %0d, previously %0d %0d %0d %0d",
                       what,
                       current[0],
                       current[1],
                       current[2],
                       current[3],
                       previous[0],
                       previous[1],
                       previous[2],
                       previous[3]
                       ));
  endtask

  task automatic test_sector_erase();
    int unsigned sector;
    logic [21:0] addr;
    logic [15:0] data;
    logic [31:0] rdata;
    logic [31:0] erase_poll;
    setup_board(TckDivLean);
    extest_enter();
    reg_write(RegIrqEn, 32'(1 << IrqDone));
    sector = random_sector();
    preload_around(sector);
    check_flash("before the sector erase");
    addr = random_addr_in(sector);
    erase_and_check(addr, 1'b0, "SECTOR_ERASE");
    tb_util_pkg::check(h.dut.irq_o == 1'b1, "SECTOR_ERASE: done IRQ not raised");
    expect_reg(RegIrqStatus, 32'(1 << IrqDone), "SECTOR_ERASE: IRQ_STATUS");
    reg_write(RegIrqStatus, 32'h3);
    expect_reg(RegCmd, 32'(OpSectorErase), "SECTOR_ERASE: CMD reads the last operation");
    // Program into the erased sector and read back through the engine; programming leaves
    // CNT_ERASE_POLL alone.
    reg_read(RegCntErasePollTck, erase_poll);
    for (int k = 0; k < 3; k++) begin
      addr = random_addr_in(sector);
      data = 16'($urandom);
      program_word(addr, data);
      reg_write(RegFlashAddr, 32'(addr));
      command(OpBusRead);
      wait_idle(OpTimeout);
      reg_read(RegFlashRdata, rdata);
      expect_equal(rdata, flash_expect[addr], "read back after erase and program");
    end
    expect_reg(RegCntErasePollTck, erase_poll, "CNT_ERASE_POLL after programming");
    // An erase at the first word of the next sector leaves this one.
    erase_and_check(22'((sector + 1) << SectorLsb), 1'b0, "SECTOR_ERASE of the next sector");
    check_flash_protocol("sector erase");
    h.finish(test_name);
  endtask

  task automatic test_chip_erase();
    logic [31:0] status;
    setup_board(TckDivLean);
    extest_enter();
    preload_around(random_sector());
    preload_around(1);
    // FLASH_ADDR plays no part in a chip erase: polling is at BASE.
    erase_and_check(22'($urandom), 1'b1, "CHIP_ERASE");
    tb_util_pkg::check(h.flash.mem.num() == 0, "CHIP_ERASE: the flash holds programmed words");
    reg_read(RegStatus, status);
    expect_equal(status[StOpLsb+:4], OpChipErase, "STATUS operation after CHIP_ERASE");
    program_word(random_addr_in(5), 16'($urandom));
    check_flash("program after CHIP_ERASE");
    check_flash_protocol("chip erase");
    h.finish(test_name);
  endtask

  // An erase that faults: the cause, FAULT_OP, the landing from the edge FAULT_TCK names, IRQ,
  // the pins back with legacy; the polling edges before the fault are returned.
  task automatic erase_fault_run(input string mode, input bit chip, input logic [31:0] limit,
                                 input int unsigned cause, output int unsigned poll_edges);
    logic [21:0] addr;
    logic [31:0] fault_tck;
    logic [31:0] legacy;
    string what;
    what = $sformatf("%s %s", chip ? "CHIP_ERASE" : "SECTOR_ERASE", mode);
    reg_write(RegIrqStatus, 32'h3);
    reg_write(RegIrqEn, 32'(1 << IrqFault));
    reg_write(RegErasePollMax, limit);
    h.flash.set_erase_mode(mode);
    addr = random_addr_in(random_sector());
    reg_write(RegFlashAddr, 32'(addr));
    meter.clear();
    command(chip ? OpChipErase : OpSectorErase);
    wait_idle(OpTimeout);
    expect_landed({"after ", what}, 1'b1);
    expect_fault(cause, chip ? OpChipErase : OpSectorErase, what);
    expect_we_after_scans(0, 6, what);
    reg_read(RegFaultTck, fault_tck);
    tb_util_pkg::check(fault_tck > EraseEdges && fault_tck <= meter.rises, $sformatf(
                       "%s: FAULT_TCK %0d outside the erase polling", what, fault_tck));
    expect_landing_from(fault_tck, {what, ": landing"});
    expect_latches_safe(what);
    poll_edges = (fault_tck > EraseEdges) ? fault_tck - EraseEdges : 0;
    tb_util_pkg::check(h.dut.irq_o == 1'b1, {what, ": fault IRQ not raised"});
    expect_reg(RegIrqStatus, 32'(1 << IrqFault), {what, ": IRQ_STATUS"});
    expect_reg(RegCntErasePollTck, 32'h0, {what, ": CNT_ERASE_POLL after a fault"});
    reg_read(RegLegacy, legacy);
    tb_util_pkg::check(
        legacy[LegacyOeBit] && !legacy[LegacyTckBit] && h.dut.jtag_oe_o && !h.dut.tck_o, {
        what, ": pins not handed back to legacy"});
  endtask

  // The fault in read scan n of the polling (0 is the scan that drives the address).
  function automatic void expect_fault_in_scan(input int unsigned poll_edges,
                                               input int unsigned scan, input string what);
    tb_util_pkg::check(
        poll_edges > scan * ScanEdges && poll_edges <= (scan + 1) * ScanEdges, $sformatf(
        "%s: fault after %0d polling edges, expected in read scan %0d", what, poll_edges, scan));
  endfunction

  // After an erase fault: clear it, reset the part, and an erase works again.
  task automatic recover_and_erase(input string what);
    clear_fault_and_irq();
    tb_util_pkg::check(h.dut.irq_o == 1'b0, {what, ": irq_o after the clear"});
    h.flash.hw_reset();
    h.flash.set_erase_mode("normal");
    h.flash.clear_log();
    reg_write(RegErasePollMax, Cfg.erase_poll_max_rst);
    extest_enter();
    erase_and_check(random_addr_in(random_sector()), 1'b0, {what, ", then a good erase"});
  endtask

  task automatic test_erase_poll_timeout();
    localparam int unsigned Limit = 1500;
    int unsigned poll_edges;
    setup_board(TckDivLean);
    extest_enter();
    for (int chip = 0; chip < 2; chip++) begin
      erase_fault_run("never_complete", chip[0], Limit, FaultErasePollTimeout, poll_edges);
      // Stops at the first status scan that ends at or after ERASE_POLL_MAX edges.
      expect_fault_in_scan(poll_edges, (Limit + ScanEdges - 1) / ScanEdges - 1, "erase timeout");
      recover_and_erase("erase poll timeout");
    end
    check_flash_protocol("erase poll timeout");
    h.finish(test_name);
  endtask

  task automatic test_erase_dq5();
    int unsigned poll_edges;
    setup_board(TckDivLean);
    extest_enter();
    h.flash.set_erase_ticks(300);
    erase_fault_run("fail_dq5", 1'b0, Cfg.erase_poll_max_rst, FaultFlash, poll_edges);
    // The first status scan after the erase time shows DQ5, the next confirms: a flash error.
    tb_util_pkg::check(poll_edges > 3 * ScanEdges && poll_edges <= 5 * ScanEdges, $sformatf(
                       "erase DQ5: fault after %0d polling edges", poll_edges));
    check_flash("after the failed erase (nothing erased)");
    recover_and_erase("erase DQ5");
    // The verify read: the erase leaves a word with bit 0 low at the command's address.
    erase_fault_run("corrupt", 1'b0, Cfg.erase_poll_max_rst, FaultFlash, poll_edges);
    h.flash.erase();  // the scoreboard starts again
    flash_expect.delete();
    recover_and_erase("erase verify");
    check_flash_protocol("erase DQ5 and verify");
    h.finish(test_name);
  endtask

  task automatic test_abort_erase();
    logic [21:0] addr;
    setup_board(TckDivLean);
    extest_enter();
    reg_write(RegIrqEn, 32'(1 << IrqDone));
    h.flash.set_erase_ticks(50_000);
    preload_around(7);
    addr = random_addr_in(7);
    reg_write(RegFlashAddr, 32'(addr));
    meter.clear();
    command(OpSectorErase);
    while (meter.rises < EraseEdges + 3 * ScanEdges + ChainLen / 2) @(posedge h.dut.pclk_i);
    command(OpAbort);
    wait_idle(OpTimeout);
    expect_landed("after ABORT in erase polling", 1'b0);
    expect_reg(RegFault, 32'h0, "ABORT in erase polling: FAULT");
    expect_reg(RegIrqStatus, 32'(1 << IrqDone), "ABORT in erase polling: IRQ_STATUS");
    tb_util_pkg::check(h.dut.irq_o == 1'b1, "ABORT in erase polling: done IRQ");
    expect_we_after_scans(0, 6, "ABORT in erase polling");
    tb_util_pkg::check(
        meter.rises > EraseEdges + 3 * ScanEdges + ChainLen / 2 &&
                           meter.rises < EraseEdges + 4 * ScanEdges + ScanEdges,
        "ABORT in erase polling: the scan went on after ABORT");
    expect_safe_image_at_end("ABORT in erase polling");
    expect_latches_safe("ABORT in erase polling");
    tb_util_pkg::check(h.flash.is_erasing(), "ABORT in erase polling: the flash stopped erasing");
    // The erase goes on in the part; software waits for it (a hardware reset here), then again.
    h.flash.hw_reset();
    reg_write(RegIrqStatus, 32'h3);
    h.flash.set_erase_ticks(int'(EraseTicks));
    extest_enter();
    erase_and_check(addr, 1'b0, "SECTOR_ERASE after ABORT");
    check_flash_protocol("abort in erase");
    h.finish(test_name);
  endtask

  task automatic test_trace_erase(input bit chip);
    setup_board(TckDivLean);
    extest_enter();
    ref_addr = 32'(random_addr_in(random_sector()));
    compare_with_reference(chip ? RefChipErase : RefSectorErase,
                           chip ? "CHIP_ERASE trace" : "SECTOR_ERASE trace");
    expect_we_after_scans(0, 6, "erase trace, engine run");
    expect_equal(h.ref_routines.poll_status, 0, "reference erase polling outcome");
    h.finish(test_name);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Tests: unlock bypass.
  // ---------------------------------------------------------------------------------------------
  task automatic test_bypass_block();
    int unsigned lengths[] = '{1, 3, 255};
    logic [21:0] addr;
    logic [15:0] data;
    setup_board(TckDivLean);
    extest_enter();
    reg_write(RegPollCtrl, 32'(1 << PollCtrlEnBit | 1 << PollCtrlBypassBit));
    expect_reg(RegPollCtrl, 32'h3, "POLL_CTRL with bypass");
    foreach (lengths[n]) begin
      block_and_check({4'(n + 1), 18'($urandom_range(32'h3_0000, 32'h1000))}, lengths[n], 1'b1,
                      $sformatf("bypass block of %0d bytes", lengths[n]));
    end
    tb_util_pkg::check(h.flash.bypass_entries == 3 && h.flash.bypass_exits == 3, $sformatf(
                       "bypass blocks: %0d entries, %0d exits of the flash's bypass",
                       h.flash.bypass_entries,
                       h.flash.bypass_exits
                       ));
    // PROGRAM_WORD never uses the bypass.
    h.flash.clear_log();
    exp_clear();
    addr = random_addr_in(9);
    data = 16'($urandom);
    exp_program_word(32'(addr), data);
    program_word(addr, data);
    check_log("PROGRAM_WORD with POLL_CTRL.bypass set");
    // The same block without the bypass.
    reg_write(RegPollCtrl, 32'(1 << PollCtrlEnBit));
    block_and_check(random_addr_in(10), 5, 1'b0, "normal block of 5 bytes");
    check_flash_protocol("bypass blocks");
    expect_parked("after the bypass blocks");
    h.finish(test_name);
  endtask

  // The per-word figure in unlock bypass at TCK_DIV 20, from the pins and the counters.
  task automatic test_bypass_word_target();
    localparam int unsigned Words = 4;
    logic [7:0] bytes[];
    logic [15:0] words[];
    logic [31:0] counter;
    int unsigned worst_edges;
    longint unsigned worst_cycles;
    int unsigned edges;
    longint unsigned cycles;
    int unsigned first;
    logic [21:0] start;
    real periods;
    setup_board(TckDivFigure);
    extest_enter();
    reg_write(RegPollCtrl, 32'(1 << PollCtrlEnBit | 1 << PollCtrlBypassBit));
    for (int pass = 0; pass < 2; pass++) begin
      bit bypass;
      int unsigned per_word;
      int unsigned lead;
      bypass = (pass == 0);
      if (!bypass) reg_write(RegPollCtrl, 32'(1 << PollCtrlEnBit));
      per_word = bypass ? 2 : 4;
      lead = bypass ? 3 : 0;
      bytes = new[2 * Words];
      foreach (bytes[k]) bytes[k] = 8'($urandom);
      start = random_addr_in(11 + pass);
      meter.clear();
      run_block(start, bytes, 0, words);
      foreach (words[w]) expect_programmed(32'(start) + w, words[w]);
      check_flash("per-word figure block");
      expect_equal(meter.we_fall_edge.size(), lead + per_word * Words + (bypass ? 2 : 0), $sformatf(
                   "%s block: WE# pulses", bypass ? "bypass" : "normal"));
      worst_edges  = 0;
      worst_cycles = 0;
      for (int unsigned w = 0; w < Words; w++) begin
        int unsigned p_first;
        int unsigned p_last;
        p_first = lead + per_word * w;
        p_last  = p_first + per_word - 1;
        if (p_last >= meter.we_rise_cycle.size() || meter.we_fall_edge[p_first] < ScanEdges) begin
          tb_util_pkg::check(1'b0, "per-word figure: WE# pulses missing");
          break;
        end
        first  = meter.we_fall_edge[p_first] - ScanEdges;
        edges  = meter.we_fall_edge[p_last] - first;
        cycles = meter.we_rise_cycle[p_last] - meter.rise_cycle[first];
        if (edges > worst_edges) worst_edges = edges;
        if (cycles > worst_cycles) worst_cycles = cycles;
        expect_scans_tms(first, first + edges, $sformatf("word %0d", w));
      end
      periods = real'(worst_cycles) / real'(2 * TckDivFigure);
      reg_read(RegCntWordTck, counter);
      expect_equal(counter, edges, "CNT_WORD_TCK against the pins (last word)");
      expect_equal(edges, per_word * ScanEdges, "per-word edges against the specification");
      reg_read(RegCntWordPclk, counter);
      expect_equal(counter, cycles, "CNT_WORD_PCLK against the pins (last word)");
      expect_reg(RegCntWords, Words, "CNT_WORDS");
      if (bypass) begin
        int unsigned p_exit;
        $display("bypass word: %0d edges, %0.1f TCK periods", worst_edges, periods);
        $display("bypass word counters: CNT_WORD_TCK %0d, CNT_WORD_PCLK %0d (%0.1f TCK periods)",
                 edges, counter, real'(counter) / real'(2 * TckDivFigure));
        tb_util_pkg::check(worst_edges <= BypassTargetTck, $sformatf(
                           "bypass word: %0d edges above %0d", worst_edges, BypassTargetTck));
        tb_util_pkg::check(worst_cycles <= longint'(BypassTargetTck * 2 * TckDivFigure), $sformatf(
                           "bypass word: %0.1f TCK periods above %0d", periods, BypassTargetTck));
        tb_util_pkg::check(
            counter <= BypassTargetTck * 2 * TckDivFigure, $sformatf(
            "bypass word: CNT_WORD_PCLK %0d above %0d TCK periods", counter, BypassTargetTck));
        // The last word's polling: from its data strobe to the bypass reset's first scan.
        p_exit = lead + per_word * Words;
        if (p_exit < meter.we_fall_edge.size()) begin
          expect_reg(RegCntPollTck,
                     meter.we_fall_edge[p_exit] - ScanEdges - meter.we_fall_edge[p_exit-1],
                     "CNT_POLL_TCK against the pins, bypass");
        end
      end else begin
        $display("normal word (reference): %0d edges, %0.1f TCK periods", worst_edges, periods);
        expect_reg(RegCntPollTck, meter.rises - meter.we_fall_edge[meter.we_fall_edge.size()-1],
                   "CNT_POLL_TCK against the pins, normal");
      end
    end
    h.flash.erase();
    flash_expect.delete();
    check_flash_protocol("per-word figure");
    h.finish(test_name);
  endtask

  task automatic test_trace_bypass_block();
    setup_board(TckDivLean);
    extest_enter();
    reg_write(RegPollCtrl, 32'(1 << PollCtrlEnBit | 1 << PollCtrlBypassBit));
    ref_addr  = 32'(random_addr_in(random_sector()));
    ref_bytes = new[3];
    foreach (ref_bytes[k]) ref_bytes[k] = 8'($urandom);
    compare_with_reference(RefBypassBlock, "bypass block trace");
    expect_equal(meter.we_fall_edge.size(), 3 + 2 * 2 + 2, "bypass block trace: WE# pulses");
    h.finish(test_name);
  endtask

  // A fault (poll timeout) and an ABORT in the middle of a bypass block: the flash stays in the
  // bypass, STATUS[24] says so, and the next operation starts with the two reset writes.
  task automatic test_bypass_fault_recovery();
    localparam int unsigned Words = 6;
    localparam int unsigned LongProgram = 300_000;  // PCLK cycles, above POLL_MAX edges
    localparam int unsigned ShortProgram = 1_000;
    logic [ 7:0] bytes  [];
    logic [15:0] words  [];
    logic [21:0] start;
    logic [21:0] addr;
    logic [15:0] data;
    logic [31:0] status;
    setup_board(TckDivLean);
    extest_enter();
    at_mid_cycle();
    h.use_tck_timer(1'b0);
    h.flash.set_program_ticks(int'(ShortProgram));
    reg_write(RegPollCtrl, 32'(1 << PollCtrlEnBit | 1 << PollCtrlBypassBit));
    reg_write(RegPollMax, 32'd2000);
    reg_write(RegIrqEn, 32'h3);
    expect_bypass_owed(1'b0, "before the bypass block");
    bytes = new[2 * Words];
    foreach (bytes[k]) bytes[k] = 8'($urandom);
    start = random_addr_in(20);
    meter.clear();
    h.flash.clear_log();
    // Stop pushing once the third word's A0 strobe has fallen; then make that word slow.
    run_block(start, bytes, 3 + 2 * 2 + 1, words);
    reg_read(RegStatus, status);
    tb_util_pkg::check(
        status[StBusy] && status[StatusBypassBit], $sformatf(
        "in the bypass block: STATUS 0x%08h, expected busy with the reset owed", status));
    h.flash.set_program_ticks(int'(LongProgram));
    wait_idle(OpTimeout * 4);
    expect_fault(FaultPollTimeout, OpProgramBlock, "poll timeout in the bypass block");
    expect_landed("after the fault in the bypass block", 1'b1);
    expect_bypass_owed(1'b1, "after the fault in the bypass block");
    for (int unsigned w = 0; w < 3; w++) expect_programmed(32'(start) + w, words[w]);
    tb_util_pkg::check(h.flash.in_bypass, "the flash left the bypass by itself");
    // The part finishes the slow word on its own and stays in the bypass.
    wait_pclk(LongProgram + 1000);
    tb_util_pkg::check(!h.flash.is_busy() && h.flash.in_bypass, "flash not idle in the bypass");
    check_flash("bypass block up to the fault");
    clear_fault_and_irq();
    expect_bypass_owed(1'b1, "after the fault is cleared");
    h.flash.set_program_ticks(int'(ShortProgram));
    extest_enter();
    expect_bypass_owed(1'b1, "after EXTEST_ENTER");
    // PROGRAM_WORD: the two reset writes first, then the four cycles.
    h.flash.clear_log();
    exp_clear();
    exp_bypass_reset();
    addr = random_addr_in(21);
    data = 16'($urandom);
    exp_program_word(32'(addr), data);
    meter.clear();
    program_word(addr, data);
    check_log("PROGRAM_WORD with the bypass reset owed");
    expect_we_after_scans(0, 6, "PROGRAM_WORD with the bypass reset owed");
    expect_reg(RegFault, 32'h0, "PROGRAM_WORD after the bypass fault: FAULT");
    expect_bypass_owed(1'b0, "after the owed reset");
    tb_util_pkg::check(!h.flash.in_bypass, "the owed reset did not leave the flash's bypass");
    check_flash("PROGRAM_WORD after the bypass fault");
    expect_reg(RegCntWords, 32'd1, "CNT_WORDS after PROGRAM_WORD");
    // The next word: no reset owed any more.
    h.flash.clear_log();
    exp_clear();
    addr = random_addr_in(21);
    exp_program_word(32'(addr), 16'h0F0F);
    program_word(addr, 16'h0F0F);
    check_log("PROGRAM_WORD with no reset owed");

    // ABORT in a bypass block, then a SECTOR_ERASE owes the reset.
    reg_write(RegIrqStatus, 32'h3);
    start = random_addr_in(22);
    meter.clear();
    run_block(start, bytes, 3 + 2 * 1 + 2, words);
    command(OpAbort);
    wait_idle(OpTimeout);
    expect_landed("after ABORT in the bypass block", 1'b0);
    expect_bypass_owed(1'b1, "after ABORT in the bypass block");
    wait_pclk(4 * ShortProgram);
    // Words the flash took before the ABORT: an 0xA0 cycle and the word at the same address.
    for (int unsigned k = 0; k < h.flash.log_addr.size(); k++) begin
      if (h.flash.log_data[k] != 16'(Cfg.unlock_cmd3_rst) && k > 0 &&
          h.flash.log_data[k-1] == 16'(Cfg.unlock_cmd3_rst) &&
          h.flash.log_addr[k] == h.flash.log_addr[k-1]) begin
        expect_programmed(32'(h.flash.log_addr[k]), h.flash.log_data[k]);
      end
    end
    tb_util_pkg::check(h.flash.in_bypass, "the flash left the bypass after ABORT");
    extest_enter();
    h.flash.clear_log();
    exp_clear();
    exp_bypass_reset();
    addr = random_addr_in(23);
    exp_erase(32'(addr), 1'b0);
    erase(addr, 1'b0);
    check_log("SECTOR_ERASE with the bypass reset owed");
    expect_bypass_owed(1'b0, "after the erase's owed reset");

    // ABORT in a bypass block again, then a bypass PROGRAM_BLOCK: the reset, then its entry.
    reg_write(RegIrqStatus, 32'h3);
    start = random_addr_in(26);
    h.flash.clear_log();
    meter.clear();
    run_block(start, bytes, 3 + 2 * 1 + 2, words);
    command(OpAbort);
    wait_idle(OpTimeout);
    expect_bypass_owed(1'b1, "after the second ABORT in a bypass block");
    wait_pclk(4 * ShortProgram);
    for (int unsigned k = 1; k < h.flash.log_addr.size(); k++) begin
      if (h.flash.log_data[k] != 16'(Cfg.unlock_cmd3_rst) &&
          h.flash.log_data[k-1] == 16'(Cfg.unlock_cmd3_rst) &&
          h.flash.log_addr[k] == h.flash.log_addr[k-1]) begin
        expect_programmed(32'(h.flash.log_addr[k]), h.flash.log_data[k]);
      end
    end
    extest_enter();
    exp_clear();
    exp_bypass_reset();
    start = random_addr_in(27);
    bytes = new[3];
    foreach (bytes[k]) bytes[k] = 8'($urandom);
    h.flash.clear_log();
    run_block(start, bytes, 0, words);
    exp_unlock2();
    exp_write(Cfg.unlock_addr3_rst, Cfg.bypass_enter_rst);
    for (int unsigned w = 0; w < 2; w++) begin
      logic [15:0] word;
      word = block_word(words[w], w, 3);
      expect_programmed(32'(start) + w, word);
      exp_write(32'(start) + w, Cfg.unlock_cmd3_rst);
      exp_write(32'(start) + w, word);
    end
    exp_bypass_reset();
    check_log("bypass PROGRAM_BLOCK with the bypass reset owed");
    expect_reg(RegCntWords, 32'd2, "bypass PROGRAM_BLOCK with the reset owed: CNT_WORDS");
    expect_bypass_owed(1'b0, "after the bypass block with the reset owed");
    check_flash("after ABORT in the bypass block and the erase");
    check_flash_protocol("bypass fault recovery");
    h.finish(test_name);
  endtask

  // ABORT between a bypass word's 0xA0 cycle and its data cycle: inside the word command's window
  // (specification, "Scan engine", 6.3, "The word command is not split by ABORT"), so the engine
  // completes the data write, makes no polling and lands; the flash programs the word and stays
  // in the bypass, and the owed reset of the next operation leaves it.
  task automatic test_bypass_abort_after_a0();
    logic [7:0] bytes[];
    logic [15:0] words[];
    logic [21:0] start;
    logic [21:0] addr;
    logic [15:0] data;
    int unsigned data_end;
    setup_board(TckDivLean);
    extest_enter();
    reg_write(RegPollCtrl, 32'h3);
    bytes = new[8];
    foreach (bytes[k]) bytes[k] = 8'($urandom);
    start = random_addr_in(24);
    meter.clear();
    h.flash.clear_log();
    exp_clear();
    // Word 1's 0xA0 strobe is pulse 5: ABORT once it has ended, before the data cycle.
    run_block(start, bytes, 3 + 2 + 1, words);
    while (meter.we_rise_cycle.size() < 3 + 2 + 1) @(posedge h.dut.pclk_i);
    command(OpAbort);
    wait_idle(OpTimeout);
    expect_landed("after ABORT between 0xA0 and the word", 1'b0);
    expect_reg(RegFault, 32'h0, "ABORT between 0xA0 and the word: FAULT");
    expect_equal(meter.we_fall_edge.size(), 3 + 2 + 2, "ABORT after 0xA0: WE# pulses");
    expect_bypass_owed(1'b1, "after ABORT between 0xA0 and the word");
    // The data write right after the 0xA0 write, whole; then the landing, no polling.
    if (meter.we_fall_edge.size() == 3 + 2 + 2 && meter.we_rise_cycle.size() == 3 + 2 + 2) begin
      data_end = meter.we_fall_edge[6];
      expect_equal(data_end - meter.we_fall_edge[5], ScanEdges,
                   "ABORT after 0xA0: data write edges");
      expect_equal(scan_prefix_errors(data_end), 0, "ABORT after 0xA0: engine edges as DR scans");
      expect_equal(landing_mismatch(data_end), 0, "ABORT after 0xA0: the landing after the word");
      expect_land_start_after(data_end, meter.we_rise_cycle[6], "ABORT after 0xA0");
    end
    exp_unlock2();
    exp_write(Cfg.unlock_addr3_rst, Cfg.bypass_enter_rst);
    for (int unsigned w = 0; w < 2; w++) begin
      exp_write(32'(start) + w, Cfg.unlock_cmd3_rst);
      exp_write(32'(start) + w, words[w]);
    end
    check_log("ABORT between 0xA0 and the word");
    tb_util_pkg::check(h.flash.in_bypass, "ABORT between 0xA0 and the word: flash not in bypass");
    expect_programmed(32'(start), words[0]);
    expect_programmed(32'(start) + 1, words[1]);
    extest_enter();
    tb_util_pkg::check(h.flash.in_bypass && !h.flash.is_busy(),
                       "ABORT between 0xA0 and the word: flash not back in the bypass, idle");
    h.flash.clear_log();
    exp_clear();
    exp_bypass_reset();
    addr = random_addr_in(25);
    data = 16'($urandom);
    exp_program_word(32'(addr), data);
    program_word(addr, data);
    wait_pclk(20 * TckDivLean);
    check_log("PROGRAM_WORD after ABORT between 0xA0 and the word");
    expect_reg(RegFault, 32'h0, "PROGRAM_WORD after ABORT between 0xA0 and the word: FAULT");
    expect_bypass_owed(1'b0, "after the owed reset");
    tb_util_pkg::check(!h.flash.in_bypass && !h.flash.is_busy(),
                       "after the owed reset the flash is not in read mode");
    check_flash("PROGRAM_WORD after ABORT between 0xA0 and the word");
    check_flash_protocol("ABORT between 0xA0 and the word");
    h.finish(test_name);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Tests: ABORT in and around the word command's window (specification, "Scan engine", 6.3, "The
  // word command is not split by ABORT"): from the first primitive of a word's CMD3 write until
  // WE# rises at the end of its data write, ABORT takes effect at that rising edge; elsewhere at
  // once. The pins tell the window only in part: the CMD3 write's first primitive is handed to
  // the driver somewhere between the last rising edge before that write and its first edge, so
  // the directed points keep clear of that stretch and the random test accepts either ending in
  // it.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned LandStartSlack = 8;  // PCLK cycles: pipeline from a start to its tick
  localparam int unsigned WindowHold = 40;  // STROBE_HOLD of the directed cases, PCLK cycles

  // Mismatches between the record from edge first on and the landing that the follower's state
  // there chooses (section 5: DR_IMAGE from the DR body under EXTEST, else FIVE_HIGH), the edge
  // count included. The record starts parked in Run-Test/Idle under EXTEST.
  function automatic int unsigned landing_mismatch(input int unsigned first);
    tap_state_e  state;
    int unsigned errors;
    int unsigned k;
    state = TapIdle;
    for (int unsigned i = 0; i < first && i < meter.rises; i++) begin
      state = tap_next(state, meter.rise_tms[i]);
    end
    errors = 0;
    k = first;
    if (tap_in_dr_body(state)) begin
      while (state != TapShiftDr) begin
        bit tms;
        tms = (state == TapPauseDr);
        if (k >= meter.rises || meter.rise_tms[k] != tms) errors++;
        k++;
        state = tap_next(state, tms);
      end
      for (int i = 0; i < ChainLen; i++) begin
        if (k >= meter.rises || meter.rise_tms[k] != (i == ChainLen - 1) ||
            meter.rise_tdi[k] != SafeImage[i])
          errors++;
        k++;
      end
    end
    repeat (5) begin
      if (k >= meter.rises || !meter.rise_tms[k]) errors++;
      k++;
    end
    if (meter.rises != k) errors++;
    return errors;
  endfunction

  // Engine edges 0..last-1 against whole DR scans of L + 5 edges, the last one possibly cut.
  function automatic int unsigned scan_prefix_errors(input int unsigned last);
    int unsigned errors;
    errors = 0;
    if (last > meter.rises) errors++;
    for (int unsigned k = 0; k < last && k < meter.rises; k++) begin
      int unsigned j;
      j = k % ScanEdges;
      if (meter.rise_tms[k] != ((j == 0) || (j == ChainLen + 2) || (j == ChainLen + 3))) errors++;
    end
    return errors;
  endfunction

  // The landing's first rising edge (record index first) after the data write's WE# rising edge:
  // not before it and its hold (section 5: a strobe completes its hold first), and within the
  // landing's usual start: a fall tick and a rise tick.
  function automatic void expect_land_start_after(
      input int unsigned first, input longint unsigned we_rise, input string what);
    longint unsigned hold;
    longint unsigned land;
    hold = longint'(strobe_hold_now);
    land = (first < meter.rises) ? meter.rise_cycle[first] : 0;
    tb_util_pkg::check(
        first < meter.rises && land >= we_rise + hold &&
            land <= we_rise + hold + 2 * TckDivLean + LandStartSlack,
        $sformatf(
        "%s: the landing's first edge %0d cycles after the data write's WE# rising edge (hold %0d)",
        what,
        land - we_rise,
        hold
        ));
  endfunction

  task automatic wait_rises_or_idle(input int unsigned count, input string what);
    longint unsigned limit;
    limit = meter.cycle + OpTimeout;
    while (meter.rises < count && meter.cycle < limit) @(posedge h.dut.pclk_i);
    tb_util_pkg::check(meter.rises >= count, $sformatf(
                       "%s: %0d edges, %0d awaited", what, meter.rises, count));
  endtask

  // WE# falling (or, with rise, rising) edges seen.
  task automatic wait_we_pulses(input bit rise, input int unsigned count, input string what);
    longint unsigned limit;
    limit = meter.cycle + OpTimeout;
    while ((rise ? meter.we_rise_cycle.size() : meter.we_fall_cycle.size()) < count &&
           meter.cycle < limit)
      @(posedge h.dut.pclk_i);
    tb_util_pkg::check(meter.cycle < limit, $sformatf("%s: %0d WE# pulses awaited", what, count));
  endtask

  // A bypass block stalled at a pop (TCK stopped) after the given number of WE# pulses.
  task automatic wait_stall(input int unsigned pulses, input string what);
    longint unsigned limit;
    longint unsigned quiet;
    int unsigned last;
    limit = meter.cycle + OpTimeout;
    while (meter.we_rise_cycle.size() < pulses && meter.cycle < limit) @(posedge h.dut.pclk_i);
    last  = meter.rises;
    quiet = meter.cycle;
    while (meter.cycle - quiet < 8 * ScanEdges && meter.cycle < limit) begin
      @(posedge h.dut.pclk_i);
      if (meter.rises != last) begin
        last  = meter.rises;
        quiet = meter.cycle;
      end
    end
    tb_util_pkg::check(meter.we_rise_cycle.size() == pulses && meter.cycle < limit, $sformatf(
                       "%s: no stall after %0d WE# pulses", what, pulses));
  endtask

  typedef enum int {
    PtBeforeCmd3,  // just before the CMD3 write's first primitive: at once
    PtCmd3Scan,    // in the CMD3 write's shift
    PtBetween,     // after the CMD3 write's WE# pulse, before the data write's first edge
    PtDataScan,    // in the data write's shift
    PtDataStrobe,  // WE# low in the data write's strobe
    PtAfterData    // in the first polling scan, after the data write's WE# rising edge: at once
  } abort_point_e;

  // One ABORT at a point of a word: a PROGRAM_WORD, or word 1 of a two-word bypass block (word 0
  // programmed first, word 1 pushed after the block stalls, so its CMD3 write starts at a known
  // edge). Then the next PROGRAM_WORD, which sends the owed reset after a bypass block.
  task automatic abort_word_at(input bit bypass, input abort_point_e pt);
    string what;
    logic [21:0] start;
    logic [21:0] addr;
    logic [15:0] data;
    logic [15:0] word0;
    logic [21:0] next_addr;
    logic [15:0] next_data;
    int unsigned cmd_pulse;  // the CMD3 write's WE# pulse, from 0
    int unsigned cmd_first;  // the CMD3 write's first rising edge in the record
    int unsigned abort_rises;
    longint unsigned abort_cycle;
    bit we_low_at_abort;
    bit in_window;
    bit point_hit;
    int unsigned finish;  // engine edges before the landing
    int unsigned pulses;
    logic [31:0] counters_before[4];
    logic [31:0] counters_after[4];
    what = $sformatf("ABORT %s of %s", pt.name(), bypass ? "bypass word 1" : "PROGRAM_WORD");
    in_window = pt inside {PtCmd3Scan, PtBetween, PtDataScan, PtDataStrobe};
    extest_enter();
    reg_write(RegPollCtrl, bypass ? 32'h3 : 32'h1);
    reg_write(RegIrqStatus, 32'h3);
    h.flash.clear_log();
    exp_clear();
    meter.clear();
    addr = random_addr_in(random_sector());
    data = 16'($urandom);
    if (bypass) begin
      start = addr - 1;
      word0 = 16'($urandom);
      reg_write(RegFlashAddr, 32'(start));
      reg_write(RegByteCount, 32'd4);
      reg_write(RegFifoPush, 32'(word0));
      command(OpProgramBlock);
      wait_stall(5, what);
      read_word_counters(counters_before);
      cmd_pulse = 5;
      cmd_first = meter.rises;
      exp_unlock2();
      exp_write(Cfg.unlock_addr3_rst, Cfg.bypass_enter_rst);
      exp_write(32'(start), Cfg.unlock_cmd3_rst);
      exp_write(32'(start), word0);
      expect_programmed(32'(start), word0);
      if (pt != PtBeforeCmd3) reg_write(RegFifoPush, 32'(data));
    end else begin
      read_word_counters(counters_before);
      counters_before[3] = 32'h0;  // CNT_WORDS is cleared when PROGRAM_WORD starts
      reg_write(RegFlashAddr, 32'(addr));
      reg_write(RegFlashWdata, 32'(data));
      command(OpProgramWord);
      cmd_pulse = 2;
      cmd_first = 2 * ScanEdges;
      exp_write(Cfg.unlock_addr1_rst, Cfg.unlock_cmd1_rst);
      if (pt != PtBeforeCmd3) exp_write(Cfg.unlock_addr2_rst, Cfg.unlock_cmd2_rst);
    end
    unique case (pt)
      PtBeforeCmd3: begin
        // PROGRAM_WORD: late in the second unlock write's shift, before its last edge (the CMD3
        // write's first primitive can be handed only from that edge on). The bypass block: in
        // the stall at word 1's pop, the step just before its CMD3 write.
        if (!bypass) wait_rises_or_idle(cmd_first - 8, what);
      end
      PtCmd3Scan: wait_rises_or_idle(cmd_first + 3 + ChainLen / 2, what);
      PtBetween: begin
        wait_we_pulses(1'b1, cmd_pulse + 1, what);
      end
      PtDataScan: wait_rises_or_idle(cmd_first + ScanEdges + 3 + ChainLen / 2, what);
      PtDataStrobe: begin
        wait_we_pulses(1'b0, cmd_pulse + 2, what);
        wait_pclk(Cfg.strobe_width_rst / 4);
      end
      default: wait_rises_or_idle(cmd_first + 2 * ScanEdges + 3, what);
    endcase
    command(OpAbort);
    abort_rises = meter.rises;
    abort_cycle = meter.cycle;
    we_low_at_abort = (h.dut.flash_we_n_o == 1'b0);
    // The ABORT must have hit the intended point for the case to mean anything.
    unique case (pt)
      PtBeforeCmd3:
      point_hit = bypass ? (abort_rises == cmd_first) : (abort_rises < cmd_first - 1 &&
                                                         meter.we_fall_edge.size() == 1);
      PtCmd3Scan: point_hit = abort_rises > cmd_first && meter.we_fall_edge.size() == cmd_pulse;
      PtBetween:
      point_hit = meter.we_rise_cycle.size() == cmd_pulse + 1 &&
          abort_rises == cmd_first + ScanEdges;
      PtDataScan:
      point_hit = abort_rises > cmd_first + ScanEdges && meter.we_fall_edge.size() == cmd_pulse + 1;
      PtDataStrobe:
      point_hit = we_low_at_abort && meter.we_fall_edge.size() == cmd_pulse + 2 &&
          meter.we_rise_cycle.size() == cmd_pulse + 1;
      default:
      point_hit = meter.we_rise_cycle.size() == cmd_pulse + 2 &&
          abort_rises > cmd_first + 2 * ScanEdges;
    endcase
    tb_util_pkg::check(point_hit, $sformatf(
                       "%s: ABORT missed its point (edge %0d, %0d WE# pulses)",
                       what,
                       abort_rises,
                       meter.we_fall_edge.size()
                       ));
    wait_idle(OpTimeout);
    expect_landed({"after ", what}, 1'b0);
    expect_reg(RegFault, 32'h0, {what, ": FAULT"});
    expect_bypass_owed(bypass, {what, ": bypass reset owed"});
    // Where the engine's edges end: the end of the data write inside the window, else within one
    // edge of the ABORT (an edge may be on its way).
    if (in_window) finish = cmd_first + 2 * ScanEdges;
    else if (landing_mismatch(abort_rises) == 0) finish = abort_rises;
    else finish = abort_rises + 1;
    pulses = (in_window || pt == PtAfterData) ? cmd_pulse + 2 : (bypass ? cmd_pulse : 1);
    expect_equal(meter.we_fall_edge.size(), pulses, {what, ": WE# pulses"});
    expect_equal(scan_prefix_errors(finish), 0, {what, ": engine edges against whole DR scans"});
    tb_util_pkg::check(landing_mismatch(finish) == 0, $sformatf(
                       "%s: the record after engine edge %0d (of %0d) is not the landing",
                       what,
                       finish,
                       meter.rises
                       ));
    if (meter.we_fall_edge.size() == pulses && meter.we_rise_cycle.size() == pulses) begin
      for (int unsigned p = 0; p < pulses; p++) begin
        expect_equal(meter.we_rise_cycle[p] - meter.we_fall_cycle[p], Cfg.strobe_width_rst,
                     $sformatf("%s: WE# pulse %0d low time", what, p));
      end
      if (in_window || pt == PtAfterData) begin
        // The CMD3 and data writes' scans whole, 206 edges each, each followed by its strobe.
        expect_equal(meter.we_fall_edge[cmd_pulse], cmd_first + ScanEdges, {
                     what, ": CMD3 write's scan"});
        expect_equal(meter.we_fall_edge[cmd_pulse+1], cmd_first + 2 * ScanEdges, {
                     what, ": data write's scan"});
      end
      if (in_window) begin
        expect_land_start_after(finish, meter.we_rise_cycle[cmd_pulse+1], what);
      end else if (finish < meter.rises) begin
        tb_util_pkg::check(
            meter.rise_cycle[finish] > abort_cycle &&
                meter.rise_cycle[finish] <= abort_cycle + 2 * TckDivLean + LandStartSlack,
            $sformatf(
            "%s: the landing's first edge %0d cycles after ABORT",
            what,
            meter.rise_cycle[finish] - abort_cycle
            ));
      end
    end
    if (in_window || pt == PtAfterData) begin
      exp_write(bypass ? 32'(addr) : Cfg.unlock_addr3_rst, Cfg.unlock_cmd3_rst);
      exp_write(32'(addr), data);
      expect_programmed(32'(addr), data);
    end
    check_log(what);
    if (in_window) begin
      // The word so completed counts in no counter (section 6.4).
      read_word_counters(counters_after);
      for (int c = 0; c < 4; c++) begin
        expect_equal(counters_after[c], counters_before[c], $sformatf(
                     "%s: word counter %0d (CNT_WORD_TCK, _PCLK, CNT_POLL_TCK, CNT_WORDS)", what, c
                     ));
      end
    end
    if (bypass) tb_util_pkg::check(h.flash.in_bypass, {what, ": the flash left the bypass"});
    if (!bypass && pt == PtBeforeCmd3) begin
      // The part holds the first unlock cycle; the specification promises nothing for a cut
      // unlock sequence, so software resets the part here.
      h.flash.hw_reset();
    end
    // The next operation: the owed reset after a bypass block, then a correct word.
    extest_enter();
    tb_util_pkg::check(!h.flash.is_busy(), {what, ": the flash still programs"});
    h.flash.clear_log();
    exp_clear();
    if (bypass) exp_bypass_reset();
    next_addr = random_addr_in(random_sector());
    next_data = 16'($urandom);
    exp_program_word(32'(next_addr), next_data);
    program_word(next_addr, next_data);
    check_log({what, ": the next PROGRAM_WORD"});
    expect_reg(RegFault, 32'h0, {what, ": the next PROGRAM_WORD: FAULT"});
    expect_reg(RegCntWords, 32'd1, {what, ": the next PROGRAM_WORD: CNT_WORDS"});
    expect_bypass_owed(1'b0, {what, ": after the next PROGRAM_WORD"});
    tb_util_pkg::check(!h.flash.in_bypass && !h.flash.is_busy(), {
                       what, ": the flash not in read mode after the next PROGRAM_WORD"});
    check_flash(what);
    check_flash_protocol(what);
  endtask

  // Every point, normal words and bypass words.
  task automatic test_abort_window();
    setup_board(TckDivLean);
    reg_write(RegStrobeHold, WindowHold);
    strobe_hold_now = WindowHold;
    for (int b = 0; b < 2; b++) begin
      for (int pt = PtBeforeCmd3; pt <= PtAfterData; pt++) abort_word_at(b[0], abort_point_e'(pt));
    end
    expect_parked("after the ABORT points");
    h.finish(test_name);
  endtask

  // The pin trace of an ABORT in the data write's shift, edge by edge against the reference
  // routine's PROGRAM_WORD (its four bus writes), then the FIVE_HIGH landing.
  task automatic test_trace_abort_window();
    logic [21:0] addr;
    logic [15:0] data;
    setup_board(TckDivLean);
    extest_enter();
    reg_write(RegPollCtrl, 32'h1);
    addr = random_addr_in(random_sector());
    data = 16'($urandom);
    // The engine: PROGRAM_WORD aborted in the data write's shift.
    sync_reference();
    meter.clear();
    h.rec.start();
    reg_write(RegFlashAddr, 32'(addr));
    reg_write(RegFlashWdata, 32'(data));
    command(OpProgramWord);
    wait_rises_or_idle(3 * ScanEdges + 3 + ChainLen / 3, "trace: data write's shift");
    command(OpAbort);
    wait_idle(OpTimeout);
    h.rec.stop();
    h.rec.get(engine_trace);
    expect_landed("trace: after ABORT in the data write", 1'b0);
    expect_equal(meter.rises, 4 * ScanEdges + 5, "trace: the word's four scans and FIVE_HIGH");
    expect_we_after_scans(0, 4, "trace: ABORT in the data write");
    expect_equal(scan_prefix_errors(4 * ScanEdges), 0, "trace: engine edges as DR scans");
    expect_equal(landing_mismatch(4 * ScanEdges), 0, "trace: FIVE_HIGH after the data write");
    if (meter.we_rise_cycle.size() == 4) begin
      expect_land_start_after(4 * ScanEdges, meter.we_rise_cycle[3], "trace");
    end
    expect_programmed(32'(addr), data);
    tb_util_pkg::check(engine_trace.edges.size() >= 4 * ScanEdges + 5, "trace: edges recorded");
    // The reference routines' four i386_WriteCycle calls of the same word make the same bus
    // writes edge by edge; the flash is reset first so that both runs program alike.
    h.flash.clear_log();
    extest_enter();
    tb_util_pkg::check(!h.flash.is_busy(), "trace: the flash still programs");
    sync_reference();
    h.rec.start();
    ref_addr = 32'(addr);
    ref_word = data;
    run_reference(RefProgramWordWrites);
    repeat (LegacyPinLatency + 2) @(posedge h.dut.pclk_i);
    h.rec.stop();
    h.rec.get(reference_trace);
    // The engine's record up to the end of the data write's scan: the landing follows.
    while (engine_trace.edges.size() > 4 * ScanEdges) void'(engine_trace.edges.pop_back());
    h.rec.compare(reference_trace, engine_trace, "trace: the word's four bus writes");
    check_flash("trace");
    h.finish(test_name);
  endtask

  // Random ABORT points over bypass blocks, after the entry (a cut entry leaves the part inside
  // its unlock sequence, which the specification does not cover). From the pins: the engine
  // either stopped within one edge of the ABORT, or it completed the data write of the word
  // whose window holds the ABORT and made no polling. An ABORT surely inside a word's window
  // (after the CMD3 write's first edge, before its data write's WE# rising edge) must complete
  // that word; one surely outside (after a data write's WE# rising edge and before the last shift
  // edge of the scan ahead of the next CMD3 write, three edges before it, from which the CMD3
  // write's first primitive can be handed) must stop at once; in between either is accepted. Never a word
  // cut after its CMD3 write; the flash scoreboard and the model's wrong-sequence count hold.
  task automatic test_abort_window_random(input int unsigned runs);
    localparam int unsigned Words = 4;
    localparam int unsigned Lead = 3;  // WE# pulses of the entry
    localparam int unsigned Span = Words * 5 * (ScanEdges * 2 * TckDivLean + 100);
    int unsigned inside_count;
    int unsigned outside_count;
    int unsigned open_count;
    setup_board(TckDivLean);
    inside_count  = 0;
    outside_count = 0;
    open_count    = 0;
    for (int unsigned run = 0; run < runs; run++) begin
      string what;
      logic [21:0] start;
      logic [15:0] words[Words];
      logic [21:0] next_addr;
      logic [15:0] next_data;
      int unsigned abort_rises;
      longint unsigned abort_cycle;
      int unsigned nf;
      int unsigned finish;
      int completed_word;  // the word whose data write the engine completed after ABORT, or -1
      bit at_once;
      bit aborted;
      what = $sformatf("random ABORT %0d", run);
      extest_enter();
      reg_write(RegPollCtrl, 32'h3);
      reg_write(RegIrqStatus, 32'h3);
      // Program times that end within the next EXTEST_ENTER's edges (the part's timer counts TCK
      // edges, and few come after a landing).
      h.flash.set_program_ticks($urandom_range(0, 200));
      h.flash.clear_log();
      exp_clear();
      meter.clear();
      start = random_addr_in(random_sector());
      reg_write(RegFlashAddr, 32'(start));
      reg_write(RegByteCount, 2 * Words);
      for (int unsigned w = 0; w < Words; w++) begin
        words[w] = 16'($urandom);
        reg_write(RegFifoPush, 32'(words[w]));
      end
      command(OpProgramBlock);
      wait_we_pulses(1'b1, Lead, what);
      wait_pclk($urandom_range(0, Span));
      aborted = 1'b0;
      abort_rises = 0;
      abort_cycle = 0;
      if (meter.we_fall_edge.size() < Lead + 2 * Words) begin
        command(OpAbort);
        abort_rises = meter.rises;
        abort_cycle = meter.cycle;
        aborted = 1'b1;
      end
      wait_idle(OpTimeout);
      nf = meter.we_fall_edge.size();
      // The bus writes: a prefix of the block's sequence that never ends on a CMD3 write.
      exp_unlock2();
      exp_write(Cfg.unlock_addr3_rst, Cfg.bypass_enter_rst);
      for (int unsigned w = 0; w < Words; w++) begin
        exp_write(32'(start) + w, Cfg.unlock_cmd3_rst);
        exp_write(32'(start) + w, words[w]);
      end
      exp_bypass_reset();
      if (aborted) begin
        while (exp_addr.size() > nf) begin
          void'(exp_addr.pop_back());
          void'(exp_data.pop_back());
        end
      end
      check_log(what);
      tb_util_pkg::check(nf < Lead || nf > Lead + 2 * Words || ((nf - Lead) % 2) == 0, $sformatf(
                         "%s: the block ended after a CMD3 write (%0d WE# pulses)", what, nf));
      for (int unsigned w = 0; w < Words; w++) begin
        if (Lead + 2 * w + 1 < nf) expect_programmed(32'(start) + w, words[w]);
      end
      if (aborted) expect_landed({what, ": after the block"}, 1'b0);
      else expect_parked({what, ": after the block"});
      expect_reg(RegFault, 32'h0, {what, ": FAULT"});
      if (aborted) begin
        // How the engine ended: at once, or with a word's data write.
        at_once = 1'b0;
        completed_word = -1;
        finish = 0;
        for (int unsigned e = abort_rises; e <= abort_rises + 1; e++) begin
          if (!at_once && scan_prefix_errors(e) == 0 && landing_mismatch(e) == 0) begin
            at_once = 1'b1;
            finish  = e;
          end
        end
        for (int unsigned w = 0; w < Words; w++) begin
          int unsigned data_pulse;
          data_pulse = Lead + 2 * w + 1;
          if (data_pulse + 1 == nf && meter.we_rise_cycle.size() == nf && scan_prefix_errors(
                  meter.we_fall_edge[data_pulse]
              ) == 0 && landing_mismatch(
                  meter.we_fall_edge[data_pulse]
              ) == 0 && meter.we_fall_edge[data_pulse] >= abort_rises) begin
            completed_word = int'(w);
            if (!at_once) finish = meter.we_fall_edge[data_pulse];
          end
        end
        tb_util_pkg::check(at_once || completed_word >= 0, $sformatf(
                           "%s: ABORT at edge %0d: neither stopped at once nor after a data write",
                           what,
                           abort_rises
                           ));
        // Where the ABORT fell, by the pins.
        for (int unsigned w = 0; w < Words; w++) begin
          int unsigned cmd_pulse;
          int unsigned cmd_first;
          bit surely_inside;
          bit open_start;
          cmd_pulse = Lead + 2 * w;
          if (cmd_pulse >= nf) continue;
          cmd_first = meter.we_fall_edge[cmd_pulse] - ScanEdges;
          surely_inside = abort_rises > cmd_first &&
              (cmd_pulse + 1 >= meter.we_rise_cycle.size() ||
               abort_cycle + 2 < meter.we_rise_cycle[cmd_pulse+1]);
          open_start = abort_rises <= cmd_first && cmd_first >= 3 &&
              abort_cycle + 2 >= meter.rise_cycle[cmd_first-3];
          if (surely_inside) begin
            inside_count++;
            tb_util_pkg::check(completed_word == int'(w), $sformatf(
                               "%s: ABORT inside word %0d's window (edge %0d), word not completed",
                               what,
                               w,
                               abort_rises
                               ));
          end else if (open_start) begin
            open_count++;
          end
        end
        if (completed_word >= 0) begin
          int unsigned data_pulse;
          int unsigned cmd_first;
          data_pulse = Lead + 2 * completed_word + 1;
          cmd_first  = meter.we_fall_edge[data_pulse-1] - ScanEdges;
          // Not surely outside the window: not before the last shift edge ahead of the CMD3 write,
          // not after the data write's WE# rising edge.
          tb_util_pkg::check(
              cmd_first >= 3 && abort_cycle + 2 >= meter.rise_cycle[cmd_first-3] &&
                  abort_cycle <= meter.we_rise_cycle[data_pulse] + 2,
              $sformatf(
              "%s: word %0d completed after an ABORT outside its window", what, completed_word));
          if (!at_once) expect_land_start_after(finish, meter.we_rise_cycle[data_pulse], what);
        end else begin
          outside_count++;
        end
        expect_bypass_owed(1'b1, {what, ": after ABORT"});
      end else begin
        expect_bypass_owed(1'b0, {what, ": after the whole block"});
      end
      // The next operation: the owed reset (when owed), then a correct word.
      extest_enter();
      tb_util_pkg::check(!h.flash.is_busy(), {what, ": the flash still programs"});
      h.flash.clear_log();
      exp_clear();
      if (aborted) exp_bypass_reset();
      next_addr = random_addr_in(random_sector());
      next_data = 16'($urandom);
      exp_program_word(32'(next_addr), next_data);
      program_word(next_addr, next_data);
      check_log({what, ": the next PROGRAM_WORD"});
      expect_reg(RegFault, 32'h0, {what, ": the next PROGRAM_WORD: FAULT"});
      tb_util_pkg::check(!h.flash.in_bypass && !h.flash.is_busy(), {
                         what, ": the flash not in read mode after the next PROGRAM_WORD"});
      check_flash(what);
      check_flash_protocol(what);
    end
    $display("random ABORT points: %0d surely inside a window, %0d stopped at once, %0d open",
             inside_count, outside_count, open_count);
    tb_util_pkg::check(inside_count > 0 && outside_count > 0,
                       "random ABORT points: the runs did not reach both sides of the window");
    h.finish(test_name);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Tests: ABORT in the entry of an unlock-bypass block. Specification, "Registers": CMD with
  // ABORT is taken while busy; "Scan engine", 6.3: ABORT stops the operation at once (the entry
  // is outside every word command's window) and the landing runs; "Bypass on a fault or ABORT":
  // STATUS[24] is set when the entry's first primitive (the TMS run of its first scan) is handed
  // to the driver, a bypass block's own reset writes leave it set through its entry, and while it
  // is set the next PROGRAM_WORD makes the two reset writes before its own cycles. Every point
  // starts from PRESETn at the defaults (TCK_DIV 20) and runs with the block's assertions on: one
  // that fires stops the run before its result line. An ABORT's offset is counted in PCLK cycles
  // from the rising edge at which WE# rose at the end of the second reset write (a block owing
  // the reset) or at which the PROGRAM_BLOCK write completed (a block owing none) to the rising
  // edge that completes the ABORT write. The pins tell where the ABORT fell: the engine's edges
  // before the landing, counted from the entry's first edge (0, 1, 2: inside the TMS run).
  // ---------------------------------------------------------------------------------------------
  localparam int EntryOwedFirst = -4;  // in the second reset write's strobe
  localparam int EntryOwedLast = 47;
  localparam int EntryFreshLast = 49;
  localparam int EntryBusLag = 2;  // PCLK cycles from a wait's end to the ABORT write's completion
  localparam int unsigned EntryTmsEdges = 3;  // TMS 1,0,0 opens the entry's first scan
  localparam int unsigned EntryIdlePollGap = 64;  // PCLK cycles between STATUS reads in waits

  // The engine's edges before the landing after an ABORT that stops at once: the edges recorded
  // when the ABORT write completed, or one more already on its way.
  function automatic int unsigned entry_abort_finish(input int unsigned abort_rises);
    return (landing_mismatch(abort_rises) == 0) ? abort_rises : abort_rises + 1;
  endfunction

  // The landing's first rising edge (record index first): after the ABORT, not before the driver
  // is free (a strobe in progress completes its width and hold, "Safe landing"), and within a
  // fall tick and a rise tick of the later of the two.
  function automatic void expect_land_start_from(
      input int unsigned first, input longint unsigned abort_cycle,
      input longint unsigned driver_free, input string what);
    longint unsigned from;
    longint unsigned land;
    from = (driver_free > abort_cycle) ? driver_free : abort_cycle;
    land = (first < meter.rises) ? meter.rise_cycle[first] : 0;
    tb_util_pkg::check(
        first < meter.rises && land > abort_cycle && land >= driver_free &&
            land <= from + 2 * TckDivFigure + LandStartSlack,
        $sformatf(
        "%s: the landing's first edge %0d cycles after ABORT, %0d after the driver is free",
        what,
        longint'(land) - longint'(abort_cycle),
        longint'(land) - longint'(from)
        ));
  endfunction

  // After the landing: EXTEST_ENTER, then a PROGRAM_WORD that makes the two reset writes first
  // when the reset is owed, then its four cycles, programs its word and clears STATUS[24].
  task automatic next_word_after_entry_abort(input bit owed, input string what);
    logic [21:0] addr;
    logic [15:0] data;
    int unsigned stray_before;
    string next;
    next = {what, ": the next PROGRAM_WORD"};
    extest_enter();
    expect_bypass_owed(owed, {what, ": after EXTEST_ENTER"});
    tb_util_pkg::check(!h.flash.is_busy() && !h.flash.in_bypass, {
                       next, ": the flash not idle in read mode before it"});
    stray_before = h.flash.stray_bypass_resets;
    h.flash.clear_log();
    exp_clear();
    if (owed) exp_bypass_reset();
    addr = random_addr_in(random_sector());
    data = 16'($urandom);
    exp_program_word(32'(addr), data);
    meter.clear();
    program_word(addr, data);
    check_log(next);
    expect_we_after_scans(0, owed ? 6 : 4, next);
    // The flash's decoder takes 0x90, 0x00 in read mode as a reset and ignores it.
    expect_equal(h.flash.stray_bypass_resets - stray_before, 32'(owed), {
                 next, ": reset writes taken in read mode"});
    expect_reg(RegFault, 32'h0, {next, ": FAULT"});
    expect_reg(RegCntWords, 32'd1, {next, ": CNT_WORDS"});
    expect_bypass_owed(1'b0, {next, ": STATUS[24] after it"});
    tb_util_pkg::check(!h.flash.in_bypass && !h.flash.is_busy(), {
                       next, ": the flash not in read mode after it"});
    expect_parked({"after ", next});
    check_flash(what);
    check_flash_protocol(what);
    tb_util_pkg::check(h.safety.count() == 0, $sformatf(
                       "%s: %0d safety violations", what, h.safety.count()));
  endtask

  // The wait before an ABORT write: none (a write right after the last one starts in its slot),
  // or delay cycles ending mid-cycle, so that each more cycle moves the write by one cycle.
  task automatic wait_before_abort(input int unsigned delay);
    if (delay > 0) begin
      wait_pclk(delay - 1);
      #(MidCycleDelay);
    end
  endtask

  // A one-word bypass block at start: FLASH_ADDR, BYTE_COUNT 2, the word pushed, then the command.
  task automatic start_one_word_block(input logic [21:0] start, input logic [15:0] word);
    reg_write(RegFlashAddr, 32'(start));
    reg_write(RegByteCount, 32'd2);
    reg_write(RegFifoPush, 32'(word));
    command(OpProgramBlock);
  endtask

  // One point owing the reset: a bypass block aborted in its word's polling owes it;
  // the next bypass block makes the two reset writes and is aborted delay PCLK cycles after the
  // second one's WE# falls. Returns the ABORT's offset and the entry's edges made before the
  // landing.
  task automatic entry_abort_owed_at(input int unsigned delay, output int offset,
                                     output int unsigned entry_edges);
    string what;
    logic [21:0] start;
    logic [15:0] word;
    int unsigned exits_before;
    int unsigned abort_rises;
    int unsigned finish;
    longint unsigned abort_cycle;
    longint unsigned limit;
    what = $sformatf("bypass block owing the reset, ABORT %0d cycles after a WE# fall", delay);
    setup_board(TckDivFigure);
    extest_enter();
    reg_write(RegPollCtrl, 32'h3);
    // The first block: its entry and its word, then ABORT at the first edge of the word's polling.
    start = random_addr_in(random_sector());
    word  = 16'($urandom);
    h.flash.clear_log();
    exp_clear();
    meter.clear();
    start_one_word_block(start, word);
    wait_we_pulses(1'b1, 3 + 2, {what, ": first block"});
    if (meter.we_fall_edge.size() == 3 + 2) begin
      wait_rises_or_idle(meter.we_fall_edge[4] + 1, {what, ": first block"});
    end
    command(OpAbort);
    wait_idle(OpTimeout);
    expect_landed({what, ": after the first block's ABORT"}, 1'b0);
    expect_reg(RegFault, 32'h0, {what, ": first block: FAULT"});
    expect_bypass_owed(1'b1, {what, ": after the first block's ABORT"});
    exp_unlock2();
    exp_write(Cfg.unlock_addr3_rst, Cfg.bypass_enter_rst);
    exp_write(32'(start), Cfg.unlock_cmd3_rst);
    exp_write(32'(start), word);
    check_log({what, ": first block"});
    expect_programmed(32'(start), word);
    extest_enter();
    expect_bypass_owed(1'b1, {what, ": after EXTEST_ENTER"});
    tb_util_pkg::check(!h.flash.is_busy() && h.flash.in_bypass, {
                       what, ": the flash not idle in the bypass after the first block"});
    // The second block: the two reset writes, then its entry; ABORT around the end of the second
    // reset write.
    exits_before = h.flash.bypass_exits;
    reg_write(RegIrqStatus, 32'h3);
    start = random_addr_in(random_sector());
    word  = 16'($urandom);
    h.flash.clear_log();
    exp_clear();
    meter.clear();
    start_one_word_block(start, word);
    limit = meter.cycle + OpTimeout;
    while (meter.we_fall_cycle.size() < 2 && meter.cycle < limit) @(posedge h.dut.pclk_i);
    tb_util_pkg::check(meter.we_fall_cycle.size() == 2, {
                       what, ": the second reset write's WE# fall not seen"});
    wait_before_abort(delay);
    command(OpAbort);
    abort_cycle = meter.cycle;
    abort_rises = meter.rises;
    wait_idle(OpTimeout);
    if (meter.we_rise_cycle.size() >= 2) begin
      offset = int'(longint'(abort_cycle) - longint'(meter.we_rise_cycle[1]));
    end else begin
      offset = int'(-1_000_000);
    end
    what = $sformatf("ABORT %0d cycles after the second owed reset write's WE# rise", offset);
    expect_landed({"after ", what}, 1'b0);
    expect_reg(RegFault, 32'h0, {what, ": FAULT"});
    expect_reg(RegIrqStatus, 32'(1 << IrqDone), {what, ": IRQ_STATUS"});
    expect_bypass_owed(1'b1, {what, ": after ABORT"});
    // The two reset writes whole, nothing of the entry on the bus; the flash left the bypass.
    expect_we_after_scans(0, 2, {what, ": the reset writes"});
    exp_bypass_reset();
    check_log({what, ": the reset writes"});
    expect_equal(h.flash.bypass_exits - exits_before, 1, {what, ": the flash's bypass exits"});
    tb_util_pkg::check(!h.flash.in_bypass, {what, ": the flash still in the bypass"});
    // The engine's edges: the reset writes' scans, a prefix of the entry's scan, the landing.
    finish = entry_abort_finish(abort_rises);
    tb_util_pkg::check(
        finish >= 2 * ScanEdges, $sformatf(
        "%s: %0d engine edges, the reset writes make %0d", what, finish, 2 * ScanEdges));
    expect_equal(scan_prefix_errors(finish), 0, {what, ": engine edges against whole DR scans"});
    tb_util_pkg::check(landing_mismatch(finish) == 0, $sformatf(
                       "%s: the record after engine edge %0d (of %0d) is not the landing",
                       what,
                       finish,
                       meter.rises
                       ));
    if (meter.we_rise_cycle.size() >= 2) begin
      expect_land_start_from(finish, abort_cycle, meter.we_rise_cycle[1] + strobe_hold_now, what);
    end
    entry_edges = (finish > 2 * ScanEdges) ? finish - 2 * ScanEdges : 0;
    $display("%s: entry edges before the landing %0d, landing of %0d edges", what, entry_edges,
             meter.rises - finish);
    next_word_after_entry_abort(1'b1, what);
  endtask

  // One point owing no reset: a bypass block from PRESETn aborted delay PCLK cycles after its
  // PROGRAM_BLOCK write completed. Returns the ABORT's offset, the entry's edges made before the
  // landing and STATUS[24] after it.
  task automatic entry_abort_fresh_at(input int unsigned delay, output int offset,
                                      output int unsigned entry_edges, output bit owed);
    string what;
    logic [21:0] start;
    logic [15:0] word;
    logic [31:0] status;
    int unsigned abort_rises;
    int unsigned finish;
    longint unsigned block_cycle;
    longint unsigned abort_cycle;
    setup_board(TckDivFigure);
    extest_enter();
    reg_write(RegPollCtrl, 32'h3);
    reg_write(RegIrqStatus, 32'h3);
    expect_bypass_owed(1'b0, "bypass block owing no reset: before it");
    start = random_addr_in(random_sector());
    word  = 16'($urandom);
    h.flash.clear_log();
    exp_clear();
    meter.clear();
    start_one_word_block(start, word);
    block_cycle = meter.cycle;
    wait_before_abort(delay);
    command(OpAbort);
    abort_cycle = meter.cycle;
    abort_rises = meter.rises;
    wait_idle(OpTimeout);
    offset = int'(abort_cycle - block_cycle);
    what   = $sformatf("ABORT %0d cycles after a bypass PROGRAM_BLOCK owing no reset", offset);
    expect_landed({"after ", what}, 1'b0);
    expect_reg(RegFault, 32'h0, {what, ": FAULT"});
    expect_reg(RegIrqStatus, 32'(1 << IrqDone), {what, ": IRQ_STATUS"});
    expect_equal(meter.we_fall_edge.size(), 0, {what, ": WE# pulses"});
    check_log(what);
    tb_util_pkg::check(!h.flash.in_bypass, {what, ": the flash in the bypass"});
    finish = entry_abort_finish(abort_rises);
    expect_equal(scan_prefix_errors(finish), 0, {what, ": engine edges against a DR scan"});
    tb_util_pkg::check(landing_mismatch(finish) == 0, $sformatf(
                       "%s: the record after engine edge %0d (of %0d) is not the landing",
                       what,
                       finish,
                       meter.rises
                       ));
    expect_land_start_from(finish, abort_cycle, 0, what);
    // An entry edge on the pins means its first primitive was handed to the driver, which sets
    // STATUS[24]; with no edge the pins cannot tell whether it had been handed.
    reg_read(RegStatus, status);
    owed = status[StatusBypassBit];
    if (finish > 0) expect_bypass_owed(1'b1, {what, ": after ABORT"});
    entry_edges = finish;
    $display("%s: entry edges before the landing %0d, landing of %0d edges, STATUS[24] %0d", what,
             entry_edges, meter.rises - finish, owed);
    next_word_after_entry_abort(owed, what);
  endtask

  // Entry edges made before the landing, by class: 0, 1, 2 (inside the TMS run), 3 or more.
  function automatic int unsigned entry_class(input int unsigned edges);
    return (edges < EntryTmsEdges) ? edges : EntryTmsEdges;
  endfunction

  function automatic string entry_classes_text(input int unsigned classes[EntryTmsEdges+1]);
    return $sformatf(
        "%0d with no entry edge, %0d with 1, %0d with 2, %0d with 3 or more",
        classes[0],
        classes[1],
        classes[2],
        classes[EntryTmsEdges]
    );
  endfunction

  // A sweep of ABORT offsets, each point from PRESETn: +abort_first, +abort_last, +abort_step
  // choose them. By default: owing the reset, every offset of -4..47; owing none, every offset
  // from the earliest the bus allows (no wait after the PROGRAM_BLOCK write; also the start where
  // no +abort_first is given) to 49. The wait that gives an offset is learned from the points run
  // (each point measures its own offset); a point that missed its target counts with its own
  // offset, and every target must be reached. With +span_tms_run the points must include ABORTs
  // after the entry's first, second and third edge.
  task automatic test_abort_bypass_entry(input bit owed_case);
    string name;
    int first;
    int last;
    int step;
    int lag;
    int target;
    int attempts;
    int missing;
    bit find_earliest;
    bit span;
    int unsigned runs;
    int unsigned classes[EntryTmsEdges+1];
    int unsigned no_edge_owed;
    bit seen[int];
    name = owed_case ? "owed reset" : "owing no reset";
    idle_poll_gap = EntryIdlePollGap;
    find_earliest = !$value$plusargs("abort_first=%d", first);
    if (find_earliest) first = owed_case ? EntryOwedFirst : 0;
    if (owed_case) find_earliest = 1'b0;
    if (!$value$plusargs("abort_last=%d", last)) last = owed_case ? EntryOwedLast : EntryFreshLast;
    if (!$value$plusargs("abort_step=%d", step)) step = 1;
    span = $test$plusargs("span_tms_run");
    tb_util_pkg::check(step >= 1 && first <= last, $sformatf(
                       "%s: no sweep %0d..%0d step %0d", name, first, last, step));
    if (step < 1) step = 1;
    // The offset less the wait, a guess to start with: the owed case's trigger is the second
    // reset write's WE# falling edge, seen one cycle after the meter records it.
    lag = owed_case ? EntryBusLag + 1 - int'(Cfg.strobe_width_rst) : EntryBusLag;
    runs = 0;
    no_edge_owed = 0;
    attempts = 0;
    foreach (classes[c]) classes[c] = 0;
    target = first;
    while (target <= last) begin
      int delay;
      int offset;
      int unsigned edges;
      bit owed;
      if (!find_earliest && (seen.exists(target) || attempts >= 3)) begin
        target += step;
        attempts = 0;
        continue;
      end
      delay = find_earliest ? 0 : target - lag;
      if (delay < 0) begin
        attempts = 3;
        continue;
      end
      if (owed_case) begin
        entry_abort_owed_at(delay, offset, edges);
        owed = 1'b1;
      end else begin
        entry_abort_fresh_at(delay, offset, edges, owed);
      end
      seen[offset] = 1'b1;
      classes[entry_class(edges)]++;
      if (edges == 0 && owed) no_edge_owed++;
      lag = offset - delay;
      attempts++;
      runs++;
      if (find_earliest) begin
        find_earliest = 1'b0;
        first = offset;
        target = offset;
        attempts = 0;
      end
    end
    missing = 0;
    for (int t = first; t <= last; t += step) if (!seen.exists(t)) missing++;
    tb_util_pkg::check(
        missing == 0, $sformatf(
        "%s: %0d offsets of %0d..%0d step %0d not reached", name, missing, first, last, step));
    if (span) begin
      tb_util_pkg::check(
          classes[1] > 0 && classes[2] > 0 && classes[EntryTmsEdges] > 0, {
          name, ": the ABORT points do not span the entry's TMS run: ", entry_classes_text(classes)
          });
    end
    $display("%s: %0d points, offsets %0d..%0d step %0d: %s", name, runs, first, last, step,
             entry_classes_text(classes));
    $display("%s: STATUS[24] set after %0d of the %0d points with no entry edge", name,
             no_edge_owed, classes[0]);
    h.finish(test_name);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Tests: ABORT held by the word command in an unlock-bypass block without polling (POLL_CTRL 2).
  // Specification, "Scan engine", 6.3, "The word command is not split by ABORT": an ABORT accepted
  // in a word's window takes effect when WE# rises at the end of that word's data write; the data
  // write completes (its scan and its strobe), and the next word's first primitive, handed to the
  // driver during that strobe (queued one ahead), is dropped by the flush before its first rising
  // edge; the word so completed counts in no counter (6.4), the FIFO is emptied, STATUS[24] stays
  // set (no exit writes) and the landing runs ("Safe landing"). The next operation sends the owed
  // reset ("Bypass on a fault or ABORT"). Every point starts from PRESETn at the defaults (TCK_DIV
  // 20) with the block's assertions on. The data write of the aimed word is located from the pins:
  // from the block's start in Run-Test/Idle every bus write is one DR scan of L + 5 rising edges,
  // the entry makes three, each word two, so the aimed word w's data write is bus write 3 + 2w + 1
  // and its last rising edge is record index (3 + 2w + 2) (L + 5) - 1. An ABORT's offset is counted
  // in PCLK cycles from that rising edge to the rising edge that completes the ABORT write.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned HeldWords = 4;  // pushed before the block: the aimed word is not the last
  localparam int HeldFirst = -60;
  localparam int unsigned HeldTriggerEdges = 3;  // the wait starts this many edges before the last
  // The default sweep ends this many PCLK cycles after the data write's WE# rising edge.
  localparam int HeldEdgeSlack = 1;

  // The pins and the registers after a held ABORT: words whole words of the block were made (the
  // entry, then two bus writes per word), the last of them completed under the ABORT.
  task automatic expect_held_ending(input logic [21:0] start, input logic [15:0] words[],
                                    input int unsigned ended, input longint unsigned abort_cycle,
                                    input string what);
    int unsigned pulses;
    int unsigned finish;
    logic [31:0] status;
    pulses = 3 + 2 * ended;
    finish = pulses * ScanEdges;
    expect_we_after_scans(0, pulses, {what, ": bus writes whole"});
    expect_equal(scan_prefix_errors(finish), 0, {what, ": engine edges against whole DR scans"});
    tb_util_pkg::check(landing_mismatch(finish) == 0, $sformatf(
                       "%s: the record after engine edge %0d (of %0d) is not the landing",
                       what,
                       finish,
                       meter.rises
                       ));
    if (meter.we_rise_cycle.size() == pulses) begin
      expect_land_start_from(finish, abort_cycle, meter.we_rise_cycle[pulses-1] + strobe_hold_now,
                             what);
    end
    // The flash: the entry and the words made, nothing of the next word, still in the bypass. It
    // programs the last word on its TCK timer, so its store is checked after the next TCK edges.
    exp_unlock2();
    exp_write(Cfg.unlock_addr3_rst, Cfg.bypass_enter_rst);
    for (int unsigned w = 0; w < ended; w++) begin
      exp_write(32'(start) + w, Cfg.unlock_cmd3_rst);
      exp_write(32'(start) + w, words[w]);
      expect_programmed(32'(start) + w, words[w]);
    end
    check_log(what);
    tb_util_pkg::check(h.flash.in_bypass, {what, ": the flash not in the bypass"});
    // Registers: the word under the ABORT counts in no counter; the words before it as usual.
    expect_landed({"after ", what}, 1'b0);
    expect_reg(RegFault, 32'h0, {what, ": FAULT"});
    expect_reg(RegIrqStatus, 32'(1 << IrqDone), {what, ": IRQ_STATUS"});
    expect_reg(RegCntWords, 32'(ended - 1), {what, ": CNT_WORDS"});
    expect_reg(RegCntPollTck, 32'h0, {what, ": CNT_POLL_TCK"});
    if (ended == 1) begin
      expect_reg(RegCntWordTck, 32'h0, {what, ": CNT_WORD_TCK"});
      expect_reg(RegCntWordPclk, 32'h0, {what, ": CNT_WORD_PCLK"});
    end else begin
      int unsigned counted_first;
      int unsigned counted_strobe;
      counted_first  = (3 + 2 * (ended - 2)) * ScanEdges;
      counted_strobe = 3 + 2 * (ended - 2) + 1;
      expect_reg(RegCntWordTck, 32'(2 * ScanEdges), {what, ": CNT_WORD_TCK"});
      if (counted_strobe < meter.we_rise_cycle.size() && counted_first < meter.rises) begin
        expect_reg(RegCntWordPclk,
                   32'(meter.we_rise_cycle[counted_strobe] - meter.rise_cycle[counted_first]), {
                   what, ": CNT_WORD_PCLK of the last counted word against the pins"});
      end
    end
    reg_read(RegStatus, status);
    expect_equal(status[StFifoLsb+:8], 0, {what, ": STATUS FIFO level"});
    expect_bypass_owed(1'b1, {what, ": after ABORT"});
    tb_util_pkg::check(h.safety.count() == 0, $sformatf(
                       "%s: %0d safety violations", what, h.safety.count()));
  endtask

  // After the landing: EXTEST_ENTER (the flash has then programmed the words made, ended of them,
  // and holds exactly those), then a PROGRAM_WORD with polling that makes the two owed reset
  // writes (the flash leaves the bypass), then its four cycles, and programs its word.
  task automatic recover_after_held_abort(input int unsigned ended,
                                          input int unsigned programmed_before, input string what);
    logic [21:0] addr;
    logic [15:0] data;
    int unsigned exits_before;
    int unsigned stray_before;
    string next;
    next = {what, ": the next PROGRAM_WORD"};
    reg_write(RegPollCtrl, 32'h1);
    extest_enter();
    expect_bypass_owed(1'b1, {what, ": after EXTEST_ENTER"});
    tb_util_pkg::check(h.flash.in_bypass && !h.flash.is_busy(), {
                       next, ": the flash not idle in the bypass before it"});
    expect_equal(h.flash.programmed_words - programmed_before, ended, {
                 what, ": flash words programmed"});
    check_flash(what);
    exits_before = h.flash.bypass_exits;
    stray_before = h.flash.stray_bypass_resets;
    h.flash.clear_log();
    exp_clear();
    exp_bypass_reset();
    addr = random_addr_in(random_sector());
    data = 16'($urandom);
    exp_program_word(32'(addr), data);
    meter.clear();
    program_word(addr, data);
    check_log(next);
    expect_we_after_scans(0, 6, next);
    expect_equal(h.flash.bypass_exits - exits_before, 1, {next, ": the flash's bypass exits"});
    expect_equal(h.flash.stray_bypass_resets - stray_before, 0, {
                 next, ": reset writes taken in read mode"});
    expect_reg(RegFault, 32'h0, {next, ": FAULT"});
    expect_reg(RegCntWords, 32'd1, {next, ": CNT_WORDS"});
    expect_bypass_owed(1'b0, {next, ": STATUS[24] after it"});
    tb_util_pkg::check(!h.flash.in_bypass && !h.flash.is_busy(), {
                       next, ": the flash not in read mode after it"});
    expect_parked({"after ", next});
    check_flash(next);
    check_flash_protocol(what);
    tb_util_pkg::check(h.safety.count() == 0, $sformatf(
                       "%s: %0d safety violations", what, h.safety.count()));
  endtask

  // One point: a bypass block of HeldWords words without polling from PRESETn, ABORT delay PCLK
  // cycles after the wait's trigger (HeldTriggerEdges edges before the last rising edge of word
  // aim's data write). Returns the ABORT's offset, the offset of that data write's WE# rising edge
  // and the words made.
  task automatic held_abort_at(input int unsigned aim, input int unsigned delay, output int offset,
                               output int rise_offset, output int unsigned ended);
    string what;
    logic [21:0] start;
    logic [15:0] words[];
    logic [31:0] held_status;
    int unsigned data_pulse;
    int unsigned last_edge;
    int unsigned programmed_before;
    int unsigned pulses;
    longint unsigned abort_cycle;
    longint unsigned status_cycle;
    setup_board(TckDivFigure);
    extest_enter();
    reg_write(RegPollCtrl, 32'h2);
    reg_write(RegIrqStatus, 32'h3);
    expect_bypass_owed(1'b0, "held ABORT: before the block");
    start = random_addr_in(random_sector());
    words = new[HeldWords];
    foreach (words[w]) words[w] = 16'($urandom);
    data_pulse = 3 + 2 * aim + 1;
    last_edge = (data_pulse + 1) * ScanEdges - 1;
    programmed_before = h.flash.programmed_words;
    h.flash.clear_log();
    exp_clear();
    meter.clear();
    reg_write(RegFlashAddr, 32'(start));
    reg_write(RegByteCount, 2 * HeldWords);
    foreach (words[w]) reg_write(RegFifoPush, 32'(words[w]));
    command(OpProgramBlock);
    wait_rises_or_idle(last_edge + 1 - HeldTriggerEdges, "held ABORT: the wait's trigger");
    wait_before_abort(delay);
    command(OpAbort);
    abort_cycle = meter.cycle;
    reg_read(RegStatus, held_status);
    status_cycle = meter.cycle;
    wait_idle(OpTimeout);
    offset = (last_edge < meter.rises) ?
        int'(longint'(abort_cycle) - longint'(meter.rise_cycle[last_edge])) : int'(-1_000_000);
    rise_offset = (data_pulse < meter.we_rise_cycle.size() && last_edge < meter.rises) ?
        int'(longint'(meter.we_rise_cycle[data_pulse]) - longint'(meter.rise_cycle[last_edge])) :
        int'(-1_000_000);
    what =
        $sformatf("word %0d, ABORT %0d cycles from its data write's last rising edge", aim, offset);
    pulses = meter.we_fall_edge.size();
    ended = (pulses >= 3) ? (pulses - 3) / 2 : 0;
    tb_util_pkg::check(offset > -1_000_000 && rise_offset > -1_000_000, {
                       what, ": the aimed data write's last edge or WE# rising edge not seen"});
    // Inside the word command's window (to the cycle before the data write's WE# rising edge) the
    // aimed word's data write ends the block. From that edge on the pins cannot tell whether the
    // next word's first primitive was handed to the driver before the ABORT (its window holds the
    // ABORT to the end of its data write) or not (the ABORT stops at once): either ending.
    if (offset <= rise_offset - 1) begin
      expect_equal(ended, aim + 1, {what, ": words made (inside the window)"});
    end else begin
      tb_util_pkg::check(ended == aim + 1 || ended == aim + 2, $sformatf(
                         "%s: %0d words made from the WE# rising edge on", what, ended));
    end
    tb_util_pkg::check(pulses == 3 + 2 * ended, $sformatf(
                       "%s: %0d WE# pulses, not whole words", what, pulses));
    // Until the ABORT takes effect, STATUS shows the program operation.
    if (ended >= 1 && 3 + 2 * ended - 1 < meter.we_rise_cycle.size() &&
        status_cycle < meter.we_rise_cycle[3+2*ended-1]) begin
      tb_util_pkg::check(held_status[StBusy] && held_status[StOpLsb+:4] == 4'(OpProgramBlock),
                         $sformatf(
                         "%s: STATUS 0x%08h while the ABORT is held, PROGRAM_BLOCK busy expected",
                         what,
                         held_status
                         ));
    end
    if (ended >= 1 && ended <= HeldWords) begin
      expect_held_ending(start, words, ended, abort_cycle, what);
    end
    $display("%s: WE# rose at %0d, %0d words made, landing of %0d edges", what, rise_offset, ended,
             meter.rises - (3 + 2 * ended) * ScanEdges);
    recover_after_held_abort(ended, programmed_before, what);
  endtask

  // A sweep of ABORT offsets on word +held_word (0 by default), each point from PRESETn:
  // +abort_first (default -60), +abort_last (default: the data write's WE# rising edge plus
  // HeldEdgeSlack + 1, as the first point measures it), +abort_step (default 1). The wait that
  // gives an offset is learned from the points run; every target must be reached.
  task automatic test_abort_held_queued();
    int unsigned aim;
    int first;
    int last;
    int step;
    int lag;
    int target;
    int attempts;
    int missing;
    bit last_from_pins;
    int unsigned runs;
    int unsigned with_word;
    int unsigned next_word;
    int rise_seen;
    bit seen[int];
    idle_poll_gap = EntryIdlePollGap;
    if (!$value$plusargs("held_word=%d", aim)) aim = 0;
    if (!$value$plusargs("abort_first=%d", first)) first = HeldFirst;
    last_from_pins = !$value$plusargs("abort_last=%d", last);
    if (last_from_pins) last = first;
    if (!$value$plusargs("abort_step=%d", step)) step = 1;
    tb_util_pkg::check(
        step >= 1 && first <= last && aim + 2 < HeldWords && HeldWords <= FifoDepth, $sformatf(
        "held ABORT: no sweep %0d..%0d step %0d on word %0d", first, last, step, aim));
    if (step < 1) step = 1;
    // A guess to start with: the trigger edges' TCK periods (two ticks of TCK_DIV each) before
    // the last edge, and the bus's lag.
    lag = EntryBusLag + 1 - int'(2 * HeldTriggerEdges * TckDivFigure);
    runs = 0;
    with_word = 0;
    next_word = 0;
    attempts = 0;
    rise_seen = 0;
    target = first;
    while (target <= last) begin
      int delay;
      int offset;
      int rise_offset;
      int unsigned ended;
      if (seen.exists(target) || attempts >= 3) begin
        target += step;
        attempts = 0;
        continue;
      end
      delay = target - lag;
      if (delay < 0) begin
        attempts = 3;
        continue;
      end
      held_abort_at(aim, delay, offset, rise_offset, ended);
      seen[offset] = 1'b1;
      rise_seen = rise_offset;
      if (ended == aim + 1) with_word++;
      else next_word++;
      if (last_from_pins) begin
        last = rise_offset + HeldEdgeSlack + 1;
        last_from_pins = 1'b0;
      end
      lag = offset - delay;
      attempts++;
      runs++;
    end
    missing = 0;
    for (int t = first; t <= last; t += step) if (!seen.exists(t)) missing++;
    tb_util_pkg::check(missing == 0, $sformatf(
                       "held ABORT on word %0d: %0d offsets of %0d..%0d step %0d not reached",
                       aim,
                       missing,
                       first,
                       last,
                       step
                       ));
    $display("held ABORT on word %0d: %0d points, offsets %0d..%0d step %0d, WE# rising at %0d",
             aim, runs, first, last, step, rise_seen);
    $display("held ABORT on word %0d: %0d points ended with the word, %0d with the next word", aim,
             with_word, next_word);
    h.finish(test_name);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Tests: registers, PSLVERR, reset in operation, random.
  // ---------------------------------------------------------------------------------------------
  task automatic test_pslverr_flash();
    logic [31:0] data;
    logic [21:0] addr;
    setup_board(TckDivLean);
    expect_reg(RegEraseCmd, EraseCmdReset, "ERASE_CMD reset");
    expect_reg(RegBypassCmd, BypassCmdReset, "BYPASS_CMD reset");
    expect_reg(RegErasePollMax, Cfg.erase_poll_max_rst, "ERASE_POLL_MAX reset");
    expect_reg(RegPollCtrl, {30'h0, Cfg.bypass_en_rst, Cfg.poll_en_rst}, "POLL_CTRL reset");
    expect_reg(RegCntErasePollTck, 32'h0, "CNT_ERASE_POLL reset");
    expect_bypass_owed(1'b0, "after PRESETn");
    // Bad values, refused with no effect.
    reg_write_refused(RegErasePollMax, 32'h0);
    expect_reg(RegErasePollMax, Cfg.erase_poll_max_rst, "ERASE_POLL_MAX after a refused 0");
    reg_write(RegErasePollMax, 32'h1);
    expect_reg(RegErasePollMax, 32'h1, "ERASE_POLL_MAX of 1");
    reg_write(RegErasePollMax, 32'hFFFF_FFFF);
    expect_reg(RegErasePollMax, 32'hFFFF_FFFF, "ERASE_POLL_MAX of all ones");
    reg_write(RegEraseCmd, 32'hFFFF_FFFF);
    expect_reg(RegEraseCmd, 32'h00FF_FFFF, "ERASE_CMD reserved bits");
    reg_write(RegBypassCmd, 32'hFFFF_FFFF);
    expect_reg(RegBypassCmd, 32'h00FF_FFFF, "BYPASS_CMD reserved bits");
    reg_write(RegPollCtrl, 32'hFFFF_FFFF);
    expect_reg(RegPollCtrl, 32'h3, "POLL_CTRL reserved bits");
    reg_write(RegEraseCmd, EraseCmdReset);
    reg_write(RegBypassCmd, BypassCmdReset);
    reg_write(RegPollCtrl, 32'h1);
    reg_write_refused(RegCntErasePollTck, 32'h0);
    h.apb_read_expect(12'h11C, data, 1'b1);
    h.apb_write_expect(12'h11C, 32'h1, 4'hF, 1'b1);
    h.apb_read_expect(12'h0A8, data, 1'b1);
    // Operation codes above CHIP_ERASE and below ABORT are unknown; a bypass block of 0 bytes.
    for (int op = int'(OpChipErase) + 1; op < int'(OpAbort); op++) command_refused(op_e'(op));
    reg_write(RegPollCtrl, 32'h3);
    reg_write(RegByteCount, 32'h0);
    command_refused(OpProgramBlock);
    reg_write(RegPollCtrl, 32'h1);
    expect_landed("after the refused commands", 1'b0);
    // The erase commands need a parked TAP and no latched fault.
    extest_enter();
    sync_reference();
    h.ref_routines.JTAG_TMS_Clk(1);  // legacy walk to Select-DR
    repeat (LegacyPinLatency + 2) @(posedge h.dut.pclk_i);
    expect_status("legacy walk to Select-DR", 1'b0, TapSelectDr, 1'b1, 1'b0);
    command_refused(OpSectorErase);
    command_refused(OpChipErase);
    command(OpTapReset);
    wait_idle(OpTimeout);
    expect_landed("TAP_RESET from Select-DR", 1'b0);
    at_mid_cycle();
    h.chain.set_tdo_stuck(1'b1, 1'b0);
    reg_write(RegIrOperand, 32'hF);
    command(OpIrScan);
    wait_idle(OpTimeout);
    at_mid_cycle();
    h.chain.set_tdo_stuck(1'b0, 1'b0);
    expect_fault(FaultStuckTdo, OpIrScan, "IR_SCAN with TDO stuck");
    command_refused(OpSectorErase);
    command_refused(OpChipErase);
    clear_fault_and_irq();
    // Writes while an erase runs are refused, ABORT and IRQ_STATUS taken.
    extest_enter();
    h.flash.set_erase_ticks(4000);
    addr = random_addr_in(3);
    reg_write(RegFlashAddr, 32'(addr));
    command(OpSectorErase);
    reg_write_refused(RegErasePollMax, 32'd77);
    reg_write_refused(RegEraseCmd, 32'h0);
    reg_write_refused(RegBypassCmd, 32'h0);
    reg_write_refused(RegPollCtrl, 32'h3);
    command_refused(OpChipErase);
    command_refused(OpSectorErase);
    reg_write(RegIrqStatus, 32'h0);
    wait_idle(OpTimeout);
    expect_reg(RegErasePollMax, 32'hFFFF_FFFF, "ERASE_POLL_MAX after a refused write while busy");
    expect_reg(RegEraseCmd, EraseCmdReset, "ERASE_CMD after a refused write while busy");
    expect_reg(RegPollCtrl, 32'h1, "POLL_CTRL after a refused write while busy");
    expect_reg(RegFault, 32'h0, "erase after the refused writes: FAULT");
    expect_sector_erased(addr);
    check_flash("erase after the refused writes");
    check_flash_protocol("PSLVERR");
    h.finish(test_name);
  endtask

  task automatic test_reset_mid_erase();
    logic [21:0] addr;
    logic [ 7:0] bytes[];
    logic [15:0] words[];
    setup_board(TckDivLean);
    extest_enter();
    // The flash erases on its PCLK timer: it finishes on its own while the block resets.
    at_mid_cycle();
    h.use_tck_timer(1'b0);
    h.flash.set_erase_ticks(200_000);
    h.flash.set_program_ticks(1000);
    reg_write(RegErasePollMax, 32'd5_000_000);
    preload_around(12);
    addr = random_addr_in(12);
    reg_write(RegFlashAddr, 32'(addr));
    meter.clear();
    command(OpSectorErase);
    while (meter.rises < EraseEdges + 2 * ScanEdges + 17) @(posedge h.dut.pclk_i);
    h.reset_dut(int'(ResetCycles));
    expect_landed("after reset in an erase", 1'b0);
    expect_latches_safe("after reset in an erase");
    expect_reg(RegErasePollMax, Cfg.erase_poll_max_rst, "ERASE_POLL_MAX after reset");
    expect_reg(RegEraseCmd, EraseCmdReset, "ERASE_CMD after reset");
    expect_reg(RegBypassCmd, BypassCmdReset, "BYPASS_CMD after reset");
    expect_reg(RegPollCtrl, {30'h0, Cfg.bypass_en_rst, Cfg.poll_en_rst}, "POLL_CTRL after reset");
    expect_reg(RegCntErasePollTck, 32'h0, "CNT_ERASE_POLL after reset");
    expect_reg(RegFault, 32'h0, "FAULT after reset");
    expect_bypass_owed(1'b0, "after reset in an erase");
    wait_pclk(200_000);
    tb_util_pkg::check(!h.flash.is_erasing(), "the flash still erases");
    expect_sector_erased(addr);
    check_flash("erase finished by the part after the block's reset");
    load_board(TckDivLean);
    extest_enter();
    h.flash.set_erase_ticks(20_000);
    erase_and_check_pclk(random_addr_in(13));
    // Reset in a bypass block: STATUS[24] is cleared by PRESETn.
    reg_write(RegPollCtrl, 32'h3);
    bytes = new[8];
    foreach (bytes[k]) bytes[k] = 8'($urandom);
    meter.clear();
    run_block(random_addr_in(14), bytes, 3 + 2, words);
    // PRESETn in the polling, after the strobe (a reset in a strobe cuts WE# short).
    while (meter.we_rise_cycle.size() < 3 + 2) @(posedge h.dut.pclk_i);
    expect_bypass_owed(1'b1, "in the bypass block");
    h.reset_dut(int'(ResetCycles));
    expect_bypass_owed(1'b0, "after reset in the bypass block");
    expect_landed("after reset in the bypass block", 1'b0);
    check_flash_protocol("reset in operation");
    h.finish(test_name);
  endtask

  // An erase on the PCLK timer: the pins and the scoreboard, without the polling-length check.
  task automatic erase_and_check_pclk(input logic [21:0] addr);
    h.flash.clear_log();
    exp_clear();
    exp_erase(32'(addr), 1'b0);
    meter.clear();
    erase(addr, 1'b0);
    check_log("SECTOR_ERASE after reset");
    expect_we_after_scans(0, 6, "SECTOR_ERASE after reset");
    expect_reg(RegCntErasePollTck, meter.rises - EraseEdges, "CNT_ERASE_POLL after reset");
    expect_reg(RegFault, 32'h0, "SECTOR_ERASE after reset: FAULT");
    check_flash("SECTOR_ERASE after reset");
  endtask

  // Random operations against the scoreboard: erases, words, normal and bypass blocks.
  task automatic test_random(input int unsigned ops);
    setup_board(TckDivLean);
    extest_enter();
    for (int unsigned n = 0; n < ops; n++) begin
      int unsigned sector;
      string what;
      sector = $urandom_range(1, 6);
      h.flash.set_erase_ticks($urandom_range(10, 2500));
      h.flash.set_program_ticks($urandom_range(0, 600));
      unique case ($urandom_range(
          0, 9
      ))
        0, 1: begin
          what = $sformatf("random %0d: SECTOR_ERASE", n);
          erase_and_check(random_addr_in(sector), 1'b0, what);
        end
        2: begin
          what = $sformatf("random %0d: CHIP_ERASE", n);
          h.flash.clear_log();
          erase(22'($urandom), 1'b1);
        end
        3, 4, 5: begin
          what = $sformatf("random %0d: PROGRAM_WORD", n);
          program_word(random_addr_in(sector), 16'($urandom));
        end
        6, 7: begin
          what = $sformatf("random %0d: bypass block", n);
          reg_write(RegPollCtrl, 32'h3);
          block_and_check(random_addr_in(sector), $urandom_range(1, 40), 1'b1, what);
        end
        default: begin
          what = $sformatf("random %0d: normal block", n);
          reg_write(RegPollCtrl, 32'h1);
          block_and_check(random_addr_in(sector), $urandom_range(1, 20), 1'b0, what);
        end
      endcase
      expect_reg(RegFault, 32'h0, {what, ": FAULT"});
      check_flash(what);
    end
    check_flash_protocol("random operations");
    expect_parked("after the random operations");
    h.finish(test_name);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Dispatch.
  // ---------------------------------------------------------------------------------------------
  initial begin
    int unsigned ops;
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ops=%d", ops)) ops = 12;
    void'($urandom(seed));
    $display("tb_flash: test %s, seed %0d", test_name, seed);
    unique case (test_name)
      "sector_erase": test_sector_erase();
      "chip_erase": test_chip_erase();
      "erase_poll_timeout": test_erase_poll_timeout();
      "erase_dq5": test_erase_dq5();
      "abort_erase": test_abort_erase();
      "trace_sector_erase": test_trace_erase(1'b0);
      "trace_chip_erase": test_trace_erase(1'b1);
      "bypass_block": test_bypass_block();
      "bypass_word_target": test_bypass_word_target();
      "trace_bypass_block": test_trace_bypass_block();
      "bypass_fault_recovery": test_bypass_fault_recovery();
      "bypass_abort_after_a0": test_bypass_abort_after_a0();
      "abort_window": test_abort_window();
      "trace_abort_window": test_trace_abort_window();
      "abort_window_random": test_abort_window_random(ops);
      "abort_bypass_entry_owed": test_abort_bypass_entry(1'b1);
      "abort_bypass_entry_fresh": test_abort_bypass_entry(1'b0);
      "abort_held_queued": test_abort_held_queued();
      "pslverr_flash": test_pslverr_flash();
      "reset_mid_erase": test_reset_mid_erase();
      "random": test_random(ops);
      default: begin
        tb_util_pkg::check(1'b0, $sformatf("unknown test '%s'", test_name));
        tb_util_pkg::report(test_name);
        $finish;
      end
    endcase
  end

endmodule
