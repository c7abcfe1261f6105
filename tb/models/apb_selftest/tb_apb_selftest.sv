// tb_apb_selftest: the APB BFM against a small behavioural completer written here (registers with
// byte strobes, programmable wait states, PSLVERR on unmapped words): data, strobes, wait states,
// errors, the cable's byte ports, back-to-back timing and concurrent callers.
module tb_apb_selftest;
  timeunit 1ns; timeprecision 1ps;
  import fulcrum_pkg::*;

  localparam realtime ClockPeriod = 2.5;
  localparam int Words = 16;  // mapped words at 0x000 .. 0x03C
  localparam int RandomTransfers = 300;

  logic clk;
  apb_req_t req;
  apb_rsp_t rsp;

  // Completer state.
  logic [31:0] regs[Words];
  int unsigned wait_states;  // PREADY low cycles in each access phase
  int unsigned access_cycles;
  longint unsigned cycle;
  longint unsigned setup_cycle;
  longint unsigned last_completion_cycle;
  longint unsigned back_to_back_gap;  // setup cycle minus the previous completion cycle
  apb_req_t setup_request;
  int unsigned stability_errors;
  int unsigned phase_errors;
  int unsigned completions;
  logic [11:0] last_paddr;
  logic [3:0] last_pstrb;
  logic [31:0] last_pwdata;
  bit last_pwrite;

  // The expected register contents, kept by the test from what it wrote.
  logic [31:0] expected_regs[Words];
  int unsigned seed;

  tb_watchdog #(.MaxCycles(64'd1_000_000)) u_watchdog (.clk_i(clk));

  tb_apb_bfm #(
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) bfm (
      .clk_i(clk),
      .req_o(req),
      .rsp_i(rsp)
  );

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  function automatic bit mapped(logic [11:0] address);
    return address[11:2] < 10'(Words);
  endfunction

  // Response: combinational on the request and the wait-state count, as an APB completer.
  always_comb begin
    rsp = '0;
    if (req.psel && req.penable) begin
      rsp.pready  = (access_cycles >= wait_states);
      rsp.pslverr = rsp.pready && !mapped(req.paddr);
      if (rsp.pready && !req.pwrite && mapped(req.paddr)) rsp.prdata = regs[req.paddr[5:2]];
    end
  end

  always @(posedge clk) begin
    cycle++;
    if (req.psel && !req.penable) begin
      // Setup phase: exactly one cycle, then the access phase.
      setup_cycle = cycle;
      setup_request = req;
      back_to_back_gap = cycle - last_completion_cycle;
      access_cycles = 0;
    end else if (req.psel && req.penable) begin
      if (req.paddr != setup_request.paddr || req.pwrite != setup_request.pwrite ||
          req.pwdata != setup_request.pwdata || req.pstrb != setup_request.pstrb) begin
        stability_errors++;
      end
      if (access_cycles == 0 && cycle != setup_cycle + 1) phase_errors++;
      if (rsp.pready) begin
        if (req.pwrite && mapped(req.paddr)) begin
          for (int lane = 0; lane < 4; lane++) begin
            if (req.pstrb[lane]) regs[req.paddr[5:2]][8*lane+:8] = req.pwdata[8*lane+:8];
          end
        end
        last_paddr = req.paddr;
        last_pstrb = req.pstrb;
        last_pwdata = req.pwdata;
        last_pwrite = req.pwrite;
        last_completion_cycle = cycle;
        completions++;
        access_cycles = 0;
      end else begin
        access_cycles++;
      end
    end
  end

  function automatic void expect_write(logic [11:0] address, logic [31:0] data, logic [3:0] strb);
    if (!mapped(address)) return;
    for (int lane = 0; lane < 4; lane++) begin
      if (strb[lane]) expected_regs[address[5:2]][8*lane+:8] = data[8*lane+:8];
    end
  endfunction

  task automatic checked_write(logic [11:0] address, logic [31:0] data, logic [3:0] strb);
    bfm.write_expect(address, data, strb, !mapped(address));
    expect_write(address, data, strb);
  endtask

  task automatic checked_read(logic [11:0] address);
    logic [31:0] data;
    bfm.read_expect(address, data, !mapped(address));
    if (mapped(address)) begin
      tb_util_pkg::check(
          data == expected_regs[address[5:2]], $sformatf(
          "read 0x%03h: 0x%08h, expected 0x%08h", address, data, expected_regs[address[5:2]]));
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  task automatic test_data_and_strobes();
    for (int word = 0; word < Words; word++) checked_write(12'(4 * word), $urandom, 4'hF);
    for (int word = 0; word < Words; word++) checked_read(12'(4 * word));
    checked_write(12'h008, 32'hAABB_CCDD, 4'b0101);
    checked_read(12'h008);
    checked_write(12'h008, 32'h1122_3344, 4'b1000);
    checked_read(12'h008);
    checked_write(12'h008, 32'h5566_7788, 4'b0000);
    checked_read(12'h008);
    tb_util_pkg::check(last_pstrb == 4'b0000 && !last_pwrite, "read: PSTRB not zero");
  endtask

  task automatic test_wait_states();
    int unsigned settings[4] = '{1, 2, 5, 37};
    foreach (settings[i]) begin
      wait_states = settings[i];
      checked_write(12'h010, $urandom, 4'hF);
      tb_util_pkg::check(bfm.last_wait_states == settings[i], $sformatf(
                         "write with %0d wait states took %0d", settings[i], bfm.last_wait_states));
      checked_read(12'h010);
      tb_util_pkg::check(bfm.last_wait_states == settings[i], "read wait states differ");
    end
    wait_states = 0;
  endtask

  task automatic test_errors();
    bit slverr;
    logic [31:0] data;
    int unsigned errors_before;
    errors_before = bfm.errors_seen;
    checked_write(12'h100, 32'hDEAD_BEEF, 4'hF);
    checked_read(12'hFFC);
    bfm.write(12'h040, 32'h0, 4'hF, slverr);
    tb_util_pkg::check(slverr, "write to an unmapped word: no PSLVERR");
    bfm.read(12'h3C, data, slverr);
    tb_util_pkg::check(!slverr && data == expected_regs[15], "mapped read after errors");
    tb_util_pkg::check(bfm.errors_seen == errors_before + 3, "PSLVERR completions not counted");
  endtask

  task automatic test_byte_ports();
    logic [7:0] value;
    bfm.outb(0, 8'h17);
    tb_util_pkg::check(last_paddr == 12'h000 && last_pstrb == 4'b0001 && last_pwdata[7:0] == 8'h17,
                       "outb(0): wrong address, strobe or lane");
    expect_write(12'h000, 32'h0000_0017, 4'b0001);
    bfm.outb(2, 8'h5A);
    tb_util_pkg::check(
        last_paddr == 12'h002 && last_pstrb == 4'b0100 && last_pwdata[23:16] == 8'h5A,
        "outb(2): wrong address, strobe or lane");
    expect_write(12'h000, 32'h005A_0000, 4'b0100);
    bfm.inb(1, value);
    tb_util_pkg::check(last_paddr == 12'h001 && value == expected_regs[0][15:8], $sformatf(
                       "inb(1): 0x%02h, expected 0x%02h", value, expected_regs[0][15:8]));
    bfm.inb(2, value);
    tb_util_pkg::check(value == 8'h5A, "inb(2): lane 2 not returned");
  endtask

  // Back to back: the next setup phase is in the cycle after the completion.
  task automatic test_back_to_back();
    wait_states = 0;
    checked_write(12'h014, 32'h0000_0001, 4'hF);
    checked_write(12'h018, 32'h0000_0002, 4'hF);
    tb_util_pkg::check(back_to_back_gap == 1, $sformatf(
                       "back-to-back write: setup %0d cycles after the completion", back_to_back_gap
                       ));
    checked_read(12'h014);
    tb_util_pkg::check(back_to_back_gap == 1, "back-to-back read: setup not in the next cycle");
    // Idle after the last transfer.
    @(posedge clk);
    #(0.2);
    tb_util_pkg::check(!req.psel && !req.penable, "bus not idle after the last transfer");
  endtask

  // Two callers at the same time are served one after the other.
  task automatic test_concurrent_callers();
    int unsigned completions_before;
    completions_before = completions;
    fork
      checked_write(12'h01C, 32'hCAFE_0001, 4'hF);
      checked_write(12'h020, 32'hCAFE_0002, 4'hF);
      checked_write(12'h024, 32'hCAFE_0003, 4'hF);
    join
    checked_read(12'h01C);
    checked_read(12'h020);
    checked_read(12'h024);
    tb_util_pkg::check(completions == completions_before + 6, "concurrent callers: lost transfer");
  endtask

  task automatic test_random();
    logic [11:0] address;
    for (int i = 0; i < RandomTransfers; i++) begin
      wait_states = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 6) : 0;
      address = ($urandom_range(0, 15) == 0) ? 12'($urandom) :
          12'(4 * $urandom_range(0, Words - 1));
      if ($urandom_range(0, 1) == 1) checked_write(address, $urandom, 4'($urandom));
      else checked_read(address);
      if ($urandom_range(0, 7) == 0) repeat ($urandom_range(1, 4)) @(posedge clk);
    end
    wait_states = 0;
  endtask

  initial begin
    for (int word = 0; word < Words; word++) begin
      regs[word] = '0;
      expected_regs[word] = '0;
    end
    wait_states = 0;
    access_cycles = 0;
    cycle = 0;
    setup_cycle = 0;
    last_completion_cycle = 0;
    back_to_back_gap = 0;
    setup_request = '0;
    stability_errors = 0;
    phase_errors = 0;
    completions = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (4) @(posedge clk);
    test_data_and_strobes();
    test_wait_states();
    test_errors();
    test_byte_ports();
    test_back_to_back();
    test_concurrent_callers();
    test_random();
    tb_util_pkg::check(stability_errors == 0, $sformatf(
                       "%0d access phases with a changed request", stability_errors));
    tb_util_pkg::check(phase_errors == 0, $sformatf(
                       "%0d setup phases not one cycle long", phase_errors));
    tb_util_pkg::check(completions == bfm.transfers, $sformatf(
                       "completer saw %0d transfers, BFM made %0d", completions, bfm.transfers));
    tb_util_pkg::report("apb_selftest");
    $finish;
  end

endmodule
