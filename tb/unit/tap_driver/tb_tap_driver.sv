// tb_tap_driver: unit test of fulcrum_tap_driver against a cycle model of specification 6.1 and
// section 2 (tick grid, holding register, DpLatency start, final fall tick, strobe timing, flush),
// with a behavioural tick source, the pin flops (with a TDI overlay), a TAP chain behind them,
// a datapath that honours the DpLatency contract, directed cases and random traffic.
module tb_tap_driver;
  timeunit 1ns; timeprecision 1ps;
  import fulcrum_pkg::*;

  localparam cfg_t Cfg = CfgDefault;
  localparam realtime ClockPeriod = 2.5;
  localparam int unsigned TickGapMin = int'(Cfg.tck_div_min);
  localparam int unsigned TickGapMaxAll = 24;  // largest tick spacing any phase uses
  // Cycles the driver may take to show idle_o after its last pin change, and to free the
  // holding register after a primitive starts or after it went idle (not figures of the
  // specification: bounds of this test).
  localparam int unsigned IdleSlack = 1;
  localparam int unsigned ReadySlack = 2;
  localparam int unsigned DoneSlack = 2 * TickGapMaxAll + 4;
  localparam int unsigned FlushDoneWindow = 3;  // a flushed primitive may still report done
  localparam int unsigned ChainDrLen = 23;  // the chain model's data register
  localparam int unsigned ChainIrLen = 5;
  localparam int unsigned TmsCountMax = 16;
  localparam int unsigned RandomPrims = 900;

  typedef enum int {
    StreamRandom,
    StreamZeros,
    StreamOnes
  } stream_kind_e;

  typedef enum int {
    OfferChained,   // while the active primitive runs, so it is held at the active one's end
    OfferAfterIdle  // once the driver is idle, after a delay
  } offer_mode_e;

  typedef enum int {
    PhaseNone,
    PhaseLatency,  // taken from idle: waits DpLatency cycles, then the next tick
    PhasePending,  // taken from the holding register: starts at the next tick
    PhaseRunning,  // TMS run, shift or wait in progress
    PhaseStrobe    // strobe after its fall tick
  } phase_e;

  typedef struct {
    prim_t prim;
    stream_kind_e stream;
    offer_mode_e mode;
    int unsigned delay;
    int tag;
  } plan_item_t;

  typedef struct {
    prim_t prim;
    int unsigned id;
    int unsigned stream_base;
    bit start_seen;
    int tag;
  } entry_t;

  typedef struct {
    int unsigned id;
    bit ended;
    bit optional;
    longint unsigned earliest;
    longint unsigned deadline;
    int unsigned edges;
    bit stopped;
  } done_exp_t;

  typedef struct {
    bit   shift_bit;
    logic sampled;
  } rise_rec_t;

  // ---------------------------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------------------------
  logic      clk;
  logic      rst_n;
  logic      tick;
  rt_cfg_t   rt;
  prim_t     prim;
  logic      prim_valid;
  logic      prim_ready;
  logic      flush;
  prim_rsp_t rsp;
  logic      idle;
  pin_req_t  req;
  logic      drive;
  pin_req_t  pins;
  logic      tdo_sync;
  dp_req_t   dp_req;
  logic      dp_tdi;

  fulcrum_tap_driver #(
      .Cfg(Cfg)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .tick_i      (tick),
      .rt_i        (rt),
      .prim_i      (prim),
      .prim_valid_i(prim_valid),
      .prim_ready_o(prim_ready),
      .flush_i     (flush),
      .rsp_o       (rsp),
      .idle_o      (idle),
      .req_o       (req),
      .drive_o     (drive),
      .pins_i      (pins),
      .tdo_i       (tdo_sync),
      .dp_req_o    (dp_req),
      .dp_tdi_i    (dp_tdi)
  );

  initial clk = 1'b0;
  always #(ClockPeriod / 2) clk = ~clk;

  tb_watchdog #(.MaxCycles(64'd3_000_000)) watchdog (.clk_i(clk));

  // ---------------------------------------------------------------------------------------------
  // Testbench state
  // ---------------------------------------------------------------------------------------------
  longint unsigned cyc;  // the cycle the rising-edge block is looking at

  // Stimulus
  plan_item_t plan[$];
  plan_item_t offered[$];
  bit offering;
  longint unsigned next_tick;
  int unsigned tick_gap_lo;
  int unsigned tick_gap_hi;
  bit noise_mode;  // tdo_i random per cycle instead of the chain behind the pins
  int unsigned noise_one_percent;
  bit forcing_on;  // the pin model overlays TDI on shift bits, as the follower does
  pin_req_t legacy;
  bit hold_pins;  // after a flush the pins hold, as while the landing waits
  longint unsigned hold_until;
  int unsigned reset_cycles_left;
  bit flush_request;
  // Bad input (counts outside the specification's ranges, an unused TDI code): the cycle model
  // is off and only the pin-timing invariants, the done count and the return to idle are checked.
  bit model_off;
  int unsigned off_accepted;
  int unsigned off_dones;
  bit tick_prev;
  pin_req_t req_prev;
  logic drive_prev2;

  // Model of the driver
  entry_t act;
  entry_t held;
  bit act_valid;
  bit held_valid;
  phase_e phase;
  longint unsigned act_earliest;
  bit act_started;
  longint unsigned act_first_tick;
  int unsigned edge_idx;
  bit next_is_rise;
  int unsigned edges_made;
  int unsigned wait_count;
  longint unsigned strobe_fall;
  int unsigned strobe_setup;
  int unsigned strobe_width;
  int unsigned strobe_hold;
  bit final_pending;
  longint unsigned last_busy;
  longint unsigned idle_from;
  bit stream_bits[$];
  int unsigned next_id;
  done_exp_t done_q[$];
  longint unsigned flush_window_end;
  int tag_to_id[int];
  int unsigned done_edges[int];
  bit done_stopped[int];

  // Expected outputs of the current cycle, and of the next one while a step runs
  logic cur_tck, cur_tms, cur_tdi, cur_we_n;
  bit   cur_tdi_alt_en;
  logic cur_tdi_alt;
  bit cur_rise, cur_adv, cur_strobe_end;
  logic cur_adv_tdo;
  tdi_src_e cur_adv_src;
  logic nxt_tck, nxt_tms, nxt_tdi, nxt_we_n;
  bit   nxt_tdi_alt_en;
  logic nxt_tdi_alt;
  bit nxt_rise, nxt_adv, nxt_strobe_end;
  logic nxt_adv_tdo;
  tdi_src_e nxt_adv_src;

  // Datapath model
  bit dp_has_stream;
  int unsigned dp_base;
  int unsigned dp_len;
  int unsigned dp_pos;
  longint unsigned dp_last_event;

  // Pins and the chain behind them
  bit force_en;
  logic force_val;
  pin_req_t pins_prev;
  logic drive_prev;
  tap_state_e chain_state;
  logic [ChainDrLen-1:0] chain_dr;
  logic [ChainIrLen-1:0] chain_ir;
  logic tdo_pin;
  logic tdo_s1;
  logic tdo_s2;
  logic tdo_noise;
  rise_rec_t rise_q[$];

  // Statistics (the run must have exercised what it claims)
  int unsigned n_strobe_end;
  int unsigned n_rises;
  int unsigned n_advances;
  int unsigned n_flushes;
  int unsigned n_resets;
  int unsigned n_stopped;
  int unsigned n_chained_starts;
  int unsigned n_chain_tdo_checks;
  int unsigned n_hold_checks;

  assign tdo_sync = noise_mode ? tdo_noise : tdo_s2;

  function automatic void fail(string message);
    tb_util_pkg::check(1'b0, $sformatf("cycle %0d: %s", cyc, message));
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Pin flops (ownership: the driver while drive_o, else hold or the legacy levels)
  // ---------------------------------------------------------------------------------------------
  function automatic pin_req_t pins_next();
    pin_req_t next_pins;
    if (drive) begin
      next_pins = req;
      if (force_en) next_pins.tdi = force_val;
    end else if (hold_pins) begin
      next_pins = pins;
    end else begin
      next_pins = legacy;
    end
    return next_pins;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------------------------
  function automatic bit model_busy(longint unsigned at_cycle);
    return act_valid || held_valid || final_pending || at_cycle <= last_busy;
  endfunction

  function automatic bit model_idle_now();
    return !act_valid && !held_valid && !final_pending && (cyc + 1 > last_busy);
  endfunction

  function automatic bit ready_required(longint unsigned at_cycle);
    if (held_valid) return 1'b0;
    if (act_valid) return act_started && at_cycle >= act_first_tick + ReadySlack;
    if (final_pending) return 1'b0;
    return at_cycle >= idle_from + ReadySlack;
  endfunction

  function automatic longint unsigned strobe_end_cycle();
    return strobe_fall + strobe_setup + strobe_width + strobe_hold;
  endfunction

  function automatic void model_reset();
    act_valid = 1'b0;
    held_valid = 1'b0;
    phase = PhaseNone;
    act_started = 1'b0;
    final_pending = 1'b0;
    done_q.delete();
    rise_q.delete();
    dp_has_stream = 1'b0;
    last_busy = cyc;
    idle_from = cyc + 1;
    force_en = 1'b0;
    offered.delete();
    offering = 1'b0;
    plan.delete();
    cur_tck = PinsReset.tck;
    cur_tms = PinsReset.tms;
    cur_tdi = PinsReset.tdi;
    cur_we_n = 1'b1;
    cur_tdi_alt_en = 1'b0;
    cur_rise = 1'b0;
    cur_adv = 1'b0;
    cur_strobe_end = 1'b0;
    flush_window_end = 0;
  endfunction

  function automatic int done_index(int unsigned id);
    foreach (done_q[i]) if (done_q[i].id == id) return i;
    return -1;
  endfunction

  function automatic void mark_ended(int unsigned id, longint unsigned earliest,
                                     longint unsigned slack, int unsigned edges, bit stopped);
    int index;
    index = done_index(id);
    if (index < 0) return;
    done_q[index].ended = 1'b1;
    done_q[index].earliest = earliest;
    done_q[index].deadline = earliest + slack;
    done_q[index].edges = edges;
    done_q[index].stopped = stopped;
  endfunction

  // TMS and TDI stay; the pins' TDI is accepted too (it differs only under the overlay).
  function automatic void keep_levels_tck_low(pin_req_t pins_now);
    nxt_tck = 1'b0;
    nxt_tdi_alt_en = 1'b1;
    nxt_tdi_alt = pins_now.tdi;
    force_en = 1'b0;
  endfunction

  function automatic void promote_held(longint unsigned at_cycle);
    act = held;
    held_valid = 1'b0;
    phase = PhasePending;
    act_earliest = at_cycle + 1;
    act_started = 1'b0;
  endfunction

  function automatic void end_active(longint unsigned at_cycle, bit stopped);
    mark_ended(act.id, at_cycle + 1, DoneSlack, edges_made, stopped);
    if (stopped) n_stopped++;
    if (held_valid) begin
      promote_held(at_cycle);
    end else begin
      act_valid = 1'b0;
      phase = PhaseNone;
      if (act.prim.kind == PrimTms || act.prim.kind == PrimShift) begin
        final_pending = 1'b1;
      end else begin
        last_busy = (nxt_tck !== cur_tck) ? at_cycle + 1 : at_cycle;
        idle_from = last_busy + 1;
      end
    end
  endfunction

  function automatic void do_fall(pin_req_t pins_now);
    nxt_tck = 1'b0;
    if (act.prim.kind == PrimTms) begin
      nxt_tms = act.prim.tms_bits[edge_idx];
      case (act.prim.tms_tdi)
        TdiZero: nxt_tdi = 1'b0;
        TdiOne:  nxt_tdi = 1'b1;
        default: begin
          nxt_tdi = pins_now.tdi;  // the pins' level
          n_hold_checks++;
        end
      endcase
      force_en = 1'b0;
    end else begin
      nxt_tms   = act.prim.tms_last && (edge_idx == int'(act.prim.count) - 1);
      nxt_tdi   = stream_bits[act.stream_base+edge_idx];
      force_en  = forcing_on && ($urandom_range(0, 3) == 0);
      force_val = 1'($urandom());
    end
  endfunction

  function automatic void do_rise(longint unsigned at_cycle);
    rise_rec_t record;
    bit last;
    bit stopped;
    nxt_tck  = 1'b1;
    nxt_rise = 1'b1;
    edges_made++;
    n_rises++;
    record.shift_bit = (act.prim.kind == PrimShift);
    record.sampled   = tdo_sync;
    rise_q.push_back(record);
    stopped = 1'b0;
    if (act.prim.kind == PrimShift) begin
      nxt_adv = 1'b1;
      nxt_adv_tdo = tdo_sync;
      nxt_adv_src = act.prim.src;
      stopped = act.prim.stop_on_one && (tdo_sync === 1'b1);
    end
    last = (edge_idx == int'(act.prim.count) - 1) || stopped;
    if (last) begin
      end_active(at_cycle, stopped);
    end else begin
      edge_idx++;
      next_is_rise = 1'b0;
    end
  endfunction

  function automatic void start_active(longint unsigned at_cycle, pin_req_t pins_now);
    act_started = 1'b1;
    act_first_tick = at_cycle;
    phase = PhaseRunning;
    edges_made = 0;
    case (act.prim.kind)
      PrimTms, PrimShift: begin
        if (act.prim.kind == PrimShift && !act.start_seen) begin
          fail("a shift made its first tick without dp_req.start");
        end
        edge_idx = 0;
        do_fall(pins_now);
        next_is_rise = 1'b1;
      end
      PrimWait: begin
        wait_count = 1;
        keep_levels_tck_low(pins_now);
        if (act.prim.count <= 1) end_active(at_cycle, 1'b0);
      end
      default: begin  // PrimStrobe
        keep_levels_tck_low(pins_now);
        phase = PhaseStrobe;
        strobe_fall = at_cycle;
        strobe_setup = int'(rt.strobe_setup);
        strobe_width = int'(rt.strobe_width);
        strobe_hold = int'(rt.strobe_hold);
      end
    endcase
  endfunction

  function automatic void handle_tick(longint unsigned at_cycle, pin_req_t pins_now);
    if (final_pending) begin
      // No primitive was held at the last rising edge: one more fall tick, then idle.
      keep_levels_tck_low(pins_now);
      final_pending = 1'b0;
      last_busy = at_cycle + 1;
      idle_from = last_busy + 1;
      if (act_valid && act_earliest < at_cycle + 1) act_earliest = at_cycle + 1;
      return;
    end
    if (!act_valid) return;
    case (phase)
      PhaseLatency, PhasePending: begin
        if (at_cycle >= act_earliest) begin
          if (phase == PhasePending) n_chained_starts++;
          start_active(at_cycle, pins_now);
        end
      end
      PhaseRunning: begin
        if (act.prim.kind == PrimWait) begin
          wait_count++;
          if (wait_count >= int'(act.prim.count)) end_active(at_cycle, 1'b0);
        end else if (next_is_rise) begin
          do_rise(at_cycle);
        end else begin
          do_fall(pins_now);
          next_is_rise = 1'b1;
        end
      end
      default: ;  // ticks during a strobe do nothing
    endcase
  endfunction

  function automatic void strobe_cycle(longint unsigned at_cycle);
    longint unsigned we_low_first;
    longint unsigned we_high;
    we_low_first = strobe_fall + strobe_setup;  // decision cycle: WE# low from the next one
    we_high = we_low_first + strobe_width;
    nxt_we_n = !(at_cycle >= we_low_first && at_cycle < we_high);
    if (at_cycle == we_high) begin
      nxt_strobe_end = 1'b1;
      mark_ended(act.id, at_cycle + 1, strobe_hold + DoneSlack, 0, 1'b0);
    end
    if (at_cycle >= we_high && at_cycle >= strobe_end_cycle()) begin
      if (held_valid) begin
        promote_held(at_cycle);
        // A shift that becomes active at the end of the hold, off the tick grid, is started in
        // the datapath then, so its first TDI bit is due DpLatency cycles later: it takes the
        // first tick after that (as from idle). The specification's "next tick after the hold"
        // holds for the other kinds.
        if (act.prim.kind == PrimShift) act_earliest = at_cycle + 1 + DpLatency;
      end else begin
        act_valid = 1'b0;
        phase = PhaseNone;
        last_busy = (at_cycle > we_high + 1) ? at_cycle : we_high + 1;
        idle_from = last_busy + 1;
      end
    end
  endfunction

  function automatic void handle_flush(longint unsigned at_cycle, output bit stopped);
    bit strobe_continues;
    n_flushes++;
    flush_window_end = at_cycle + FlushDoneWindow;
    strobe_continues = act_valid && phase == PhaseStrobe;
    stopped = !strobe_continues;
    if (held_valid) begin
      int index;
      index = done_index(held.id);
      if (index >= 0) done_q.delete(index);
      held_valid = 1'b0;
    end
    if (strobe_continues) begin
      int index;
      // The strobe completes its width and hold; whether it reports done is not specified.
      index = done_index(act.id);
      if (index >= 0) done_q[index].optional = 1'b1;
    end else begin
      for (int i = done_q.size() - 1; i >= 0; i--) begin
        if (!done_q[i].ended) done_q.delete(i);
        else done_q[i].optional = 1'b1;
      end
      act_valid = 1'b0;
      phase = PhaseNone;
      final_pending = 1'b0;
      force_en = 1'b0;
      last_busy = at_cycle;
      idle_from = at_cycle + 1 + IdleSlack;
    end
  endfunction

  function automatic void accept(longint unsigned at_cycle, pin_req_t pins_after);
    entry_t entry;
    plan_item_t item;
    done_exp_t expectation;
    if (offered.size() == 0) begin
      fail("a primitive was taken that was not offered");
      return;
    end
    item = offered.pop_front();
    offering = 1'b0;
    entry.prim = prim;
    entry.id = next_id++;
    entry.start_seen = 1'b0;
    entry.tag = item.tag;
    entry.stream_base = stream_bits.size();
    if (item.tag >= 0) tag_to_id[item.tag] = entry.id;
    if (prim.kind == PrimShift) begin
      for (int unsigned j = 0; j < prim.count; j++) begin
        case (item.stream)
          StreamZeros: stream_bits.push_back(1'b0);
          StreamOnes: stream_bits.push_back(1'b1);
          default: stream_bits.push_back(1'($urandom()));
        endcase
      end
    end
    expectation.id = entry.id;
    expectation.ended = 1'b0;
    expectation.optional = 1'b0;
    done_q.push_back(expectation);
    if (act_valid) begin
      if (held_valid) fail("a third primitive was taken (one active, one held)");
      held = entry;
      held_valid = 1'b1;
    end else begin
      if (final_pending)
        fail("stimulus: primitive taken between the last rising edge and the final fall tick");
      if (at_cycle <= last_busy) fail("stimulus: primitive taken before the driver went idle");
      act = entry;
      act_valid = 1'b1;
      phase = PhaseLatency;
      act_earliest = at_cycle + 1 + DpLatency;
      act_started = 1'b0;
      // Until its first tick the driver keeps the pins as they are.
      nxt_tck = pins_after.tck;
      nxt_tms = pins_after.tms;
      nxt_tdi = pins_after.tdi;
      nxt_we_n = 1'b1;
      force_en = 1'b0;
    end
  endfunction

  // The shift entry a dp_req.start binds to: the active one before its first tick, or the held
  // one while no shift is active.
  function automatic int dp_start_target();
    if (act_valid && act.prim.kind == PrimShift && !act.start_seen && !act_started) return 0;
    if (held_valid && held.prim.kind == PrimShift && !held.start_seen &&
        !(act_valid && act.prim.kind == PrimShift)) begin
      return 1;
    end
    return -1;
  endfunction

  function automatic void handle_start(longint unsigned at_cycle);
    int target;
    target = dp_start_target();
    if (target < 0) begin
      fail("dp_req.start with no shift waiting to start");
      return;
    end
    if (target == 0) begin
      act.start_seen = 1'b1;
      tb_util_pkg::check(dp_req.src === act.prim.src, $sformatf(
                         "cycle %0d: dp_req.src %s at start, shift src %s",
                         cyc,
                         dp_req.src.name(),
                         act.prim.src.name()
                         ));
      dp_base = act.stream_base;
      dp_len  = int'(act.prim.count);
    end else begin
      held.start_seen = 1'b1;
      tb_util_pkg::check(dp_req.src === held.prim.src, $sformatf(
                         "cycle %0d: dp_req.src %s at start, shift src %s",
                         cyc,
                         dp_req.src.name(),
                         held.prim.src.name()
                         ));
      dp_base = held.stream_base;
      dp_len  = int'(held.prim.count);
    end
    dp_has_stream = 1'b1;
    dp_pos = 0;
    dp_last_event = at_cycle;
  endfunction

  function automatic void handle_done(longint unsigned at_cycle);
    while (done_q.size() != 0 && done_q[0].ended && at_cycle > done_q[0].deadline) begin
      if (!done_q[0].optional) fail($sformatf("done of primitive %0d missing", done_q[0].id));
      void'(done_q.pop_front());
    end
    if (rsp.done !== 1'b1) return;
    // A flushed primitive may or may not report done: skip optional entries that do not match.
    while (done_q.size() > 1 && done_q[0].optional && done_q[0].ended &&
           (rsp.edges != PosW'(done_q[0].edges) || rsp.stopped_on_one != done_q[0].stopped)) begin
      void'(done_q.pop_front());
    end
    if (done_q.size() != 0 && done_q[0].ended && at_cycle >= done_q[0].earliest) begin
      tb_util_pkg::check(
          rsp.edges === PosW'(done_q[0].edges) && rsp.stopped_on_one === done_q[0].stopped,
          $sformatf(
          "cycle %0d: done of primitive %0d edges %0d stopped %b, expected %0d / %b",
          cyc,
          done_q[0].id,
          rsp.edges,
          rsp.stopped_on_one,
          done_q[0].edges,
          done_q[0].stopped
          ));
      done_edges[done_q[0].id]   = rsp.edges;
      done_stopped[done_q[0].id] = rsp.stopped_on_one;
      void'(done_q.pop_front());
    end else if (at_cycle <= flush_window_end) begin
      // a primitive stopped by the flush reporting done
    end else if (done_q.size() != 0 && !done_q[0].ended) begin
      fail($sformatf("done before primitive %0d ended", done_q[0].id));
    end else begin
      fail("done with no primitive ended");
    end
  endfunction

  // Compare the outputs of cycle at_cycle with the model.
  function automatic void compare(longint unsigned at_cycle);
    tb_util_pkg::check(drive === !idle, $sformatf(
                       "cycle %0d: drive_o %b with idle_o %b", cyc, drive, idle));
    if (model_busy(at_cycle)) begin
      tb_util_pkg::check(drive === 1'b1, $sformatf(
                         "cycle %0d: drive_o low while a primitive is due", cyc));
    end else if (at_cycle >= last_busy + 1 + IdleSlack) begin
      tb_util_pkg::check(idle === 1'b1, $sformatf("cycle %0d: idle_o low with nothing to do", cyc));
    end
    if (drive === 1'b1) begin
      tb_util_pkg::check(
          req.tck === cur_tck && req.tms === cur_tms && req.we_n === cur_we_n && req.oe === 1'b1,
          $sformatf(
          "cycle %0d: req tck %b tms %b we_n %b oe %b, expected %b %b %b 1",
          cyc,
          req.tck,
          req.tms,
          req.we_n,
          req.oe,
          cur_tck,
          cur_tms,
          cur_we_n
          ));
      if (req.tdi === cur_tdi) begin
        // as expected
      end else if (cur_tdi_alt_en && req.tdi === cur_tdi_alt) begin
        cur_tdi = cur_tdi_alt;
      end else begin
        fail($sformatf("req tdi %b, expected %b", req.tdi, cur_tdi));
      end
    end
    tb_util_pkg::check(rsp.rise === cur_rise && rsp.strobe_end === cur_strobe_end, $sformatf(
                       "cycle %0d: rise %b strobe_end %b, expected %b %b",
                       cyc,
                       rsp.rise,
                       rsp.strobe_end,
                       cur_rise,
                       cur_strobe_end
                       ));
    tb_util_pkg::check(dp_req.advance === cur_adv, $sformatf(
                       "cycle %0d: dp advance %b, expected %b", cyc, dp_req.advance, cur_adv));
    if (cur_adv && dp_req.advance === 1'b1) begin
      // src is given with start; the datapath keeps it for the shift.
      tb_util_pkg::check(dp_req.tdo === cur_adv_tdo, $sformatf(
                         "cycle %0d: advance tdo %b, expected %b", cyc, dp_req.tdo, cur_adv_tdo));
      n_advances++;
    end
    if (rsp.strobe_end === 1'b1) n_strobe_end++;
    if (held_valid) begin
      tb_util_pkg::check(prim_ready === 1'b0, $sformatf(
                         "cycle %0d: prim_ready high with the holding register full", cyc));
    end else if (ready_required(at_cycle)) begin
      tb_util_pkg::check(prim_ready === 1'b1, $sformatf(
                         "cycle %0d: prim_ready low with the holding register free", cyc));
    end
    handle_done(at_cycle);
    // An advance belongs to the shift before a start in the same cycle.
    if (dp_req.advance === 1'b1) begin
      dp_pos++;
      dp_last_event = at_cycle;
    end
    if (dp_req.start === 1'b1) handle_start(at_cycle);
  endfunction

  // Pin-timing invariants of section 2 and 6.1 that hold for any primitive: TCK changes only in
  // the cycle after a tick, TMS and TDI only with TCK low after a tick, WE# only in a strobe.
  function automatic void check_invariants();
    tb_util_pkg::check(drive === !idle, $sformatf(
                       "cycle %0d: drive_o %b with idle_o %b", cyc, drive, idle));
    if (drive === 1'b1 && drive_prev2 === 1'b1) begin
      if (req.tck !== req_prev.tck) begin
        tb_util_pkg::check(tick_prev === 1'b1, $sformatf(
                           "cycle %0d: TCK changed without a tick", cyc));
      end
      if (req.tms !== req_prev.tms || req.tdi !== req_prev.tdi) begin
        tb_util_pkg::check(tick_prev === 1'b1 && req.tck === 1'b0, $sformatf(
                           "cycle %0d: TMS/TDI changed outside a fall tick", cyc));
      end
      tb_util_pkg::check(req.we_n === 1'b1 && req.oe === 1'b1, $sformatf(
                         "cycle %0d: WE# or OE wrong without a strobe", cyc));
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // The rising-edge block: pins, chain, compare, model step
  // ---------------------------------------------------------------------------------------------
  // A cycle trace of a window of the run, for reading a failure.
  longint unsigned trace_from;
  longint unsigned trace_to;

  always @(posedge clk) begin
    if (cyc + 1 >= trace_from && cyc + 1 <= trace_to) begin
      $display(
          "%s",
          $sformatf(
              {"cycle %0d rst %b tick %b flush %b v/r %b%b kind %s cnt %0d | idle %b req tck %b ",
               "tms %b tdi %b we %b | exp %b %b %b %b | rise %b adv %b start %b done %b se %b | ",
               "phase %s act %b held %b fin %b pins tck %b tdi %b"}, cyc + 1, rst_n, tick, flush,
                prim_valid, prim_ready, prim.kind.name(), prim.count, idle, req.tck, req.tms,
                req.tdi, req.we_n, cur_tck, cur_tms, cur_tdi, cur_we_n, rsp.rise, dp_req.advance,
                dp_req.start, rsp.done, rsp.strobe_end, phase.name(), act_valid, held_valid,
                final_pending, pins.tck, pins.tdi));
    end
  end

  always @(posedge clk) begin
    pin_req_t pins_after;
    logic tck_now, tck_before, tms_eff, tdi_eff;
    bit stopped_now;
    cyc++;
    // The chain behind the pins, on the effective levels (board pull-ups).
    tck_now = pins.oe & pins.tck;
    tck_before = pins_prev.oe & pins_prev.tck;
    tms_eff = pins.oe ? pins.tms : 1'b1;
    tdi_eff = pins.oe ? pins.tdi : 1'b1;
    if (tck_now === 1'b1 && tck_before === 1'b0) begin
      if (rise_q.size() == 0) begin
        if (rst_n && !model_off) fail("a rising edge at the pins that the driver did not launch");
      end else begin
        rise_rec_t record;
        record = rise_q.pop_front();
        if (!noise_mode && record.shift_bit) begin
          tb_util_pkg::check(
              tdo_pin === record.sampled, $sformatf(
              "cycle %0d: TDO at the target %b, sampled %b", cyc, tdo_pin, record.sampled));
          n_chain_tdo_checks++;
        end
      end
      case (chain_state)
        TapCaptureDr: for (int i = 0; i < ChainDrLen; i++) chain_dr[i] = 1'($urandom());
        TapShiftDr: chain_dr = {tdi_eff, chain_dr[ChainDrLen-1:1]};
        TapCaptureIr: chain_ir = {{(ChainIrLen - 2) {1'b0}}, 2'b01};
        TapShiftIr: chain_ir = {tdi_eff, chain_ir[ChainIrLen-1:1]};
        default: ;
      endcase
      chain_state = tap_next(chain_state, tms_eff);
    end
    if (tck_now === 1'b0 && tck_before === 1'b1) begin
      // 1149.1: TDO changes on the falling edge, driven only in the shift states.
      tdo_pin = (chain_state == TapShiftDr) ? chain_dr[0] :
                (chain_state == TapShiftIr) ? chain_ir[0] : 1'b1;
    end
    tdo_s2 <= tdo_s1;
    tdo_s1 <= tdo_pin;
    pins_prev = pins;
    // Hand-over: when the driver stops driving, the legacy registers take the pin levels (TCK
    // low, enable on, STROBE off), so giving the pins back makes no edge.
    if (drive_prev === 1'b1 && drive === 1'b0 && !hold_pins) begin
      legacy = '{tck: 1'b0, tms: pins.tms, tdi: pins.tdi, oe: 1'b1, we_n: 1'b1};
    end
    drive_prev = drive;
    if (!rst_n) begin
      model_reset();
      pins <= PinsReset;
      tb_util_pkg::check(
          idle === 1'b1 && drive === 1'b0 && rsp.done === 1'b0 &&
                         rsp.rise === 1'b0 && rsp.strobe_end === 1'b0 &&
                         dp_req.start === 1'b0 && dp_req.advance === 1'b0,
          $sformatf("cycle %0d: outputs not at their reset values in reset", cyc));
    end else if (model_off) begin
      pins_after = pins_next();
      check_invariants();
      if (prim_valid && prim_ready) begin
        if (offered.size() != 0) void'(offered.pop_front());
        offering = 1'b0;
        off_accepted++;
      end
      if (rsp.done === 1'b1) off_dones++;
      rise_q.delete();
      pins <= pins_after;
    end else begin
      pins_after = pins_next();
      compare(cyc);
      nxt_tck = cur_tck;
      nxt_tms = cur_tms;
      nxt_tdi = cur_tdi;
      nxt_we_n = cur_we_n;
      nxt_tdi_alt_en = 1'b0;
      nxt_tdi_alt = 1'b0;
      nxt_rise = 1'b0;
      nxt_adv = 1'b0;
      nxt_adv_tdo = 1'b0;
      nxt_adv_src = SrcZero;
      nxt_strobe_end = 1'b0;
      stopped_now = 1'b0;
      if (flush) handle_flush(cyc, stopped_now);
      // A flush stops everything at once, including what a tick in the same cycle would do.
      if (tick && !stopped_now) handle_tick(cyc, pins);
      if (act_valid && phase == PhaseStrobe) strobe_cycle(cyc);
      if (prim_valid && prim_ready) accept(cyc, pins_after);
      cur_tck = nxt_tck;
      cur_tms = nxt_tms;
      cur_tdi = nxt_tdi;
      cur_we_n = nxt_we_n;
      cur_tdi_alt_en = nxt_tdi_alt_en;
      cur_tdi_alt = nxt_tdi_alt;
      cur_rise = nxt_rise;
      cur_adv = nxt_adv;
      cur_adv_tdo = nxt_adv_tdo;
      cur_adv_src = nxt_adv_src;
      cur_strobe_end = nxt_strobe_end;
      pins <= pins_after;
    end
    tick_prev = tick;
    req_prev = req;
    drive_prev2 = drive;
  end

  // ---------------------------------------------------------------------------------------------
  // Stimulus: one step per cycle, driven at the falling edge
  // ---------------------------------------------------------------------------------------------
  function automatic prim_t random_prim_fields();
    prim_t value;
    logic [$bits(prim_t)-1:0] fields;
    for (int unsigned i = 0; i < $bits(prim_t); i++) fields[i] = 1'($urandom());
    value = prim_t'(fields);
    value.tms_tdi = tms_tdi_e'($urandom_range(0, 2));
    value.src = tdi_src_e'($urandom_range(0, 7));
    return value;
  endfunction

  function automatic prim_t make_tms(int unsigned count, logic [15:0] bits, tms_tdi_e tdi_mode);
    prim_t value;
    value = random_prim_fields();
    value.kind = PrimTms;
    value.count = PosW'(count);
    value.tms_bits = bits;
    value.tms_tdi = tdi_mode;
    return value;
  endfunction

  function automatic prim_t make_shift(int unsigned count, bit tms_last, bit stop_on_one,
                                       tdi_src_e src = SrcRaw);
    prim_t value;
    value = random_prim_fields();
    value.kind = PrimShift;
    value.count = PosW'(count);
    value.tms_last = tms_last;
    value.stop_on_one = stop_on_one;
    value.src = src;
    return value;
  endfunction

  function automatic prim_t make_strobe();
    prim_t value;
    value = random_prim_fields();
    value.kind = PrimStrobe;
    return value;
  endfunction

  function automatic prim_t make_wait(int unsigned count);
    prim_t value;
    value = random_prim_fields();
    value.kind = PrimWait;
    value.count = PosW'(count);
    return value;
  endfunction

  function automatic void plan_push(prim_t value, offer_mode_e mode = OfferChained,
                                    int unsigned delay = 0, stream_kind_e stream = StreamRandom,
                                    int tag = -1);
    plan_item_t item;
    item.prim = value;
    item.mode = mode;
    item.delay = delay;
    item.stream = stream;
    item.tag = tag;
    plan.push_back(item);
  endfunction

  function automatic bit can_offer_chained(longint unsigned at_cycle, bit tick_now);
    if (!act_valid || !act_started || held_valid || tick_now) return 1'b0;
    if (!ready_required(at_cycle) || prim_ready !== 1'b1) return 1'b0;
    if (phase == PhaseStrobe) return at_cycle + 2 <= strobe_end_cycle();
    return phase == PhaseRunning;
  endfunction

  function automatic bit can_offer_after_idle(longint unsigned at_cycle, int unsigned delay);
    return model_idle_now() && idle === 1'b1 && prim_ready === 1'b1 && !hold_pins &&
        at_cycle >= idle_from + delay;
  endfunction

  function automatic bit flush_allowed();
    // Cases the specification leaves open are not driven: a flush between the last rising
    // edge and the final fall tick, and a flush of a strobe that has not made its fall tick.
    if (offering || final_pending) return 1'b0;
    if (act_valid && act.prim.kind == PrimStrobe && !act_started) return 1'b0;
    return 1'b1;
  endfunction

  function automatic logic dp_tdi_value(longint unsigned at_cycle);
    int unsigned base;
    int unsigned length;
    int unsigned position;
    bit event_now;
    logic value;
    base = dp_base;
    length = dp_len;
    position = dp_pos;
    event_now = 1'b0;
    if (dp_req.start === 1'b1) begin
      int target;
      target = dp_start_target();
      if (target < 0) return 1'($urandom());
      base = (target == 0) ? act.stream_base : held.stream_base;
      length = (target == 0) ? int'(act.prim.count) : int'(held.prim.count);
      position = 0;
      event_now = 1'b1;
    end else if (!dp_has_stream) begin
      return 1'($urandom());
    end else if (dp_req.advance === 1'b1) begin
      position  = dp_pos + 1;
      event_now = 1'b1;
    end
    value = (position < length) ? stream_bits[base+position] : 1'($urandom());
    // Before the bit is due the model shows its complement, so an early read is wrong.
    if (event_now || at_cycle < dp_last_event + DpLatency) return !value;
    return value;
  endfunction

  task automatic step();
    longint unsigned now;
    bit tick_now;
    @(negedge clk);
    now = cyc + 1;
    tdo_noise = ($urandom_range(0, 99) < noise_one_percent);
    if (reset_cycles_left != 0) begin
      rst_n = 1'b0;
      reset_cycles_left--;
      tick = 1'b0;
      flush = 1'b0;
      prim_valid = 1'b0;
      next_tick = now + $urandom_range(TickGapMin, TickGapMin + 6);
      dp_tdi = 1'($urandom());
      return;
    end
    rst_n = 1'b1;
    // Tick source: no tick exactly at the end of a strobe's hold (the specification leaves
    // open whether that tick is already after the hold).
    tick_now = 1'b0;
    if (now >= next_tick) begin
      if (act_valid && phase == PhaseStrobe && now == strobe_end_cycle()) begin
        next_tick = now + 1;
      end else begin
        tick_now  = 1'b1;
        next_tick = now + $urandom_range(tick_gap_lo, tick_gap_hi);
      end
    end
    tick  = tick_now;
    flush = 1'b0;
    if (flush_request && flush_allowed()) begin
      flush = 1'b1;
      flush_request = 1'b0;
      hold_pins = 1'b1;
      hold_until = now + $urandom_range(2, 30);
    end
    if (offering) begin
      prim_valid = 1'b1;
    end else if (model_off) begin
      prim_valid = 1'b0;
      if (plan.size() != 0 && idle === 1'b1 && prim_ready === 1'b1) begin
        prim_valid = 1'b1;
        prim = plan[0].prim;
        offered.push_back(plan[0]);
        void'(plan.pop_front());
        offering = 1'b1;
      end
    end else if (!flush && plan.size() != 0 && ((plan[0].mode == OfferChained && can_offer_chained(
            now, tick_now
        )) || can_offer_after_idle(
            now, plan[0].delay
        ))) begin
      prim_valid = 1'b1;
      prim = plan[0].prim;
      offered.push_back(plan[0]);
      void'(plan.pop_front());
      offering = 1'b1;
    end else begin
      prim_valid = 1'b0;
      prim = random_prim_fields();  // ignored without prim_valid
    end
    // The pins return to the legacy levels (TCK low) some time after a flush, as after the
    // landing; while idle the legacy side moves TMS and TDI.
    if (hold_pins && now >= hold_until && model_idle_now() && idle === 1'b1) begin
      hold_pins = 1'b0;
      legacy = '{tck: 1'b0, tms: pins.tms, tdi: pins.tdi, oe: 1'b1, we_n: 1'b1};
    end
    if (!hold_pins && model_idle_now() && !offering && $urandom_range(0, 15) == 0) begin
      legacy.tms = 1'($urandom());
      legacy.tdi = 1'($urandom());
    end
    dp_tdi = dp_tdi_value(now);
  endtask

  task automatic run_cycles(int unsigned cycles);
    repeat (cycles) step();
  endtask

  task automatic run_until_idle(int unsigned settle = 4);
    int unsigned guard;
    guard = 0;
    while (plan.size() != 0 || offering || !model_idle_now() || idle !== 1'b1 || hold_pins) begin
      step();
      guard++;
      if (guard > 200000) begin
        fail("run_until_idle: the plan did not drain");
        return;
      end
    end
    run_cycles(settle);
  endtask

  task automatic apply_reset(int unsigned cycles);
    reset_cycles_left = cycles;
    n_resets++;
    run_cycles(cycles);
  endtask

  task automatic set_strobe(int unsigned setup, int unsigned width, int unsigned hold);
    rt.strobe_setup = 16'(setup);
    rt.strobe_width = 16'(width);
    rt.strobe_hold  = 16'(hold);
  endtask

  task automatic set_ticks(int unsigned low, int unsigned high);
    tick_gap_lo = low;
    tick_gap_hi = high;
  endtask

  // Step until the model reaches a condition, then flush in the next allowed cycle.
  task automatic flush_when_edge(int unsigned edge_count, bit after_rise);
    int unsigned guard;
    guard = 0;
    while (!(act_valid && act_started && phase == PhaseRunning && edges_made >= edge_count &&
             (!after_rise || next_is_rise == 1'b0))) begin
      step();
      if (++guard > 100000) begin
        fail("flush_when_edge: condition never reached");
        return;
      end
    end
    run_cycles($urandom_range(0, 3));
    flush_request = 1'b1;
    run_until_idle();
  endtask

  task automatic flush_in_strobe(int unsigned offset);
    int unsigned guard;
    guard = 0;
    while (!(act_valid && phase == PhaseStrobe)) begin
      step();
      if (++guard > 100000) begin
        fail("flush_in_strobe: no strobe started");
        return;
      end
    end
    run_cycles(offset);
    flush_request = 1'b1;
    run_until_idle();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------------------------
  task automatic directed_tms_runs();
    // Five TMS-high edges (TDI 1), then every run length with each TDI mode, chained.
    plan_push(make_tms(5, 16'h001F, TdiOne), OfferAfterIdle);
    for (int unsigned count = 1; count <= TmsCountMax; count++) begin
      plan_push(make_tms(count, 16'($urandom()), tms_tdi_e'(count % 3)));
    end
    run_until_idle();
    // The same runs, each from idle.
    for (int unsigned count = 1; count <= TmsCountMax; count++) begin
      plan_push(make_tms(count, 16'($urandom()), tms_tdi_e'((count + 1) % 3)), OfferAfterIdle,
                $urandom_range(0, 12));
      run_until_idle();
    end
  endtask

  // From idle the first tick comes at least DpLatency cycles after the primitive was taken:
  // take it at every offset to the tick grid.
  task automatic directed_latency_from_idle();
    for (int unsigned offset = 0; offset < 12; offset++) begin
      prim_t value;
      case (offset % 4)
        0: value = make_shift(3, 1'b0, 1'b0);
        1: value = make_tms(2, 16'h0002, TdiHold);
        2: value = make_wait(2);
        default: value = make_strobe();
      endcase
      // Wait for a tick, then offer so the primitive is taken offset cycles after it.
      while (!(tick === 1'b1)) step();
      run_cycles(offset);
      plan_push(value, OfferAfterIdle);
      run_until_idle();
    end
  endtask

  task automatic directed_shifts();
    int unsigned counts[] = '{1, 2, 8, 33, 64};
    // DR scan: TMS 1,0,0; SHIFT n with TMS high on the last bit; TMS 1,0.
    foreach (counts[i]) begin
      plan_push(make_tms(3, 16'b001, TdiHold), OfferAfterIdle);
      plan_push(make_shift(counts[i], 1'b1, 1'b0, SrcBsrTemplate));
      plan_push(make_tms(2, 16'b01, TdiHold));
      run_until_idle();
    end
    // Shifts without tms_last, back to back, from idle, one bit.
    plan_push(make_shift(1, 1'b0, 1'b0), OfferAfterIdle);
    plan_push(make_shift(1, 1'b1, 1'b0));
    plan_push(make_shift(7, 1'b0, 1'b0));
    plan_push(make_shift(9, 1'b1, 1'b0));
    run_until_idle();
  endtask

  // Chain fill through the TAP model: flush the DR with zeros, then ones until TDO reads one.
  task automatic directed_stop_on_one();
    int fill_tag;
    noise_mode = 1'b0;
    forcing_on = 1'b0;  // the fill needs the TDI levels of the stream itself
    plan_push(make_tms(5, 16'h001F, TdiOne), OfferAfterIdle);
    plan_push(make_tms(4, 16'b0010, TdiZero));  // Test-Logic-Reset to Shift-DR
    plan_push(make_shift(ChainDrLen + 10, 1'b0, 1'b0, SrcZero), OfferChained, 0, StreamZeros);
    plan_push(make_shift(2 * ChainDrLen, 1'b0, 1'b1, SrcOne), OfferChained, 0, StreamOnes, 100);
    plan_push(make_tms(3, 16'b011, TdiZero));  // Exit1-DR, Update-DR, Run-Test/Idle
    run_until_idle();
    fill_tag = 100;
    if (tag_to_id.exists(fill_tag) && done_edges.exists(tag_to_id[fill_tag])) begin
      tb_util_pkg::check(
          done_edges[tag_to_id[fill_tag]] == ChainDrLen + 1 &&
                         done_stopped[tag_to_id[fill_tag]] == 1'b1,
          $sformatf(
          "chain fill: %0d edges (stopped %b), expected %0d",
          done_edges[tag_to_id[fill_tag]],
          done_stopped[tag_to_id[fill_tag]],
          ChainDrLen + 1
          ));
    end else begin
      fail("chain fill: no done for the fill shift");
    end
    // IR length: Run-Test/Idle to Shift-IR (TMS 1,1,0,0), the same fill in the IR.
    plan_push(make_tms(4, 16'b0011, TdiZero), OfferAfterIdle);
    plan_push(make_shift(ChainIrLen + 8, 1'b0, 1'b0, SrcZero), OfferChained, 0, StreamZeros);
    plan_push(make_shift(3 * ChainIrLen, 1'b1, 1'b1, SrcOne), OfferChained, 0, StreamOnes, 101);
    plan_push(make_tms(8, 16'h00FF, TdiOne));
    run_until_idle();
    if (tag_to_id.exists(101) && done_edges.exists(tag_to_id[101])) begin
      tb_util_pkg::check(
          done_edges[tag_to_id[101]] == ChainIrLen + 1, $sformatf(
          "IR fill: %0d edges, expected %0d", done_edges[tag_to_id[101]], ChainIrLen + 1));
    end else begin
      fail("IR fill: no done for the fill shift");
    end
    // No one within the count: the shift runs to its count, TMS high on its last bit.
    noise_mode = 1'b1;
    noise_one_percent = 0;
    plan_push(make_shift(12, 1'b1, 1'b1), OfferAfterIdle, 0, StreamRandom, 102);
    run_until_idle();
    if (tag_to_id.exists(102) && done_edges.exists(tag_to_id[102])) begin
      tb_util_pkg::check(done_edges[tag_to_id[102]] == 12 && done_stopped[tag_to_id[102]] == 0,
                         "stop_on_one without a one: count edges, not stopped");
    end else begin
      fail("stop_on_one without a one: no done");
    end
    // A one on the very last bit, and ones at random, with TDO random per cycle.
    noise_one_percent = 30;
    for (int unsigned i = 0; i < 12; i++) begin
      plan_push(make_shift($urandom_range(1, 6), 1'($urandom()), 1'b1), OfferChained);
    end
    run_until_idle();
    noise_one_percent = 50;
    noise_mode = 1'b0;
    forcing_on = 1'b1;
  endtask

  task automatic directed_strobes();
    int unsigned setups[] = '{4, 0, 0, 3, 1, 7};
    int unsigned widths[] = '{80, 1, 5, 1, 9, 2};
    int unsigned holds [] = '{4, 0, 0, 7, 1, 3};
    foreach (setups[i]) begin
      set_strobe(setups[i], widths[i], holds[i]);
      set_ticks(i % 2 == 0 ? 20 : TickGapMin, i % 2 == 0 ? 20 : TickGapMin + 3);
      // The bus cycle of specification 6.3: DR scan, then the strobe at the next fall tick.
      plan_push(make_tms(3, 16'b001, TdiHold), OfferAfterIdle);
      plan_push(make_shift(10, 1'b1, 1'b0, SrcBsrWrite));
      plan_push(make_tms(2, 16'b01, TdiHold));
      plan_push(make_strobe());
      plan_push(make_strobe());
      plan_push(make_tms(3, 16'b001, TdiHold));
      plan_push(make_wait(2));
      plan_push(make_strobe());
      run_until_idle();
      plan_push(make_strobe(), OfferAfterIdle);
      run_until_idle();
    end
    set_ticks(TickGapMin, TickGapMin);
  endtask

  task automatic directed_waits();
    for (int unsigned count = 1; count <= 5; count++) begin
      plan_push(make_tms(2, 16'b10, TdiHold), OfferAfterIdle);  // ends with TCK high
      plan_push(make_wait(count));
      plan_push(make_shift(2, 1'b0, 1'b0));
      plan_push(make_wait(count));
      run_until_idle();
      plan_push(make_wait(count), OfferAfterIdle);
      run_until_idle();
    end
  endtask

  // Every kind followed by every kind, chained.
  task automatic directed_pairs();
    prim_t kinds[4];
    for (int unsigned first = 0; first < 4; first++) begin
      for (int unsigned second = 0; second < 4; second++) begin
        kinds[0] =
            make_tms($urandom_range(1, 4), 16'($urandom()), tms_tdi_e'($urandom_range(0, 2)));
        kinds[1] = make_shift($urandom_range(1, 5), 1'($urandom()), 1'b0);
        kinds[2] = make_strobe();
        kinds[3] = make_wait($urandom_range(1, 3));
        plan_push(kinds[first], OfferAfterIdle);
        plan_push(kinds[second]);
        run_until_idle();
      end
    end
  endtask

  // Flush in each kind and phase; afterwards the pins hold, then the legacy levels (TCK low)
  // return, and the next primitive starts without a stray edge.
  task automatic directed_flush();
    set_strobe(3, 12, 4);
    // TMS run, stopped with TCK high and with TCK low; a held primitive is dropped.
    plan_push(make_tms(10, 16'($urandom()), TdiOne), OfferAfterIdle);
    plan_push(make_shift(4, 1'b0, 1'b0));
    flush_when_edge(3, 1'b1);
    plan_push(make_tms(10, 16'($urandom()), TdiZero), OfferAfterIdle);
    flush_when_edge(2, 1'b0);
    // A shift in the middle, with a held strobe that must not run.
    plan_push(make_shift(20, 1'b1, 1'b0), OfferAfterIdle);
    plan_push(make_strobe());
    flush_when_edge(7, 1'b0);
    // A wait.
    plan_push(make_wait(6), OfferAfterIdle);
    plan_push(make_tms(3, 16'b111, TdiOne));
    flush_when_edge(0, 1'b0);
    // A strobe in its setup, WE# low and hold: it completes; the held primitive is dropped.
    for (int unsigned offset = 0; offset < 20; offset += 3) begin
      plan_push(make_strobe(), OfferAfterIdle);
      plan_push(make_tms(4, 16'hF, TdiHold));
      flush_in_strobe(offset);
    end
    // A flush while idle does nothing.
    flush_request = 1'b1;
    run_until_idle();
    // A primitive taken from idle, flushed before its first tick.
    plan_push(make_shift(5, 1'b0, 1'b0), OfferAfterIdle);
    while (!act_valid) step();
    flush_request = 1'b1;
    run_until_idle();
    // After all this, a normal scan.
    plan_push(make_tms(3, 16'b001, TdiHold), OfferAfterIdle);
    plan_push(make_shift(6, 1'b1, 1'b0));
    plan_push(make_tms(2, 16'b01, TdiHold));
    run_until_idle();
  endtask

  // PRESETn in a shift and with WE# low, then normal traffic.
  task automatic directed_reset();
    set_strobe(2, 30, 2);
    plan_push(make_shift(30, 1'b0, 1'b0), OfferAfterIdle);
    while (!(act_valid && act_started && edges_made >= 5)) step();
    apply_reset($urandom_range(1, 3));
    run_cycles(5);
    plan_push(make_strobe(), OfferAfterIdle);
    while (!(act_valid && phase == PhaseStrobe && req.we_n === 1'b0)) step();
    run_cycles(4);
    apply_reset(2);
    run_cycles(5);
    plan_push(make_tms(5, 16'h1F, TdiOne), OfferAfterIdle);
    plan_push(make_shift(4, 1'b1, 1'b0));
    run_until_idle();
  endtask

  // Counts outside the specification's ranges (TMS 0 and above 16, shift 0, wait 0) and the
  // unused TDI code: the driver must keep the tick timing, report done and return to idle.
  task automatic directed_bad_input();
    prim_t values[$];
    prim_t value;
    int unsigned guard;
    value = make_tms(0, 16'h0001, TdiZero);
    values.push_back(value);
    value = make_tms(17, 16'hFFFF, TdiOne);
    values.push_back(value);
    value = make_tms(40, 16'h5555, TdiHold);
    values.push_back(value);
    value = make_tms(3, 16'h0005, TdiZero);
    value.tms_tdi = tms_tdi_e'(2'd3);
    values.push_back(value);
    values.push_back(make_shift(0, 1'b1, 1'b0));
    values.push_back(make_wait(0));
    model_off = 1'b1;
    off_accepted = 0;
    off_dones = 0;
    foreach (values[i]) begin
      plan_push(values[i], OfferAfterIdle);
      guard = 0;
      while ((plan.size() != 0 || offering || idle !== 1'b1) && guard < 5000) begin
        step();
        guard++;
      end
      run_cycles(3);
    end
    run_cycles(10);
    tb_util_pkg::check(off_accepted == values.size() && off_dones == values.size() && idle === 1'b1,
                       $sformatf(
                       "bad input: %0d taken, %0d done, idle %b (expected %0d, %0d, 1)",
                       off_accepted,
                       off_dones,
                       idle,
                       values.size(),
                       values.size()
                       ));
    // Back to the cycle model, from idle.
    model_off = 1'b0;
    model_reset();
    cur_tck = pins.tck;
    cur_tms = pins.tms;
    cur_tdi = pins.tdi;
    run_cycles(4);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------------------------
  function automatic prim_t random_prim();
    int unsigned draw;
    draw = $urandom_range(0, 99);
    if (draw < 35) begin
      return make_tms($urandom_range(1, TmsCountMax), 16'($urandom()),
                      tms_tdi_e'($urandom_range(0, 2)));
    end
    if (draw < 72) begin
      return make_shift(
          ($urandom_range(
              0, 9
          ) == 0) ? $urandom_range(
              1, 200
          ) : $urandom_range(
              1, 24
          ),
          1'($urandom()),
          $urandom_range(
              0, 3
          ) == 0,
          tdi_src_e'($urandom_range(
              0, 7))
      );
    end
    if (draw < 86) return make_strobe();
    return make_wait($urandom_range(1, 6));
  endfunction

  task automatic random_traffic(int unsigned prims, bit with_reset);
    int unsigned reset_at;
    reset_at = with_reset ? $urandom_range(prims / 4, prims * 3 / 4) : prims + 1;
    for (int unsigned i = 0; i < prims; i++) begin
      if (plan.size() == 0 && model_idle_now()) begin
        // Between bursts: change the tick spacing, the strobe timing and the TDO source.
        case ($urandom_range(
            0, 3
        ))
          0: set_ticks(TickGapMin, TickGapMin);
          1: set_ticks(TickGapMin, TickGapMin + 5);
          2: set_ticks(11, 11);
          default: set_ticks(20, TickGapMaxAll);
        endcase
        set_strobe($urandom_range(0, 10), $urandom_range(1, 30), $urandom_range(0, 10));
        noise_mode = 1'($urandom());
        noise_one_percent = $urandom_range(0, 3) == 0 ? 5 : 50;
        forcing_on = 1'($urandom());
      end
      plan_push(random_prim(), ($urandom_range(0, 99) < 75) ? OfferChained : OfferAfterIdle,
                $urandom_range(0, 20));
      // Keep the plan short so the offers follow the driver closely.
      while (plan.size() > 1) begin
        step();
        if ($urandom_range(0, 3999) == 0) flush_request = 1'b1;
      end
      if (i == reset_at) begin
        run_cycles($urandom_range(0, 60));
        apply_reset($urandom_range(1, 4));
      end
    end
    run_until_idle();
  endtask

  // ---------------------------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------------------------
  initial begin
    string test;
    int unsigned seed;
    if (!$value$plusargs("test=%s", test)) test = "directed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = 0;
    if (!$value$plusargs("trace_to=%d", trace_to)) trace_to = 0;
    void'($urandom(seed));
    cyc = 0;
    next_id = 0;
    offering = 1'b0;
    flush_request = 1'b0;
    model_off = 1'b0;
    tick_prev = 1'b0;
    req_prev = PinsReset;
    drive_prev2 = 1'b0;
    reset_cycles_left = 0;
    noise_mode = 1'b0;
    noise_one_percent = 50;
    forcing_on = 1'b1;
    hold_pins = 1'b0;
    hold_until = 0;
    legacy = '{tck: 1'b0, tms: 1'b1, tdi: 1'b1, oe: 1'b1, we_n: 1'b1};
    chain_state = TapReset;
    chain_dr = '0;
    chain_ir = '0;
    tdo_pin = 1'b1;
    tdo_s1 = 1'b1;
    tdo_s2 = 1'b1;
    tdo_noise = 1'b1;
    pins_prev = PinsReset;
    pins = PinsReset;
    drive_prev = 1'b0;
    stream_bits.delete();
    n_strobe_end = 0;
    n_rises = 0;
    n_advances = 0;
    n_flushes = 0;
    n_resets = 0;
    n_stopped = 0;
    n_chained_starts = 0;
    n_chain_tdo_checks = 0;
    n_hold_checks = 0;
    begin
      logic [$bits(rt_cfg_t)-1:0] fields;
      // Fields the driver does not use carry random values.
      for (int unsigned i = 0; i < $bits(rt_cfg_t); i++) fields[i] = 1'($urandom());
      rt = rt_cfg_t'(fields);
    end
    set_strobe(Cfg.strobe_setup_rst, Cfg.strobe_width_rst, Cfg.strobe_hold_rst);
    set_ticks(TickGapMin, TickGapMin);
    tick = 1'b0;
    flush = 1'b0;
    prim_valid = 1'b0;
    prim = random_prim_fields();
    dp_tdi = 1'b0;
    // Reset falls after time 0, so the asynchronous reset sees an edge from any start state.
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    reset_cycles_left = 3;
    run_cycles(6);
    if (test == "directed") begin
      directed_tms_runs();
      directed_latency_from_idle();
      directed_shifts();
      directed_stop_on_one();
      directed_strobes();
      directed_waits();
      directed_pairs();
      directed_flush();
      directed_reset();
      directed_bad_input();
      directed_pairs();
      tb_util_pkg::check(
          n_chain_tdo_checks > 50 && n_flushes >= 12 && n_stopped >= 3 &&
                         n_chained_starts > 100 && n_strobe_end > 20 && n_hold_checks > 20,
          $sformatf(
          {
            "weak directed run: %0d chain TDO checks, %0d flushes, ",
            "%0d stops, %0d chained starts, %0d strobes, %0d hold checks"
          },
          n_chain_tdo_checks,
          n_flushes,
          n_stopped,
          n_chained_starts,
          n_strobe_end,
          n_hold_checks
          ));
    end else begin
      random_traffic(RandomPrims, 1'b1);
      tb_util_pkg::check(
          n_flushes > 0 && n_chained_starts > RandomPrims / 3 &&
                         n_strobe_end > 20 && n_advances > 1000,
          $sformatf(
          "weak random run: %0d flushes, %0d chained starts, %0d strobes, %0d advances",
          n_flushes,
          n_chained_starts,
          n_strobe_end,
          n_advances
          ));
    end
    run_cycles(10);
    $display("%s",
             $sformatf(
                 {"tap_driver %s: %0d rises, %0d advances, %0d strobes, %0d flushes, %0d resets, ",
                  "%0d chained starts"}, test, n_rises, n_advances, n_strobe_end, n_flushes,
                   n_resets, n_chained_starts));
    tb_util_pkg::report({"tap_driver_", test});
    $finish;
  end

endmodule
