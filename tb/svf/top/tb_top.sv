// tb_top: top-level tests of the SVF player: SVF text fed through the PUSH registers and the
// byte-stream port (fast, slow, in bursts), the pin trace compared edge for edge with the
// reference interpreter's, the error registers with its verdict, ABORT and PRESETn in a scan and
// in RUNTEST, the safety monitor on every test, and the targets measured and printed.
// Chain: device 0 (IR 5, nearest TDO), the 201-cell target (IR 4), device 2 (IR 6, no IDCODE).
module tb_top;

  timeunit 1ns; timeprecision 1ps;

  import fulcrum_pkg::*;
  import tb_svf_ref_pkg::*;
  import tb_svf_gen_pkg::*;
  import tb_trace_pkg::*;

  localparam int NumDevices = 3;
  localparam int TargetIndex = 1;
  localparam int DevIrLen[NumDevices] = '{5, 4, 6};
  localparam logic [31:0] DevIdcode[NumDevices] = '{32'h0495_5093, 32'h1234_5093, 32'h0BAD_C0DF};
  localparam bit DevHasIdcode[NumDevices] = '{1'b1, 1'b1, 1'b0};
  localparam int TckDiv = 8;  // tck_div_min: the targets are measured here

  function automatic svf_pkg::svf_cfg_t player_cfg();
    svf_pkg::svf_cfg_t cfg;
    cfg = svf_pkg::SvfCfgDefault;
    cfg.scan.dr_pre_rst = 16'd1;
    cfg.scan.dr_post_rst = 16'd1;
    cfg.scan.ir_pre_rst = 8'd5;
    cfg.scan.ir_len_rst = 8'd4;
    cfg.scan.ir_post_rst = 8'd6;
    cfg.scan.tck_div_rst = 16'(TckDiv);
    return cfg;
  endfunction

  localparam svf_pkg::svf_cfg_t Cfg = player_cfg();
  localparam int BsrLen = int'(Cfg.scan.bsr_len);
  localparam logic [BsrLen-1:0] Mask = Cfg.scan.mask_rst[BsrLen-1:0];
  localparam logic [BsrLen-1:0] Safe = Cfg.scan.safe_rst[BsrLen-1:0];
  localparam logic [BsrLen-1:0] PowerOnLatch = (Safe & Mask) | (BsrLen'(7) << 39);
  localparam realtime PclkHalfPeriod = 1.25;
  localparam realtime ResetDelay = 0.3;

  // Register map (SVF player specification, "Registers").
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegCtrl = 12'h010;
  localparam logic [11:0] RegStatus = 12'h014;
  localparam logic [11:0] RegErrCause = 12'h018;
  localparam logic [11:0] RegErrLine = 12'h01C;
  localparam logic [11:0] RegErrCmd = 12'h020;
  localparam logic [11:0] RegErrBit = 12'h024;
  localparam logic [11:0] RegErrTdoExp = 12'h028;
  localparam logic [11:0] RegErrTdoAct = 12'h02C;
  localparam logic [11:0] RegErrTdoMask = 12'h030;
  localparam logic [11:0] RegCmdCount = 12'h034;
  localparam logic [11:0] RegByteCount = 12'h038;
  localparam logic [11:0] RegTckDiv = 12'h03C;
  localparam logic [11:0] RegCurTckDiv = 12'h040;
  localparam logic [11:0] RegFifoLevel = 12'h044;
  localparam logic [11:0] RegIrqEn = 12'h048;
  localparam logic [11:0] RegIrqStatus = 12'h04C;
  localparam logic [11:0] RegPush = 12'h050;
  localparam logic [11:0] RegPushLast = 12'h054;
  localparam logic [11:0] RegGeomDr = 12'h058;
  localparam logic [11:0] RegUnmapped = 12'h0F0;
  localparam logic [31:0] IdValue = 32'h5356_0001;
  localparam int CtrlStart = 0;
  localparam int CtrlAbort = 1;
  localparam int CtrlClear = 2;
  localparam int CtrlSrc = 8;
  localparam int StRunning = 0;
  localparam int StWaiting = 1;
  localparam int StDone = 2;
  localparam int StError = 3;
  localparam int StLanding = 4;
  localparam int StClamped = 5;
  localparam int StSynced = 6;
  localparam int StStateLsb = 8;

  // Feeding modes.
  typedef enum int {
    FeedPushFast,    // four bytes a write, back to back
    FeedPushSlow,    // one to four lanes a write, gaps between writes
    FeedStreamFast,  // valid every cycle
    FeedStreamSlow,  // valid with random gaps
    FeedStreamBurst  // bursts of bytes with long gaps
  } feed_e;

  logic pclk;
  logic presetn;
  longint unsigned cycle;
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  logic s_valid;
  logic s_ready;
  logic [7:0] s_data;
  logic s_last;
  logic tck;
  logic tms;
  logic tdi;
  logic jtag_oe;
  logic tdo;
  logic irq;
  logic tgt_tck;
  logic tgt_tms;
  logic tgt_tdi;
  logic [BsrLen-1:0] update_latch;
  logic bsr_drive;
  logic bsr_selected;
  logic [BsrLen-1:0] capture_pins;
  logic [21:0] flash_addr;
  logic [15:0] flash_data;
  logic flash_ce_n;
  logic flash_oe_n;
  logic [5:0] gate_pins;
  logic gate_drive;

  initial begin
    pclk = 1'b0;
    presetn = 1'b0;
    cycle = 0;
  end
  always #(PclkHalfPeriod) pclk = ~pclk;
  always @(posedge pclk) cycle++;

  svf_player #(
      .Cfg(Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) dut (
      .pclk_i(pclk),
      .presetn_i(presetn),
      .apb_req_i(apb_req),
      .apb_rsp_o(apb_rsp),
      .s_valid_i(s_valid),
      .s_ready_o(s_ready),
      .s_data_i(s_data),
      .s_last_i(s_last),
      .tck_o(tck),
      .tms_o(tms),
      .tdi_o(tdi),
      .jtag_oe_o(jtag_oe),
      .tdo_i(tdo),
      .irq_o(irq)
  );

  tb_apb_bfm #(
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) bfm (
      .clk_i(pclk),
      .req_o(apb_req),
      .rsp_i(apb_rsp)
  );

  // Board: pull-ups on TMS and TDI, pull-down on TCK.
  assign tgt_tck = jtag_oe & tck;
  assign tgt_tms = jtag_oe ? tms : 1'b1;
  assign tgt_tdi = jtag_oe ? tdi : 1'b1;

  tb_tap_chain #(
      .NumDevices(NumDevices),
      .TargetIndex(TargetIndex),
      .BsrLen(BsrLen),
      .IrLen(DevIrLen),
      .Idcode(DevIdcode),
      .HasIdcode(DevHasIdcode),
      .ExtestOp(Cfg.scan.extest_rst),
      .SampleOp(Cfg.scan.sample_rst),
      .PowerOnLatch(PowerOnLatch)
  ) chain (
      .tck_i(tgt_tck),
      .tms_i(tgt_tms),
      .tdi_i(tgt_tdi),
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
      .flash_data_i(16'h0000),
      .flash_data_oe_i(1'b0),
      .flash_addr_o(flash_addr),
      .flash_data_o(flash_data),
      .flash_ce_n_o(flash_ce_n),
      .flash_oe_n_o(flash_oe_n),
      .capture_pins_o(capture_pins),
      .gate_pins_o(gate_pins),
      .gate_drive_o(gate_drive)
  );

  tb_safety_monitor #(
      .BsrLen(BsrLen),
      .Mask  (Mask),
      .Safe  (Safe)
  ) safety (
      .clk_i(pclk),
      .update_latch_i(update_latch),
      .update_dr_i(chain.update_dr_o),
      .update_shift_i(chain.update_shift_o),
      .bsr_selected_i(bsr_selected)
  );

  tb_trace_recorder rec (
      .tck_i (tgt_tck),
      .tms_i (tgt_tms),
      .tdi_i (tgt_tdi),
      .tdo_i (tdo),
      .we_n_i(1'b1)
  );

  tb_watchdog #(.MaxCycles(64'd60_000_000)) watchdog (.clk_i(pclk));

  // PCLK cycle of every rising edge since the recorder started.
  longint unsigned edge_cycle[$];
  bit recording_times;
  always @(posedge tgt_tck) if (recording_times) edge_cycle.push_back(cycle);

  bit unused_slverr;
  bit check_clamped_at_start;  // play_text reads STATUS right after START: clamped must be 0

  // +monitor=N: every N PCLK cycles, the state of the run (for debugging a hang).
  initial begin
    int period;
    logic [31:0] status;
    logic [31:0] level;
    logic [31:0] bytes;
    if ($value$plusargs("monitor=%d", period)) begin
      forever begin
        repeat (period) @(posedge pclk);
        bfm.read(RegStatus, status, unused_slverr);
        bfm.read(RegFifoLevel, level, unused_slverr);
        bfm.read(RegByteCount, bytes, unused_slverr);
        $display("monitor %0d: STATUS 0x%08h FIFO %0d BYTE_COUNT %0d edges %0d irq %b", cycle,
                 status, level, bytes, rec.edge_count(), irq);
      end
    end
  end
  // Stream-port handshakes, for the throughput figure.
  longint unsigned stream_bytes;
  always @(posedge pclk) if (s_valid === 1'b1 && s_ready === 1'b1) stream_bytes++;

  // ---------------------------------------------------------------------------------------------
  // Register access.
  // ---------------------------------------------------------------------------------------------
  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data,
                           input bit expect_err = 1'b0);
    bfm.write_expect(addr, data, 4'hF, expect_err);
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data);
    bfm.read_expect(addr, data, 1'b0);
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge pclk);
  endtask

  // Wait until the landing is over and the follower is synchronized.
  task automatic wait_landed(input int limit = 200_000);
    logic [31:0] status;
    longint unsigned start;
    start = cycle;
    forever begin
      reg_read(RegStatus, status);
      if (!status[StLanding] && status[StSynced] && !status[StRunning]) break;
      if (cycle - start > longint'(limit)) begin
        tb_util_pkg::check(1'b0, $sformatf(
                           "landing not over after %0d cycles (STATUS 0x%08h)", limit, status));
        break;
      end
      wait_cycles(20);
    end
  endtask

  task automatic reset_dut(input int cycles);
    #(ResetDelay);
    presetn = 1'b0;
    repeat (cycles) @(posedge pclk);
    #(ResetDelay);
    presetn = 1'b1;
    @(posedge pclk);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Feeding text.
  // ---------------------------------------------------------------------------------------------
  bit feed_stop;  // asks a running feeder to stop after its current byte or write
  bit feeding;

  initial begin
    feed_stop = 1'b0;
    feeding = 1'b0;
    check_clamped_at_start = 1'b0;
    s_valid = 1'b0;
    s_data = 8'h00;
    s_last = 1'b0;
    stream_bytes = 0;
    recording_times = 1'b0;
  end

  // Through PUSH and PUSH_LAST: lanes by PSTRB, lane 0 first; a refused push (FIFO too full)
  // took no byte and is repeated.
  task automatic feed_push(input string text, input bit slow, input bit mark_last);
    int at;
    int refused;
    refused = 0;
    at = 0;
    while (at < text.len() && !feed_stop) begin
      int lanes;
      logic [3:0] strb;
      logic [31:0] data;
      bit last;
      bit slverr;
      int lane_list[$];
      lanes = slow ? int'($urandom_range(1, 4)) : 4;
      if (lanes > text.len() - at) lanes = text.len() - at;
      // Any set of lanes: the bytes go in lane order.
      strb = 4'b0000;
      if (slow && lanes < 4) begin
        while ($countones(strb) < lanes) strb[$urandom_range(0, 3)] = 1'b1;
      end else begin
        strb = 4'((1 << lanes) - 1);
      end
      data = $urandom();
      lane_list.delete();
      for (int lane = 0; lane < 4; lane++) if (strb[lane]) lane_list.push_back(lane);
      foreach (lane_list[k]) data[8*lane_list[k]+:8] = text[at+k];
      last = mark_last && (at + lanes == text.len());
      bfm.write(last ? RegPushLast : RegPush, data, strb, slverr);
      if (slverr) begin
        refused++;
        if (refused > 20000) begin
          tb_util_pkg::check(1'b0, $sformatf(
                             "PUSH refused %0d times in a row: the FIFO never drains", refused));
          break;
        end
        wait_cycles(slow ? int'($urandom_range(10, 200)) : 4);
        continue;
      end
      at += lanes;
      if (slow) wait_cycles(int'($urandom_range(0, 60)));
    end
    $display("fed %0d bytes through PUSH (%0d pushes refused while the FIFO was full)", text.len(),
             refused);
  endtask

  // Through the byte-stream port.
  task automatic feed_stream(input string text, input feed_e mode, input bit mark_last);
    int burst;
    burst = 0;
    for (int at = 0; at < text.len() && !feed_stop; at++) begin
      // Inputs change 0.1 ns after the edge that took the previous byte, never in its time step.
      if (mode == FeedStreamSlow && $urandom_range(0, 3) == 0) begin
        #(0.1);
        s_valid = 1'b0;
        wait_cycles(int'($urandom_range(1, 30)));
      end
      if (mode == FeedStreamBurst) begin
        if (burst == 0) begin
          #(0.1);
          s_valid = 1'b0;
          wait_cycles(int'($urandom_range(200, 3000)));
          burst = int'($urandom_range(8, 96));
        end
        burst--;
      end
      #(0.1);
      s_valid = 1'b1;
      s_data  = text[at];
      s_last  = mark_last && (at == text.len() - 1);
      // The byte moves at the rising edge where valid and ready were both high: ready is
      // sampled at the falling edge before it.
      forever begin
        bit ready_seen;
        @(negedge pclk);
        ready_seen = (s_ready === 1'b1);
        @(posedge pclk);
        if (ready_seen || feed_stop) break;
      end
    end
    #(0.1);
    s_valid = 1'b0;
    s_last  = 1'b0;
  endtask

  task automatic feed(input string text, input feed_e mode, input bit mark_last = 1'b1);
    if (text.len() == 0) return;
    case (mode)
      FeedPushFast: feed_push(text, 1'b0, mark_last);
      FeedPushSlow: feed_push(text, 1'b1, mark_last);
      default: feed_stream(text, mode, mark_last);
    endcase
  endtask

  // ---------------------------------------------------------------------------------------------
  // Reference model and comparison.
  // ---------------------------------------------------------------------------------------------
  svf_ref model;
  fol_snap_t bench_snap;  // where the bench's model says the follower is between texts
  int unsigned texts_run;
  int unsigned scan_gap_checks;
  int unsigned scan_gap_max;  // largest PCLK gap between rising edges inside a scan
  int unsigned between_checks;
  int unsigned between_max;
  int unsigned run_checks;

  function automatic void model_init();
    model = new();
    model.max_vector = int'(Cfg.max_vector);
    model.max_ir = int'(Cfg.max_ir);
    model.max_hdr = int'(Cfg.max_hdr);
    model.pclk_hz = 64'(Cfg.pclk_hz);
    model.tck_div_reg = TckDiv;
    model.fol.dr_pre = int'(Cfg.scan.dr_pre_rst);
    model.fol.dr_post = int'(Cfg.scan.dr_post_rst);
    model.fol.ir_pre = int'(Cfg.scan.ir_pre_rst);
    model.fol.ir_len = int'(Cfg.scan.ir_len_rst);
    model.fol.ir_post = int'(Cfg.scan.ir_post_rst);
    for (int c = 0; c < BsrLen; c++) begin
      model.fol.mask[c] = Mask[c];
      model.fol.safe[c] = Safe[c];
    end
    for (int n = 0; n < 4; n++) begin
      model.fol.non_bsr_op[n] = Cfg.scan.non_bsr_op_rst[n];
      model.fol.non_bsr_en[n] = Cfg.scan.non_bsr_en_rst[n];
    end
    bench_snap.state = TapReset;
    bench_snap.synced = 1'b1;
    bench_snap.bsr = 1'b0;
  endfunction

  // The follower model where the bench says the pins are.
  function automatic void model_from_snap(fol_snap_t s);
    model.fol.power_on();
    model.fol.synced = s.synced;
    model.fol.state = s.state;
    model.fol.bsr = s.bsr;
  endfunction

  // Does the player's trace equal expected[0 .. p) followed by the landing from the follower
  // view after edge p? TMS and TDI are compared; TDO is the chain's.
  function automatic bit matches_with_landing(ref trace_t t, input int p);
    bit tms_q[$];
    bit tdi_q[$];
    int image_at[$];
    model.landing(model.snap_before(p), tms_q, tdi_q, image_at);
    if (t.edges.size() != p + tms_q.size()) return 1'b0;
    for (int k = 0; k < p; k++) begin
      if (t.edges[k][TraceTms] !== model.edges[k].tms || t.edges[k][TraceTdi] !== model.edges[k].tdi)
        return 1'b0;
    end
    foreach (tms_q[k]) begin
      if (t.edges[p+k][TraceTms] !== tms_q[k] || t.edges[p+k][TraceTdi] !== tdi_q[k]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // First edge where the player's TMS/TDI differ from the expected trace, or -1.
  function automatic int first_difference(ref trace_t t);
    int n;
    n = (t.edges.size() < model.edges.size()) ? t.edges.size() : model.edges.size();
    for (int k = 0; k < n; k++) begin
      if (t.edges[k][TraceTms] !== model.edges[k].tms || t.edges[k][TraceTdi] !== model.edges[k].tdi)
        return k;
    end
    if (t.edges.size() != model.edges.size()) return n;
    return -1;
  endfunction

  function automatic string edge_text(ref trace_t t, input int k);
    string a;
    string b;
    a = (k < t.edges.size()) ?
        $sformatf("TMS %b TDI %b", t.edges[k][TraceTms], t.edges[k][TraceTdi]) : "none";
    b = (k < model.edges.size()) ? $sformatf(
        "TMS %b TDI %b (command %0d line %0d pos %0d)",
        model.edges[k].tms,
        model.edges[k].tdi,
        model.edges[k].cmd,
        (model.edges[k].cmd >= 0) ? model.cmd_line[model.edges[k].cmd] : 0,
        model.edges[k].pos
    ) : "none";
    return $sformatf("edge %0d: player %s, expected %s", k, a, b);
  endfunction

  // A failed text, with line numbers, for reproduction.
  function automatic void show_text(string text);
    string one;
    int number;
    one = "";
    number = 1;
    $display("---- text of the failed test ----");
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] == "\n") begin
        $display("%4d| %s", number, one);
        one = "";
        number++;
      end else begin
        one = {one, string'(text[i])};
      end
    end
    if (one.len() > 0) $display("%4d| %s", number, one);
    $display("---- end of text ----");
  endfunction

  // The edges around a difference, player and expected, as TMS/TDI pairs.
  function automatic void show_context(ref trace_t t, input int diff);
    string a;
    string b;
    a = "";
    b = "";
    for (int k = (diff > 12) ? diff - 12 : 0; k < diff + 12; k++) begin
      a = {
        a,
        (k < t.edges.size()) ? $sformatf(
            " %b%b", t.edges[k][TraceTms], t.edges[k][TraceTdi]
        ) : " --"
      };
      b = {
        b,
        (k < model.edges.size()) ? $sformatf(
            " %b%b", model.edges[k].tms, model.edges[k].tdi
        ) : " --"
      };
    end
    $display("  from edge %0d, TMS TDI of the player:  %s", (diff > 12) ? diff - 12 : 0, a);
    $display("  from edge %0d, TMS TDI expected:       %s", (diff > 12) ? diff - 12 : 0, b);
  endfunction

  // Timing checks on a trace that followed the expected one up to edge limit.
  function automatic void check_timing(input int limit, input bit text_in_time, input string name);
    // No pause inside a scan: consecutive bits of one scan are 2 TCK_DIV PCLK cycles apart.
    for (int k = 1; k < limit && k < edge_cycle.size(); k++) begin
      if (model.edges[k].pos > 0 && model.edges[k].cmd == model.edges[k-1].cmd) begin
        int unsigned gap;
        gap = int'(edge_cycle[k] - edge_cycle[k-1]);
        scan_gap_checks++;
        if (gap > scan_gap_max) scan_gap_max = gap;
        tb_util_pkg::check(gap == 2 * model.edges[k].tck_div, $sformatf(
                           "%s: %0d PCLK cycles between bits %0d and %0d of a scan (line %0d), expected %0d",
                           name,
                           gap,
                           model.edges[k-1].pos,
                           model.edges[k].pos,
                           model.cmd_line[model.edges[k].cmd],
                           2 * model.edges[k].tck_div
                           ));
      end
    end
    // No pause between consecutive scans when the next statement's text was there in time and
    // short enough to be parsed while the current scan runs (one byte a cycle).
    if (text_in_time) begin
      for (int c = 0; c + 1 < model.cmd_first_edge.size() && c + 1 < model.commands; c++) begin
        int last_edge;
        int next_edge;
        int next_bytes;
        int cur_edges;
        if (!(model.cmd_word[c] inside {"SIR", "SDR"}) || !(model.cmd_word[c+1] inside {"SIR", "SDR"}))
          continue;
        next_edge = model.cmd_first_edge[c+1];
        last_edge = next_edge - 1;
        cur_edges = next_edge - model.cmd_first_edge[c];
        next_bytes = (c + 2 < model.cmd_pos.size()) ? model.cmd_pos[c+2] - model.cmd_pos[c+1] :
            model.cmd_pos[c+1];
        if (next_edge >= limit || next_edge >= edge_cycle.size()) continue;
        if (next_bytes * 2 > cur_edges * 2 * model.edges[last_edge].tck_div) continue;
        if (model.edges[next_edge].tck_div != model.edges[last_edge].tck_div) continue;
        begin
          int unsigned gap;
          gap = int'(edge_cycle[next_edge] - edge_cycle[last_edge]);
          between_checks++;
          if (gap > between_max) between_max = gap;
          tb_util_pkg::check(gap == 2 * model.edges[last_edge].tck_div, $sformatf(
                             "%s: %0d PCLK cycles between the scans of lines %0d and %0d, expected %0d",
                             name,
                             gap,
                             model.cmd_line[c],
                             model.cmd_line[c+1],
                             2 * model.edges[last_edge].tck_div
                             ));
        end
      end
    end
    // RUNTEST: the next edge after the clocks comes no earlier than the minimum time (counted
    // from the edge that reached the run state) and the SCK periods.
    foreach (model.runs[r]) begin
      int next_edge;
      longint unsigned from_cycle;
      longint unsigned need;
      next_edge = model.runs[r].first_edge + int'(model.runs[r].count);
      if (next_edge >= limit || next_edge >= edge_cycle.size()) continue;
      // Already in the run state: the edge before the RUNTEST bounds the start from below, so
      // the check is weaker there (it passes a run shorter by up to that gap).
      if (model.runs[r].reach_edge >= 0) from_cycle = edge_cycle[model.runs[r].reach_edge];
      else if (model.runs[r].first_edge > 0) from_cycle = edge_cycle[model.runs[r].first_edge-1];
      else continue;
      need = model.runs[r].min_cycles;
      if (64'(2 * model.runs[r].tck_div) * (model.runs[r].count + model.runs[r].sck + 1) > need)
        need = 64'(2 * model.runs[r].tck_div) * (model.runs[r].count + model.runs[r].sck + 1);
      run_checks++;
      tb_util_pkg::check(edge_cycle[next_edge] - from_cycle >= need, $sformatf(
                         "%s: RUNTEST of line %0d lasted %0d PCLK cycles, at least %0d expected",
                         name,
                         model.runs[r].line,
                         edge_cycle[next_edge] - from_cycle,
                         need
                         ));
    end
  endfunction

  // The registers at the end of a text against the reference interpreter's verdict: done with
  // the statement and byte counts, end state, clamp and TCK_DIV, or the error and its position.
  task automatic check_end_registers(input string name, input string text,
                                     input logic [31:0] status, input svf_cause_e cause,
                                     input int err_line, input int err_cmd, input int err_pos,
                                     input int err_edge, ref bit tdo_q[$]);
    logic [31:0] value;
    if (cause == CauseNone) begin
      if (!(status[StDone] && !status[StError])) begin
        logic [31:0] cause_reg;
        logic [31:0] line_reg;
        reg_read(RegErrCause, cause_reg);
        reg_read(RegErrLine, line_reg);
        tb_util_pkg::check(1'b0, $sformatf(
                           "%s: STATUS 0x%08h, expected done without error (ERR_CAUSE %0d line %0d)",
                           name,
                           status,
                           cause_reg,
                           line_reg
                           ));
      end
      reg_read(RegCmdCount, value);
      tb_util_pkg::check(value == 32'(model.commands), $sformatf(
                         "%s: CMD_COUNT %0d, expected %0d", name, value, model.commands));
      reg_read(RegByteCount, value);
      tb_util_pkg::check(value == 32'(text.len()), $sformatf(
                         "%s: BYTE_COUNT %0d, expected %0d", name, value, text.len()));
      tb_util_pkg::check(status[StStateLsb+:4] == 4'(model.end_state), $sformatf(
                         "%s: TAP state %0d at the end, expected %s",
                         name,
                         status[StStateLsb+:4],
                         model.end_state.name()
                         ));
      tb_util_pkg::check(
          status[StClamped] == (model.clamps != 0), $sformatf(
          "%s: STATUS.clamped %0d, expected %0d", name, status[StClamped], model.clamps != 0));
      reg_read(RegCurTckDiv, value);
      tb_util_pkg::check(value == 32'(model.edges.size() ? model.final_tck_div() : TckDiv),
                         $sformatf(
                         "%s: CUR_TCK_DIV %0d, expected %0d", name, value, model.final_tck_div()));
    end else begin
      tb_util_pkg::check(status[StError] && !status[StDone], $sformatf(
                         "%s: STATUS 0x%08h, expected error", name, status));
      reg_read(RegErrCause, value);
      tb_util_pkg::check(
          value == 32'(cause), $sformatf(
          "%s: ERR_CAUSE %0d, expected %0d (%s)", name, value, cause, cause_name(cause)));
      reg_read(RegErrLine, value);
      tb_util_pkg::check(
          value == ((cause == CauseAbort) ? 0 : 32'(err_line)), $sformatf(
          "%s: ERR_LINE %0d, expected %0d", name, value, (cause == CauseAbort) ? 0 : err_line));
      reg_read(RegErrCmd, value);
      tb_util_pkg::check(
          value == ((cause == CauseAbort) ? 0 : 32'(err_cmd + 1)), $sformatf(
          "%s: ERR_CMD %0d, expected %0d", name, value, (cause == CauseAbort) ? 0 : err_cmd + 1));
      reg_read(RegErrBit, value);
      tb_util_pkg::check(
          value == ((cause == CauseTdoMismatch) ? 32'(err_pos) : 0), $sformatf(
          "%s: ERR_BIT %0d, expected %0d", name, value, (cause == CauseTdoMismatch) ? err_pos : 0));
      if (cause == CauseTdoMismatch) check_tdo_words(name, err_edge, tdo_q);
    end
  endtask

  // Play one text and check the trace, the verdict and the registers. interrupt: 0 none,
  // 1 ABORT after abort_edges edges, 2 PRESETn after abort_edges edges.
  task automatic play_text(input string name, input string text, input feed_e mode,
                           input bit text_first, input int interrupt = 0,
                           input int abort_edges = 0);
    trace_t t;
    bit tdo_q[$];
    svf_cause_e cause;
    int err_line;
    int err_cmd;
    int err_pos;
    int err_edge;
    int lo;
    int hi;
    int found;
    logic [31:0] status;
    logic [31:0] value;
    int unsigned safety_before;
    int stop_edge;
    bit done_seen;
    longint unsigned start_cycle;
    int prefix_len;
    int unsigned failed_before;
    failed_before = tb_util_pkg::checks_failed;
    texts_run++;
    safety_before = safety.count();
    model_from_snap(bench_snap);
    model.compile(text, bench_snap);
    // The player's run.
    edge_cycle.delete();
    recording_times = 1'b1;
    rec.start();
    reg_write(RegIrqStatus, 32'h3);
    reg_write(RegIrqEn, 32'h3);
    reg_write(RegCtrl, 32'((mode >= FeedStreamFast) ? 1 : 0) << CtrlSrc);
    // Text first: as much as the FIFO holds goes in before START (the lexer reads only while
    // running), the rest after it.
    prefix_len = text_first ? ((text.len() < int'(Cfg.fifo_depth)) ? text.len() :
                               int'(Cfg.fifo_depth)) : 0;
    if (prefix_len > 0) feed(text.substr(0, prefix_len - 1), mode, prefix_len == text.len());
    start_cycle = cycle;
    reg_write(RegCtrl, (32'((mode >= FeedStreamFast) ? 1 : 0) << CtrlSrc) | (32'h1 << CtrlStart));
    if (check_clamped_at_start) begin
      reg_read(RegStatus, status);
      tb_util_pkg::check(!status[StClamped], $sformatf(
                         "%s: STATUS 0x%08h right after START, expected clamped 0", name, status));
    end
    stop_edge = -1;
    feed_stop = 1'b0;
    feeding   = 1'b1;
    fork
      begin
        if (prefix_len < text.len()) feed(text.substr(prefix_len, text.len() - 1), mode);
        feeding = 1'b0;
      end
    join_none
    if (interrupt != 0) begin
      while (!(int'(rec.edge_count()) >= abort_edges || irq === 1'b1)) @(posedge pclk);
      stop_edge = int'(rec.edge_count());
      if (interrupt == 1) begin
        reg_write(RegCtrl,
                  (32'((mode >= FeedStreamFast) ? 1 : 0) << CtrlSrc) | (32'h1 << CtrlAbort));
      end else begin
        reset_dut(4);
      end
    end
    // End: IRQ (done or error), or after a reset the resync landing.
    done_seen = 1'b0;
    begin
      longint unsigned wait_start;
      wait_start = cycle;
      if (interrupt == 2) begin
        wait_cycles(50);
        done_seen = 1'b1;
      end else begin
        while (irq !== 1'b1 && cycle - wait_start < 64'd20_000_000) @(posedge pclk);
        done_seen = (irq === 1'b1);
      end
    end
    // Stop the feeder (an error leaves text unread); it ends after its current byte or write.
    feed_stop = 1'b1;
    while (feeding) @(posedge pclk);
    feed_stop = 1'b0;
    s_valid   = 1'b0;
    s_last    = 1'b0;
    tb_util_pkg::check(done_seen, {name, ": no IRQ (done or error) within the cycle budget"});
    wait_landed();
    rec.stop();
    recording_times = 1'b0;
    rec.get(t);
    // TDO is the text's only while the player's pins followed the expected trace.
    begin
      int follow;
      follow = first_difference(t);
      if (follow < 0) follow = t.edges.size();
      for (int k = 0; k < follow; k++) tdo_q.push_back(t.edges[k][TraceTdo]);
    end
    cause = model.verdict(tdo_q, err_line, err_cmd, err_pos, err_edge);
    if (interrupt == 1 && stop_edge < err_edge) cause = CauseAbort;
    if (interrupt == 2 && stop_edge < err_edge) cause = CauseNone;
    // Expected landing windows: ABORT or PRESETn just after the edges seen then; a TDO mismatch
    // right after its edge; a guard trip after the guarded edge (one more edge may have left);
    // a parser error while the statement two before it still runs, up to the last edge.
    lo = 0;
    hi = -1;
    case (cause)
      CauseTdoMismatch: begin
        lo = err_edge + 1;
        hi = err_edge + 1;
      end
      CauseGuardTrip: begin
        lo = err_edge + 1;
        hi = err_edge + 2;
      end
      CauseAbort: begin
        lo = stop_edge;
        hi = stop_edge + 2;
      end
      CauseNone: begin
        if (interrupt == 2) begin
          lo = stop_edge;
          hi = stop_edge + 1;
        end
      end
      default: begin
        // The parser runs one descriptor ahead; statements without edges take no descriptor,
        // so the executor may still be in the second edge-making statement before the error.
        int with_edges;
        with_edges = 0;
        lo = 0;
        for (int j = err_cmd - 1; j >= 0; j--) begin
          int next_first;
          next_first = (j + 1 < model.cmd_first_edge.size()) ? model.cmd_first_edge[j+1] :
              model.edges.size();
          if (next_first > model.cmd_first_edge[j]) with_edges++;
          if (with_edges == 2) begin
            lo = model.cmd_first_edge[j];
            break;
          end
        end
        hi = model.edges.size();
      end
    endcase
    found = -1;
    if (cause == CauseNone && interrupt != 2) begin
      int diff;
      diff = first_difference(t);
      tb_util_pkg::check(diff < 0, {name, ": ", (diff < 0) ? "" : edge_text(t, diff)});
      if (diff >= 0) show_context(t, diff);
      if (diff < 0) found = model.edges.size();
    end else if (interrupt == 2) begin
      // PRESETn: the expected edges up to the reset, then the resync landing (UNKNOWN).
      for (int p = lo; p <= hi && p <= model.edges.size(); p++) begin
        bit tms_q[$];
        bit tdi_q[$];
        int image_at[$];
        fol_snap_t unknown;
        bit ok;
        unknown.synced = 1'b0;
        unknown.state = TapReset;
        unknown.bsr = 1'b0;
        model.landing(unknown, tms_q, tdi_q, image_at);
        ok = (t.edges.size() == p + tms_q.size());
        for (int k = 0; ok && k < p; k++) begin
          if (t.edges[k][TraceTms] !== model.edges[k].tms ||
              t.edges[k][TraceTdi] !== model.edges[k].tdi)
            ok = 1'b0;
        end
        foreach (tms_q[k]) begin
          if (ok && (t.edges[p+k][TraceTms] !== tms_q[k] || t.edges[p+k][TraceTdi] !== tdi_q[k]))
            ok = 1'b0;
        end
        if (ok) begin
          found = p;
          break;
        end
      end
      tb_util_pkg::check(found >= 0, $sformatf(
                         "%s: trace of %0d edges is not the text's first %0d..%0d edges and the resync landing (%s)",
                         name,
                         t.edges.size(),
                         lo,
                         hi,
                         edge_text(
                             t, first_difference(t)
                         )
                         ));
    end else begin
      for (int p = hi; p >= lo; p--) begin
        if (p <= model.edges.size() && matches_with_landing(t, p)) begin
          found = p;
          break;
        end
      end
      tb_util_pkg::check(found >= 0, $sformatf(
                         "%s: trace of %0d edges is not the text's first %0d..%0d edges and a landing (%s)",
                         name,
                         t.edges.size(),
                         lo,
                         hi,
                         edge_text(
                             t, first_difference(t)
                         )
                         ));
    end
    if (found >= 0) check_timing(found, mode inside {FeedPushFast, FeedStreamFast}, name);
    // Registers against the verdict.
    reg_read(RegStatus, status);
    if (interrupt == 2) begin
      reg_read(RegErrCause, value);
      tb_util_pkg::check(value == 0, $sformatf("%s: ERR_CAUSE %0d after PRESETn", name, value));
      tb_util_pkg::check(!status[StError] && !status[StDone], $sformatf(
                         "%s: STATUS 0x%08h after PRESETn", name, status));
    end else begin
      check_end_registers(name, text, status, cause, err_line, err_cmd, err_pos, err_edge, tdo_q);
    end
    if (tb_util_pkg::checks_failed != failed_before) show_text(text);
    tb_util_pkg::check(safety.count() == safety_before, $sformatf(
                       "%s: %0d safety violations", name, safety.count() - safety_before));
    $display("%s: %0d edges, %0d statements, verdict %s line %0d, %0d PCLK cycles", name,
             t.edges.size(), model.commands, cause_name(cause), err_line, cycle - start_cycle);
    // Back to idle for the next text.
    if (interrupt != 2) begin
      if (cause != CauseNone) reg_write(RegCtrl, 32'h1 << CtrlClear);
      reg_write(RegIrqStatus, 32'h3);
    end
    if (cause == CauseNone && interrupt != 2 && model.end_state inside {TapReset, TapIdle}) begin
      bench_snap = model.fol.snap();
      bench_snap.state = model.end_state;
    end else if (cause == CauseNone && interrupt != 2) begin
      // Pause-DR or Pause-IR: START needs a parked TAP; ABORT while idle lands.
      rec.start();
      reg_write(RegCtrl, 32'h1 << CtrlAbort);
      wait_cycles(10);
      wait_landed();
      rec.stop();
      bench_snap.state = TapReset;
      bench_snap.synced = 1'b1;
      bench_snap.bsr = 1'b0;
    end else begin
      bench_snap.state = TapReset;
      bench_snap.synced = 1'b1;
      bench_snap.bsr = 1'b0;
    end
    reg_read(RegStatus, status);
    tb_util_pkg::check(status[StStateLsb+:4] == 4'(bench_snap.state) && status[StSynced], $sformatf(
                       "%s: follower in state %0d afterwards, expected %s",
                       name,
                       status[StStateLsb+:4],
                       bench_snap.state.name()
                       ));
  endtask

  // ERR_TDO_EXP, ERR_TDO_ACT and ERR_TDO_MASK: the 32 positions ending at the mismatch.
  task automatic check_tdo_words(input string name, input int err_edge, ref bit tdo_q[$]);
    logic [31:0] exp_word;
    logic [31:0] act_word;
    logic [31:0] mask_word;
    logic [31:0] model_exp;
    logic [31:0] model_act;
    logic [31:0] model_mask;
    model_exp  = '0;
    model_act  = '0;
    model_mask = '0;
    for (int j = 0; j < 32; j++) begin
      int k;
      k = err_edge - j;
      if (k >= 0 && model.edges[k].pos >= 0 && model.edges[k].cmd == model.edges[err_edge].cmd) begin
        model_exp[31-j]  = model.edges[k].exp_tdo;
        model_act[31-j]  = tdo_q[k];
        model_mask[31-j] = model.edges[k].cmp;
      end
    end
    reg_read(RegErrTdoExp, exp_word);
    reg_read(RegErrTdoAct, act_word);
    reg_read(RegErrTdoMask, mask_word);
    tb_util_pkg::check(mask_word == model_mask, $sformatf(
                       "%s: ERR_TDO_MASK 0x%08h, expected 0x%08h", name, mask_word, model_mask));
    tb_util_pkg::check(
        ((exp_word ^ model_exp) & model_mask) == 0, $sformatf(
        "%s: ERR_TDO_EXP 0x%08h, expected 0x%08h under the mask", name, exp_word, model_exp));
    tb_util_pkg::check(act_word == model_act, $sformatf(
                       "%s: ERR_TDO_ACT 0x%08h, expected 0x%08h", name, act_word, model_act));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Tests.
  // ---------------------------------------------------------------------------------------------
  task automatic run_case(input string case_name, input feed_e mode, input bit text_first);
    string text;
    bit ok;
    svf_cause_e exp_cause;
    int exp_line;
    text = read_text(case_path(case_name), ok);
    tb_util_pkg::check(ok, {case_name, ": file not readable"});
    if (!ok) return;
    ok = case_expectation(text, exp_cause, exp_line);
    tb_util_pkg::check(ok, {case_name, ": no expectation on the first line"});
    play_text({case_name, " (", mode.name(), ")"}, text, mode, text_first);
  endtask

  // Lexer throughput: a long text of comments and white space, offered on the stream port every
  // cycle; the bytes taken per cycle once the FIFO is full is the lexer's rate.
  task automatic measure_throughput();
    string text;
    longint unsigned first_cycle;
    longint unsigned bytes_before;
    longint unsigned taken;
    longint unsigned cycles_spent;
    text = "";
    for (int k = 0; k < 120; k++) text = {text, "! a comment line of text that the lexer skips\n"};
    text = {text, "STATE IDLE;\n"};
    model_from_snap(bench_snap);
    model.compile(text, bench_snap);
    reg_write(RegIrqStatus, 32'h3);
    reg_write(RegIrqEn, 32'h3);
    reg_write(RegCtrl, 32'h1 << CtrlSrc);
    reg_write(RegCtrl, (32'h1 << CtrlSrc) | (32'h1 << CtrlStart));
    fork
      feed_stream(text, FeedStreamFast, 1'b1);
      begin
        wait_cycles(Cfg.fifo_depth * 2 + 50);
        first_cycle  = cycle;
        bytes_before = stream_bytes;
        wait_cycles(4000);
        taken = stream_bytes - bytes_before;
        cycles_spent = cycle - first_cycle;
      end
    join
    while (irq !== 1'b1) @(posedge pclk);
    $display("lexer throughput: %0d bytes in %0d PCLK cycles (target one byte per cycle)", taken,
             cycles_spent);
    tb_util_pkg::check(
        taken == cycles_spent, $sformatf(
        "lexer throughput %0d bytes in %0d cycles, target one a cycle", taken, cycles_spent));
    reg_write(RegIrqStatus, 32'h3);
    bench_snap.state = TapIdle;
  endtask

  task automatic pslverr_cases();
    logic [31:0] value;
    reg_write(RegIrqEn, 32'h3);
    reg_read(RegId, value);
    tb_util_pkg::check(value == IdValue, $sformatf("ID 0x%08h, expected 0x%08h", value, IdValue));
    bfm.read_expect(RegUnmapped, value, 1'b1);
    reg_write(RegUnmapped, 32'h0, 1'b1);
    reg_write(RegId, 32'h0, 1'b1);
    reg_write(RegCtrl, 32'h3, 1'b1);  // START and ABORT at once
    reg_write(RegTckDiv, 32'(Cfg.scan.tck_div_min - 1), 1'b1);
    reg_write(RegCtrl, 32'h1 << CtrlSrc);
    bfm.write_expect(RegPush, 32'h2020_2020, 4'hF, 1'b1);  // PUSH with SRC = 1
    reg_write(RegCtrl, 32'h0);
    // START while running.
    reg_write(RegCtrl, 32'h1 << CtrlStart);
    reg_write(RegCtrl, 32'h1 << CtrlStart, 1'b1);
    reg_write(RegCtrl, 32'h1 << CtrlClear, 1'b1);
    reg_write(RegGeomDr, 32'h0001_0001, 1'b1);
    reg_write(RegCtrl, 32'h1 << CtrlSrc, 1'b1);  // SRC change while running
    // End the text: PUSH_LAST with one byte.
    bfm.write_expect(RegPushLast, 32'h0000_000A, 4'h1, 1'b0);
    while (irq !== 1'b1) @(posedge pclk);
    reg_read(RegStatus, value);
    tb_util_pkg::check(value[StDone] && !value[StError], $sformatf(
                       "empty text: STATUS 0x%08h, expected done", value));
    reg_write(RegIrqStatus, 32'h3);
  endtask

  // CTRL written with byte lanes disabled. The player is an APB4 slave (SVF player
  // specification, "Block diagram" and "Pins"): PSTRB selects the byte lanes of PWDATA that a
  // write updates, so START, ABORT and CLEAR (lane 0) and SRC (lane 1) change only with their
  // lane. A CPU byte store reaches CTRL with its byte copied to every lane.
  task automatic ctrl_lane_cases();
    // STATUS bits an action would set: running (START), done, error, landing active (ABORT).
    localparam logic [31:0] StActions = (32'h1 << StRunning) | (32'h1 << StDone) |
        (32'h1 << StError) | (32'h1 << StLanding);
    logic [31:0] value;
    logic [31:0] status;
    trace_t t;
    bit landed;
    reg_write(RegIrqStatus, 32'h3);
    reg_write(RegIrqEn, 32'h3);
    reg_read(RegCtrl, value);
    tb_util_pkg::check(value == 32'h0, $sformatf("CTRL 0x%08h at rest, expected 0", value));
    rec.start();
    // A byte store of 0x01 to CTRL + 1: SRC becomes 1, the START bit of the disabled lane 0 is
    // not taken.
    bfm.write_expect(RegCtrl, 32'h0101_0101, 4'b0010, 1'b0);
    reg_read(RegStatus, status);
    tb_util_pkg::check(
        (status & StActions) == 0, $sformatf(
        "STATUS 0x%08h after a write of lane 1 only, expected no action taken", status));
    reg_read(RegCtrl, value);
    tb_util_pkg::check(value == (32'h1 << CtrlSrc), $sformatf(
                       "CTRL 0x%08h after a byte store of 0x01 to CTRL + 1, expected SRC 1", value
                       ));
    // SRC 1, then a write of lane 0 only with PWDATA 0: SRC is kept.
    bfm.write_expect(RegCtrl, 32'h0000_0000, 4'b0001, 1'b0);
    reg_read(RegCtrl, value);
    tb_util_pkg::check(value == (32'h1 << CtrlSrc), $sformatf(
                       "CTRL 0x%08h after a write of lane 0 only, expected SRC kept at 1", value));
    // Lane 1 enabled with PWDATA 0: SRC 0.
    bfm.write_expect(RegCtrl, 32'h0000_0000, 4'b0010, 1'b0);
    reg_read(RegCtrl, value);
    tb_util_pkg::check(value == 32'h0, $sformatf(
                       "CTRL 0x%08h after a write of 0 to lane 1, expected SRC 0", value));
    // CLEAR in the disabled lane 0: the FIFO keeps the bytes pushed before it.
    bfm.write_expect(RegPush, 32'h2020_2020, 4'hF, 1'b0);
    wait_cycles(10);
    reg_read(RegFifoLevel, value);
    tb_util_pkg::check(value == 32'd4, $sformatf("FIFO_LEVEL %0d after a PUSH of 4 bytes", value));
    bfm.write_expect(RegCtrl, 32'h0000_0004, 4'b1110, 1'b0);
    wait_cycles(10);
    reg_read(RegFifoLevel, value);
    tb_util_pkg::check(value == 32'd4, $sformatf(
                       "FIFO_LEVEL %0d after CLEAR in a disabled lane, expected 4 (no CLEAR)", value
                       ));
    // START and ABORT in the disabled lane 0: no action written, so neither an error for two
    // actions nor an action; ABORT alone in the disabled lane 0 starts no landing.
    bfm.write_expect(RegCtrl, 32'h0000_0003, 4'b1110, 1'b0);
    bfm.write_expect(RegCtrl, 32'h0202_0202, 4'b0010, 1'b0);
    wait_cycles(400);
    reg_read(RegStatus, status);
    tb_util_pkg::check(
        (status & StActions) == 0, $sformatf(
        "STATUS 0x%08h after START, ABORT or CLEAR in a disabled lane, expected no action", status
        ));
    reg_read(RegCtrl, value);
    tb_util_pkg::check(value == 32'h0, $sformatf(
                       "CTRL 0x%08h after writes of lane 1 with bit 8 low, expected SRC 0", value));
    rec.stop();
    rec.get(t);
    tb_util_pkg::check(
        t.edges.size() == 0, $sformatf(
        "%0d TCK edges after CTRL writes with lane 0 disabled, expected none", t.edges.size()));
    // CLEAR in lane 0 with bit 8 set in the disabled lane 1: the FIFO is emptied, SRC stays 0.
    bfm.write_expect(RegCtrl, 32'h0000_0104, 4'b0001, 1'b0);
    wait_cycles(10);
    reg_read(RegFifoLevel, value);
    tb_util_pkg::check(value == 32'd0, $sformatf(
                       "FIFO_LEVEL %0d after CLEAR in lane 0, expected 0", value));
    reg_read(RegCtrl, value);
    tb_util_pkg::check(
        value == 32'h0, $sformatf(
        "CTRL 0x%08h after CLEAR with bit 8 in a disabled lane, expected SRC 0", value));
    // ABORT in lane 0 while idle: the landing runs, from Test-Logic-Reset.
    model.compile("", bench_snap);
    rec.start();
    bfm.write_expect(RegCtrl, 32'h0000_0002, 4'b0001, 1'b0);
    wait_cycles(10);
    wait_landed();
    rec.stop();
    rec.get(t);
    landed = matches_with_landing(t, 0);
    tb_util_pkg::check(
        landed, $sformatf(
        "%0d TCK edges after ABORT in lane 0 while idle, expected the landing", t.edges.size()));
    // Running with SRC 0: an ABORT in lane 0 with bit 8 set in the disabled lane 1 changes no
    // SRC, so it is an ABORT and is taken.
    bfm.write_expect(RegCtrl, 32'h0000_0001, 4'b0001, 1'b0);
    wait_cycles(20);
    reg_read(RegStatus, status);
    tb_util_pkg::check(status[StRunning] && status[StWaiting], $sformatf(
                       "STATUS 0x%08h after START in lane 0, expected running and waiting", status
                       ));
    bfm.write_expect(RegCtrl, 32'h0000_0102, 4'b0001, 1'b0);
    wait_cycles(10);
    reg_read(RegErrCause, value);
    tb_util_pkg::check(
        value == 32'(CauseAbort), $sformatf(
        "ERR_CAUSE %0d after ABORT in lane 0 while running, expected %0d", value, CauseAbort));
    wait_landed();
    reg_read(RegCtrl, value);
    tb_util_pkg::check(value == 32'h0, $sformatf(
                       "CTRL 0x%08h after the ABORT, expected SRC 0", value));
    bfm.write_expect(RegCtrl, 32'h0000_0004, 4'b0001, 1'b0);
    reg_write(RegIrqStatus, 32'h3);
    // SRC 1: a START in lane 0 with PWDATA bit 8 low keeps SRC, and the stream port is ready.
    reg_write(RegCtrl, 32'h1 << CtrlSrc);
    bfm.write_expect(RegCtrl, 32'h0000_0001, 4'b0001, 1'b0);
    wait_cycles(20);
    reg_read(RegStatus, status);
    tb_util_pkg::check(status[StRunning], $sformatf(
                       "STATUS 0x%08h after START in lane 0, expected running", status));
    reg_read(RegCtrl, value);
    tb_util_pkg::check(value == (32'h1 << CtrlSrc), $sformatf(
                       "CTRL 0x%08h after START in lane 0 only, expected SRC kept at 1", value));
    tb_util_pkg::check(s_ready === 1'b1, "s_ready low while running with SRC 1 and the FIFO empty");
    // A byte store of 0x02 to CTRL (ABORT) while running with SRC 1: lane 1 holds 0x02 but is
    // disabled, so no SRC change; the ABORT is taken.
    bfm.write_expect(RegCtrl, 32'h0202_0202, 4'b0001, 1'b0);
    wait_cycles(10);
    reg_read(RegErrCause, value);
    tb_util_pkg::check(value == 32'(CauseAbort), $sformatf(
                       "ERR_CAUSE %0d after a byte store of ABORT while running with SRC 1, expected %0d",
                       value,
                       CauseAbort
                       ));
    wait_landed();
    reg_read(RegCtrl, value);
    tb_util_pkg::check(value == (32'h1 << CtrlSrc), $sformatf(
                       "CTRL 0x%08h after the ABORT, expected SRC 1", value));
    bfm.write_expect(RegCtrl, 32'h0000_0004, 4'b0001, 1'b0);
    reg_write(RegIrqStatus, 32'h3);
    reg_read(RegStatus, status);
    tb_util_pkg::check(!status[StError] && !status[StRunning], $sformatf(
                       "STATUS 0x%08h after CLEAR in lane 0, expected idle", status));
    bench_snap.state = TapReset;
    bench_snap.synced = 1'b1;
    bench_snap.bsr = 1'b0;
  endtask

  // STATUS.clamped is cleared by START (SVF player specification, "Registers") and reports a
  // clamp of the text being played: a text without FREQUENCY after one whose FREQUENCY was
  // clamped starts and ends with clamped 0. TCK_DIV 12; FREQUENCY 1E3 HZ asks for TCK_DIV
  // 200000, clamped to 65535. In the first text the SDR's compare at bit 36 fails under IDCODE
  // (an error while the FREQUENCY after it has been read); in the second it passes, so the text
  // is done with the clamp in effect and ends with clamped 1.
  task automatic clamp_start_cases();
    string after;
    after = "STATE IDLE; RUNTEST 4 TCK;\n";
    reg_write(RegTckDiv, 32'd12);
    model.tck_div_reg = 12;
    play_text("clamp, then TDO mismatch",
              "SDR 64 TDI(0)TDO(0000000000)MASK(1000000000);\nFREQUENCY 1E3 HZ;\n", FeedPushFast,
              1'b1);
    check_clamped_at_start = 1'b1;
    play_text("text after a clamp and an error", after, FeedPushFast, 1'b1);
    check_clamped_at_start = 1'b0;
    play_text("clamp, done", "SDR 64 TDI(0)TDO(1000000000)MASK(1000000000);\nFREQUENCY 1E3 HZ;\n",
              FeedPushFast, 1'b1);
    check_clamped_at_start = 1'b1;
    play_text("text after a clamp", after, FeedPushFast, 1'b1);
    check_clamped_at_start = 1'b0;
    reg_write(RegTckDiv, 32'(TckDiv));
    model.tck_div_reg = TckDiv;
  endtask

  // ---------------------------------------------------------------------------------------------
  // The PUSH staging register and CTRL.SRC (SVF player specification, "Text input"): a PUSH's
  // bytes enter the FIFO one a cycle from the staging register whatever SRC becomes meanwhile;
  // the stream port is ready only with SRC 1 and the staging register empty, so stream bytes
  // follow the pushed ones; a PUSH behind a staged write waits for it, then with SRC 1 completes
  // with PSLVERR and takes no byte.
  // ---------------------------------------------------------------------------------------------
  localparam int StagingWaitMax = 8;  // a staged write drains in four cycles, plus a margin
  localparam int StagingStreamBudget = 50_000;  // PCLK cycles for a stream segment before START

  // What the bench wrote, for the s_ready check at the pins. A write of n bytes taken at rising
  // edge E keeps a byte in the staging register at least until edge E + n - 1 (one byte a cycle
  // leaves it), so no stream byte may move up to that edge; nor while SRC is 0.
  bit staging_watch = 1'b0;
  longint unsigned staged_until_edge = 0;
  bit src_written = 1'b0;  // CTRL.SRC as last written
  bit src_before = 1'b0;  // CTRL.SRC before that write
  longint unsigned src_change_edge = 0;  // rising edge that took the last change of SRC
  int unsigned ready_violations = 0;

  // s_ready is sampled at the falling edge before the rising edge that would move a byte.
  always @(negedge pclk) begin
    if (staging_watch && s_ready === 1'b1) begin
      longint unsigned next_edge;
      bit src_in_cycle;
      next_edge = cycle + 1;
      src_in_cycle = (next_edge > src_change_edge) ? src_written : src_before;
      if (!src_in_cycle || next_edge <= staged_until_edge) begin
        ready_violations++;
        if (ready_violations <= 4) begin
          $display(
              "s_ready high for rising edge %0d with SRC %0d, pushed bytes staged up to edge %0d",
              next_edge, src_in_cycle, staged_until_edge);
        end
      end
    end
  end

  function automatic logic [3:0] staging_strb(input int lanes);
    logic [3:0] strb;
    strb = 4'b0000;
    while ($countones(strb) < lanes) strb[$urandom_range(0, 3)] = 1'b1;
    return strb;
  endfunction

  // One PUSH (PUSH_LAST with last) of the lanes in strb: the bytes text[at] and on, lane 0
  // first; the disabled lanes carry random bytes.
  task automatic staging_push(input string text, input int at, input logic [3:0] strb,
                              input bit last, input bit expect_err);
    logic [31:0] data;
    bit slverr;
    int taken;
    data  = $urandom();
    taken = 0;
    for (int lane = 0; lane < 4; lane++) begin
      if (strb[lane]) begin
        data[8*lane+:8] = text[at+taken];
        taken++;
      end
    end
    bfm.write(last ? RegPushLast : RegPush, data, strb, slverr);
    tb_util_pkg::check(slverr == expect_err, $sformatf(
                       "%s 0x%08h strb %04b: PSLVERR %0d after %0d wait states, expected %0d",
                       last ? "PUSH_LAST" : "PUSH",
                       data,
                       strb,
                       slverr,
                       bfm.last_wait_states,
                       expect_err
                       ));
    if (!slverr && taken > 0 && cycle + longint'(taken) - 1 > staged_until_edge) begin
      staged_until_edge = cycle + longint'(taken) - 1;
    end
  endtask

  task automatic staging_ctrl(input logic [31:0] value);
    bit slverr;
    bfm.write(RegCtrl, value, 4'hF, slverr);
    tb_util_pkg::check(!slverr, $sformatf("CTRL = 0x%08h: PSLVERR", value));
    if (!slverr) begin
      // CLEAR empties the staging register.
      if (value[CtrlClear] && staged_until_edge > cycle) staged_until_edge = cycle;
      if (value[CtrlSrc] != src_written) begin
        src_before = src_written;
        src_written = value[CtrlSrc];
        src_change_edge = cycle;
      end
    end
  endtask

  // Start presenting bytes on the stream port; they move once the player is ready for them.
  task automatic staging_stream(input string text, input feed_e mode, input bit mark_last);
    feeding = 1'b1;
    fork
      begin
        feed_stream(text, mode, mark_last);
        feeding = 1'b0;
      end
    join_none
  endtask

  task automatic staging_stop_feed();
    feed_stop = 1'b1;
    while (feeding) @(posedge pclk);
    feed_stop = 1'b0;
    s_valid   = 1'b0;
    s_last    = 1'b0;
  endtask

  task automatic staging_stream_wait(input string name, output bit ok);
    longint unsigned from;
    from = cycle;
    while (feeding && cycle - from < longint'(StagingStreamBudget)) @(posedge pclk);
    ok = !feeding;
    tb_util_pkg::check(
        ok, $sformatf(
        "%s: the stream port did not take the bytes within %0d cycles", name, StagingStreamBudget));
    if (!ok) staging_stop_feed();
  endtask

  // PCLK cycles the compiled text may take at most: every expected edge and RUNTEST wait twice
  // over, one byte a cycle, and a margin for the parser and the landing.
  function automatic longint unsigned staging_budget(input string text);
    longint unsigned budget;
    budget = 64'd100_000 + 64'(4 * text.len());
    foreach (model.edges[k]) budget += 64'(4 * model.edges[k].tck_div);
    foreach (model.runs[r]) begin
      budget += 2 * model.runs[r].min_cycles;
      budget += 64'(4 * model.runs[r].tck_div) * model.runs[r].sck;
    end
    return budget;
  endfunction

  // CLEAR, SRC 0, the interrupts armed, the text compiled by the model and the recorder started.
  task automatic staging_begin(input string text);
    staging_ctrl(32'h1 << CtrlClear);
    staging_ctrl(32'h0);
    reg_write(RegIrqStatus, 32'h3);
    reg_write(RegIrqEn, 32'h3);
    model_from_snap(bench_snap);
    model.compile(text, bench_snap);
    edge_cycle.delete();
    recording_times = 1'b1;
    rec.start();
  endtask

  // After START: the text ends within its budget; the pins follow the reference interpreter edge
  // for edge, up to its verdict with the chain's TDO and then the landing for an error; and the
  // registers agree, as play_text checks a text played without interruption.
  task automatic staging_finish(input string name, input string text,
                                input longint unsigned start_cycle);
    trace_t t;
    bit tdo_q[$];
    svf_cause_e cause;
    int err_line;
    int err_cmd;
    int err_pos;
    int err_edge;
    int diff;
    int found;
    string where;
    int unsigned failed_before;
    logic [31:0] status;
    logic [31:0] value;
    longint unsigned budget;
    bit done_seen;
    failed_before = tb_util_pkg::checks_failed;
    texts_run++;
    budget = staging_budget(text);
    while (irq !== 1'b1 && cycle - start_cycle < budget) @(posedge pclk);
    done_seen = (irq === 1'b1);
    staging_stop_feed();
    tb_util_pkg::check(done_seen, $sformatf(
                       "%s: no IRQ (done or error) within %0d cycles of START", name, budget));
    if (!done_seen) begin
      reg_read(RegStatus, status);
      reg_read(RegFifoLevel, value);
      $display("%s: STATUS 0x%08h, FIFO_LEVEL %0d at the end of the budget", name, status, value);
      rec.stop();
      recording_times = 1'b0;
      show_text(text);
      return;
    end
    wait_landed();
    rec.stop();
    recording_times = 1'b0;
    rec.get(t);
    // TDO is the text's only while the player's pins followed the expected trace.
    diff = first_difference(t);
    for (int k = 0; k < ((diff < 0) ? t.edges.size() : diff); k++) begin
      tdo_q.push_back(t.edges[k][TraceTdo]);
    end
    cause = model.verdict(tdo_q, err_line, err_cmd, err_pos, err_edge);
    // The texts are free of static errors; a compare or the guard may still stop them.
    tb_util_pkg::check(cause inside {CauseNone, CauseTdoMismatch, CauseGuardTrip}, $sformatf(
                       "%s: the reference interpreter's verdict is %s at line %0d",
                       name,
                       cause_name(
                           cause
                       ),
                       err_line
                       ));
    found = -1;
    if (cause == CauseNone) begin
      tb_util_pkg::check(diff < 0, {name, ": ", (diff < 0) ? "" : edge_text(t, diff)});
      if (diff >= 0) show_context(t, diff);
      else found = model.edges.size();
    end else begin
      // A TDO mismatch lands right after its edge; a guard trip after the guarded edge, or one
      // edge later.
      for (int p = err_edge + ((cause == CauseGuardTrip) ? 2 : 1); p >= err_edge + 1; p--) begin
        if (found < 0 && p <= model.edges.size() && matches_with_landing(t, p)) found = p;
      end
      where = (diff >= 0) ? edge_text(t, diff) : "all expected edges, no landing";
      tb_util_pkg::check(found >= 0, $sformatf(
                         "%s: trace of %0d edges is not the text's first %0d..%0d edges and a landing (%s)",
                         name,
                         t.edges.size(),
                         err_edge + 1,
                         err_edge + ((cause == CauseGuardTrip) ? 2 : 1),
                         where
                         ));
    end
    if (found >= 0) check_timing(found, 1'b0, name);
    reg_read(RegStatus, status);
    check_end_registers(name, text, status, cause, err_line, err_cmd, err_pos, err_edge, tdo_q);
    if (tb_util_pkg::checks_failed != failed_before) show_text(text);
    $display(
        "%s: %0d edges, %0d statements, %0d bytes, verdict %s line %0d, %0d PCLK cycles from START",
        name, t.edges.size(), model.commands, text.len(), cause_name(cause), err_line,
        cycle - start_cycle);
    if (cause != CauseNone) staging_ctrl(32'h1 << CtrlClear);
    reg_write(RegIrqStatus, 32'h3);
    if (cause == CauseNone && model.end_state inside {TapReset, TapIdle}) begin
      bench_snap = model.fol.snap();
      bench_snap.state = model.end_state;
    end else if (cause == CauseNone) begin
      // Pause-DR or Pause-IR: START needs a parked TAP; ABORT while idle lands.
      rec.start();
      reg_write(RegCtrl, (32'(src_written) << CtrlSrc) | (32'h1 << CtrlAbort));
      wait_cycles(10);
      wait_landed();
      rec.stop();
      bench_snap.state = TapReset;
      bench_snap.synced = 1'b1;
      bench_snap.bsr = 1'b0;
    end else begin
      bench_snap.state = TapReset;
      bench_snap.synced = 1'b1;
      bench_snap.bsr = 1'b0;
    end
    reg_read(RegStatus, status);
    tb_util_pkg::check(status[StStateLsb+:4] == 4'(bench_snap.state) && status[StSynced], $sformatf(
                       "%s: follower in state %0d afterwards, expected %s",
                       name,
                       status[StStateLsb+:4],
                       bench_snap.state.name()
                       ));
  endtask

  // End of one case: the s_ready check, and after a failure PRESETn and the resync landing, so
  // that the next case starts from rest.
  task automatic staging_end(input string name, input int unsigned failed_before,
                             input int unsigned violations_before);
    tb_util_pkg::check(ready_violations == violations_before, $sformatf(
                       "%s: s_ready high at %0d rising edges with SRC 0 or a pushed byte staged",
                       name,
                       ready_violations - violations_before
                       ));
    if (tb_util_pkg::checks_failed == failed_before) begin
      $display("%s: passed", name);
      return;
    end
    $display("%s: failed; PRESETn and the resync landing before the next case", name);
    staging_stop_feed();
    rec.stop();
    recording_times = 1'b0;
    staging_watch   = 1'b0;
    reset_dut(4);
    staged_until_edge = 0;
    src_written = 1'b0;
    src_before = 1'b0;
    src_change_edge = cycle;
    wait_landed();
    staging_watch = 1'b1;
    bench_snap.state = TapReset;
    bench_snap.synced = 1'b1;
    bench_snap.bsr = 1'b0;
  endtask

  // A legal text split at random between PUSH writes of one to four lanes and stream segments,
  // SRC switched to 1 by the transfer right after the last PUSH of each group, with the stream
  // bytes presented before or after those PUSHes. Up to fifo_depth - 8 bytes go in before
  // START (the lexer reads nothing until then; SRC may change only while not running); START
  // keeps SRC 1 and the rest comes from the stream port.
  task automatic staging_random_text(input string name, input string text);
    int unsigned failed_before;
    int unsigned violations_before;
    int before_start;
    int at;
    int pushes;
    int segments;
    bit ok;
    longint unsigned start_cycle;
    failed_before = tb_util_pkg::checks_failed;
    violations_before = ready_violations;
    staging_begin(text);
    before_start = int'(Cfg.fifo_depth) - 8;
    if (before_start > text.len()) before_start = text.len();
    before_start = int'($urandom_range(1, before_start));
    at = 0;
    pushes = 0;
    segments = 0;
    ok = 1'b1;
    start_cycle = cycle;
    forever begin
      logic [3:0] strbs[$];
      int push_len;
      int stream_len;
      int writes;
      bit start_now;
      bit early;
      bit ends_text;
      feed_e mode;
      string segment;
      strbs.delete();
      push_len = 0;
      writes   = int'($urandom_range(1, 3));
      for (int w = 0; w < writes && at + push_len < before_start; w++) begin
        int lanes;
        lanes = int'($urandom_range(1, 4));
        if (lanes > before_start - at - push_len) lanes = before_start - at - push_len;
        strbs.push_back(staging_strb(lanes));
        push_len += lanes;
      end
      start_now = (at + push_len >= before_start);
      if (start_now) begin
        stream_len = text.len() - at - push_len;
      end else begin
        stream_len = int'($urandom_range(1, 12));
        if (stream_len > before_start - at - push_len) stream_len = before_start - at - push_len;
      end
      segment = (stream_len > 0) ? text.substr(at + push_len, at + push_len + stream_len - 1) : "";
      mode = ($urandom_range(0, 3) == 0) ? FeedStreamSlow : FeedStreamFast;
      early = ($urandom_range(0, 1) == 1);
      ends_text = (at + push_len + stream_len == text.len());
      if (stream_len > 0 && early) staging_stream(segment, mode, ends_text);
      foreach (strbs[w]) begin
        staging_push(text, at, strbs[w], at + $countones(strbs[w]) == text.len(), 1'b0);
        at += $countones(strbs[w]);
        pushes++;
      end
      if (stream_len > 0 && !early) staging_stream(segment, mode, ends_text);
      if (stream_len > 0) segments++;
      if (start_now) begin
        start_cycle = cycle;
        staging_ctrl((32'h1 << CtrlSrc) | (32'h1 << CtrlStart));
        break;
      end
      staging_ctrl(32'h1 << CtrlSrc);
      staging_stream_wait(name, ok);
      if (!ok) break;
      at += stream_len;
      if (at >= before_start) begin
        // SRC is 1 already: START, and the rest from the stream port.
        if (at < text.len()) staging_stream(text.substr(at, text.len() - 1), FeedStreamFast, 1'b1);
        if (at < text.len()) segments++;
        start_cycle = cycle;
        staging_ctrl((32'h1 << CtrlSrc) | (32'h1 << CtrlStart));
        break;
      end
      staging_ctrl(32'h0);
    end
    $display("%s: %0d bytes, %0d before START, %0d PUSH writes, %0d stream segments", name,
             text.len(), before_start, pushes, segments);
    if (ok) staging_finish(name, text, start_cycle);
    staging_end(name, failed_before, violations_before);
  endtask

  function automatic bit staging_part(input string part, input string name);
    return part == "all" || part == name;
  endfunction

  // +part=NAME runs one case (default all): src_after_push, start_after_push, push_after_src,
  // stream_after_push, stream_level, random (+texts=N, default 3).
  task automatic src_staging_cases(input int unsigned seed);
    string part;
    string text;
    string name;
    int unsigned failed_before;
    int unsigned violations_before;
    longint unsigned start_cycle;
    logic [31:0] value;
    if (!$value$plusargs("part=%s", part)) part = "all";
    tb_util_pkg::check(
        part == "all" || part == "src_after_push" || part == "start_after_push" ||
        part == "push_after_src" || part == "stream_after_push" || part == "stream_level" ||
        part == "random",
        {"unknown +part=", part});
    text = "STATE IDLE;\n";
    src_written = 1'b0;
    src_before = 1'b0;
    src_change_edge = cycle;
    staged_until_edge = 0;
    staging_watch = 1'b1;
    // "STAT", "E ID", then PUSH_LAST "LE;" LF; SRC 1 by the next transfer, with bytes of the
    // last write still staged; START in a write of its own.
    name = "src_after_push";
    if (staging_part(part, name)) begin
      failed_before = tb_util_pkg::checks_failed;
      violations_before = ready_violations;
      staging_begin(text);
      staging_push(text, 0, 4'hF, 1'b0, 1'b0);
      staging_push(text, 4, 4'hF, 1'b0, 1'b0);
      staging_push(text, 8, 4'hF, 1'b1, 1'b0);
      staging_ctrl(32'h1 << CtrlSrc);
      start_cycle = cycle;
      staging_ctrl((32'h1 << CtrlSrc) | (32'h1 << CtrlStart));
      staging_finish(name, text, start_cycle);
      staging_end(name, failed_before, violations_before);
    end
    // The same pushes, then START and SRC 1 in one write while bytes are staged.
    name = "start_after_push";
    if (staging_part(part, name)) begin
      failed_before = tb_util_pkg::checks_failed;
      violations_before = ready_violations;
      staging_begin(text);
      staging_push(text, 0, 4'hF, 1'b0, 1'b0);
      staging_push(text, 4, 4'hF, 1'b0, 1'b0);
      staging_push(text, 8, 4'hF, 1'b1, 1'b0);
      start_cycle = cycle;
      staging_ctrl((32'h1 << CtrlSrc) | (32'h1 << CtrlStart));
      staging_finish(name, text, start_cycle);
      staging_end(name, failed_before, violations_before);
    end
    // "STAT", SRC 1 by the next transfer, then a PUSH of "E ID": it waits for the staging
    // register, a few cycles, and completes with PSLVERR taking no byte. The FIFO then holds
    // "STAT" alone: the rest of the text from the stream port makes the whole text.
    name = "push_after_src";
    if (staging_part(part, name)) begin
      failed_before = tb_util_pkg::checks_failed;
      violations_before = ready_violations;
      staging_begin(text);
      staging_push(text, 0, 4'hF, 1'b0, 1'b0);
      staging_ctrl(32'h1 << CtrlSrc);
      staging_push(text, 4, 4'hF, 1'b0, 1'b1);
      $display("%s: the PUSH with SRC 1 took %0d wait states", name, bfm.last_wait_states);
      tb_util_pkg::check(bfm.last_wait_states <= StagingWaitMax, $sformatf(
                         "%s: the PUSH with SRC 1 took %0d wait states, at most %0d expected",
                         name,
                         bfm.last_wait_states,
                         StagingWaitMax
                         ));
      wait_cycles(10);
      reg_read(RegFifoLevel, value);
      tb_util_pkg::check(value == 32'd4, $sformatf(
                         "%s: FIFO_LEVEL %0d after the refused PUSH, expected 4", name, value));
      if (tb_util_pkg::checks_failed == failed_before) begin
        staging_stream(text.substr(4, text.len() - 1), FeedStreamFast, 1'b1);
        start_cycle = cycle;
        staging_ctrl((32'h1 << CtrlSrc) | (32'h1 << CtrlStart));
        staging_finish(name, text, start_cycle);
      end else begin
        rec.stop();
        recording_times = 1'b0;
      end
      staging_end(name, failed_before, violations_before);
    end
    // The stream port presents "E IDLE;" LF (last) from before the PUSH of "STAT"; SRC 1 by the
    // next transfer, then START: the stream bytes must come after the staged ones.
    name = "stream_after_push";
    if (staging_part(part, name)) begin
      failed_before = tb_util_pkg::checks_failed;
      violations_before = ready_violations;
      staging_begin(text);
      staging_stream(text.substr(4, text.len() - 1), FeedStreamFast, 1'b1);
      wait_cycles(4);
      staging_push(text, 0, 4'hF, 1'b0, 1'b0);
      staging_ctrl(32'h1 << CtrlSrc);
      start_cycle = cycle;
      staging_ctrl((32'h1 << CtrlSrc) | (32'h1 << CtrlStart));
      staging_finish(name, text, start_cycle);
      staging_end(name, failed_before, violations_before);
    end
    // As above, but before START: the lexer reads nothing, so once the stream bytes are in,
    // FIFO_LEVEL counts the four pushed bytes and the eight streamed ones.
    name = "stream_level";
    if (staging_part(part, name)) begin
      bit ok;
      failed_before = tb_util_pkg::checks_failed;
      violations_before = ready_violations;
      staging_begin(text);
      staging_stream(text.substr(4, text.len() - 1), FeedStreamFast, 1'b1);
      wait_cycles(4);
      staging_push(text, 0, 4'hF, 1'b0, 1'b0);
      staging_ctrl(32'h1 << CtrlSrc);
      staging_stream_wait(name, ok);
      wait_cycles(10);
      reg_read(RegFifoLevel, value);
      tb_util_pkg::check(value == 32'(text.len()), $sformatf(
                         "%s: FIFO_LEVEL %0d before START, expected %0d (4 pushed, %0d streamed)",
                         name,
                         value,
                         text.len(),
                         text.len() - 4
                         ));
      start_cycle = cycle;
      staging_ctrl((32'h1 << CtrlSrc) | (32'h1 << CtrlStart));
      staging_finish(name, text, start_cycle);
      staging_end(name, failed_before, violations_before);
    end
    name = "random";
    if (staging_part(part, name)) begin
      svf_gen gen;
      int count;
      if (!$value$plusargs("texts=%d", count)) count = 3;
      gen = new(seed);
      for (int n = 0; n < count; n++) begin
        gen.start = bench_snap;
        text = gen.legal_text(model, int'($urandom_range(2, 6)));
        staging_random_text($sformatf("random split %0d", n), text);
      end
    end
    staging_watch = 1'b0;
  endtask

  initial begin
    string test;
    int unsigned seed;
    int count;
    if (!$value$plusargs("test=%s", test)) test = "cases";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    texts_run = 0;
    scan_gap_checks = 0;
    scan_gap_max = 0;
    between_checks = 0;
    between_max = 0;
    run_checks = 0;
    model_init();
    reset_dut(6);
    wait_landed();
    case (test)
      "case": begin
        string case_name;
        int mode;
        if (!$value$plusargs("case=%s", case_name)) case_name = "legal_commands";
        if (!$value$plusargs("feed=%d", mode)) mode = 0;
        run_case(case_name, feed_e'(mode), mode == 0);
      end
      "cases": begin
        for (int n = 0; n < CaseCount; n++) run_case(CaseNames[n], feed_e'(n % 5), n % 2 == 0);
      end
      "random": begin
        svf_gen gen;
        if (!$value$plusargs("texts=%d", count)) count = 4;
        gen = new(seed);
        for (int n = 0; n < count; n++) begin
          gen.start = bench_snap;
          play_text($sformatf("random %0d", n), gen.legal_text(model, 40), feed_e'((seed + n) % 5),
                    n % 2 == 0);
        end
      end
      "errors": begin
        svf_gen gen;
        gen = new(seed);
        foreach (ErrorCauses[c]) begin
          gen.start = bench_snap;
          play_text($sformatf("error %s", cause_name(ErrorCauses[c])), gen.error_text(
                    model, ErrorCauses[c]), feed_e'((seed + c) % 5), c % 2 == 0);
        end
      end
      "abort_scan": begin
        play_text("abort in a scan", {
                  "HIR 5 TDI (1F);\nTIR 6 TDI (3F);\nSIR 4 TDI (F);\n", "SDR 4000 TDI (0);\n"},
                  FeedPushFast, 1'b1, 1, 40 + int'($urandom_range(0, 3000)));
      end
      "abort_runtest": begin
        play_text("abort in RUNTEST", "STATE IDLE;\nRUNTEST 3000 TCK;\nSTATE RESET;\n",
                  FeedPushFast, 1'b1, 1, 20 + int'($urandom_range(0, 2500)));
        play_text("abort in RUNTEST time", "STATE IDLE;\nRUNTEST 1E-4 SEC;\nSTATE RESET;\n",
                  FeedPushFast, 1'b1, 1, 1);
      end
      "reset_scan": begin
        play_text("PRESETn in a scan", {
                  "HIR 5 TDI (1F);\nTIR 6 TDI (3F);\nSIR 4 TDI (F);\n", "SDR 4000 TDI (0);\n"},
                  FeedStreamFast, 1'b0, 2, 40 + int'($urandom_range(0, 3000)));
      end
      "reset_runtest": begin
        play_text("PRESETn in RUNTEST", "STATE IDLE;\nRUNTEST 3000 TCK;\nSTATE RESET;\n",
                  FeedPushFast, 1'b1, 2, 20 + int'($urandom_range(0, 2500)));
      end
      "targets": begin
        measure_throughput();
        run_case("extest_gate_pins", FeedPushFast, 1'b1);
        run_case("header_trailer", FeedPushFast, 1'b1);
        run_case("persistence", FeedPushFast, 1'b1);
      end
      "pslverr": pslverr_cases();
      "ctrl_lanes": ctrl_lane_cases();
      "clamp_start": clamp_start_cases();
      "src_staging": src_staging_cases(seed);
      default: tb_util_pkg::check(1'b0, {"unknown test ", test});
    endcase
    $display("texts played: %0d", texts_run);
    $display("scan bits checked for pauses: %0d (largest gap %0d PCLK cycles at TCK_DIV %0d)",
             scan_gap_checks, scan_gap_max, TckDiv);
    $display("scan-to-scan gaps checked: %0d (largest %0d PCLK cycles)", between_checks,
             between_max);
    $display("RUNTEST durations checked: %0d", run_checks);
    $display("safety violations: %0d", safety.count());
    tb_util_pkg::check(safety.count() == 0, $sformatf("%0d safety violations", safety.count()));
    tb_util_pkg::check(chain.setup_violations == 0, $sformatf(
                       "%0d TMS/TDI changes at a rising TCK edge", chain.setup_violations));
    tb_util_pkg::report(test);
    $finish;
  end

endmodule
