// fulcrum_tap_driver: executes TAP primitives (TMS run, shift, WE# strobe, wait) on the tick grid,
// one active and one held, so that a held primitive starts at the next tick with no lost period.
// req_o, rsp_o and dp_req_o are registered: the pulses of a tick appear in the cycle after it,
// together with the pin levels it set.
module fulcrum_tap_driver
  import fulcrum_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault
) (
    input  logic      clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads the reset as a plain condition.
    input  logic      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic      tick_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the strobe timing fields of the runtime registers concern the driver.
    input  rt_cfg_t   rt_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  prim_t     prim_i,
    input  logic      prim_valid_i,
    output logic      prim_ready_o,
    input  logic      flush_i,
    output prim_rsp_t rsp_o,
    output logic      idle_o,
    output pin_req_t  req_o,
    output logic      drive_o,
    /* verilator lint_off UNUSEDSIGNAL */
    // The pins' WE# level is not needed: the driver owns WE# while it drives.
    input  pin_req_t  pins_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      tdo_i,
    output dp_req_t   dp_req_o,
    input  logic      dp_tdi_i
);

  localparam int unsigned TmsRunMax = 16;
  localparam int unsigned LaunchW = $clog2(DpLatency + 1);
  localparam logic [LaunchW-1:0] LaunchWait = LaunchW'(DpLatency);
  localparam logic [PosW-1:0] CountOne = PosW'(1);
  localparam logic [PosW-1:0] TmsCountMax = PosW'(TmsRunMax);
  localparam int unsigned PhaseW = 16;  // strobe phase lengths, as the STROBE_* registers
  localparam logic [PhaseW-1:0] PhaseOne = PhaseW'(1);

  typedef enum logic [3:0] {
    StIdle,         // nothing active; req_o follows the pins so that taking them makes no change
    StLaunch,       // active primitive waits for its first tick
    StFall,         // TMS run or shift: the next tick is a fall tick
    StRise,         // TMS run or shift: the next tick is a rise tick
    StWait,         // WAIT: counting ticks with TCK low
    StStrobeSetup,  // STROBE: TCK low, WE# high, setup cycles
    StStrobeLow,    // STROBE: WE# low, width cycles
    StStrobeHold,   // STROBE: WE# high again, hold cycles
    StTail,         // last rise tick made with nothing held: one more fall tick
    StRelease       // one more cycle of drive so that the last levels reach the pin flops
  } state_e;

  state_e state_q;
  state_e state_d;
  prim_t hold_q;
  prim_t hold_d;
  logic hold_valid_q;
  logic hold_valid_d;
  prim_t act_q;
  prim_t act_d;
  logic [PosW-1:0] remaining_q;  // edges or ticks left, the current one included
  logic [PosW-1:0] remaining_d;
  logic [PosW-1:0] edges_q;  // rising edges made by the active primitive
  logic [PosW-1:0] edges_d;
  logic [PosW-1:0] edges_next;
  logic [TmsRunMax-1:0] tms_bits_q;  // TMS run: bit 0 is the next edge's TMS
  logic [TmsRunMax-1:0] tms_bits_d;
  logic [LaunchW-1:0] launch_q;  // cycles left before the first tick may be taken
  logic [LaunchW-1:0] launch_d;
  logic [PhaseW-1:0] phase_cycles_q;  // STROBE: cycles left in the current phase
  logic [PhaseW-1:0] phase_cycles_d;
  pin_req_t req_q;
  pin_req_t req_d;
  prim_rsp_t rsp_q;
  prim_rsp_t rsp_d;
  dp_req_t dp_q;
  dp_req_t dp_d;
  logic start_defer_q;  // a shift became active at the previous one's last advance
  logic start_defer_d;

  logic accept;
  logic strobe_busy;
  logic act_is_shift;
  logic stop_now;
  logic last_edge;
  logic fall_tick;
  logic rise_tick;
  logic activate;
  prim_t next_prim;  // the primitive that becomes active: held, else offered
  logic prim_end;
  logic pins_tck_eff;
  logic pins_tms_eff;
  logic pins_tdi_eff;

  // Levels the target sees (pull-ups on TMS and TDI, pull-down on TCK while the pads are off).
  assign pins_tck_eff = pins_i.oe & pins_i.tck;
  assign pins_tms_eff = pins_i.oe ? pins_i.tms : 1'b1;
  assign pins_tdi_eff = pins_i.oe ? pins_i.tdi : 1'b1;

  assign next_prim = hold_valid_q ? hold_q : prim_i;
  assign strobe_busy = (state_q inside {StStrobeSetup, StStrobeLow, StStrobeHold});
  assign act_is_shift = (act_q.kind == PrimShift);
  assign stop_now = act_is_shift && act_q.stop_on_one && tdo_i;
  assign last_edge = (remaining_q == CountOne) || stop_now;
  assign edges_next = edges_q + CountOne;

  // First count of a primitive: zero acts as one, a TMS run has at most sixteen edges.
  function automatic logic [PosW-1:0] first_count(prim_kind_e kind, logic [PosW-1:0] prim_count);
    logic [PosW-1:0] count;
    count = (prim_count == '0) ? CountOne : prim_count;
    if ((kind == PrimTms) && (count > TmsCountMax)) begin
      count = TmsCountMax;
    end
    return count;
  endfunction

  // A shift needs the datapath's first TDI bit; the first primitive after idle waits the same.
  function automatic logic [LaunchW-1:0] launch_wait(prim_kind_e kind, logic from_idle);
    return (from_idle || (kind == PrimShift)) ? LaunchWait : '0;
  endfunction

  always_comb begin
    state_d = state_q;
    hold_d = hold_q;
    hold_valid_d = hold_valid_q;
    act_d = act_q;
    remaining_d = remaining_q;
    edges_d = edges_q;
    tms_bits_d = tms_bits_q;
    launch_d = launch_q;
    phase_cycles_d = phase_cycles_q;
    req_d = req_q;
    rsp_d = rsp_q;
    rsp_d.done = 1'b0;
    rsp_d.rise = 1'b0;
    rsp_d.strobe_end = 1'b0;
    dp_d = dp_q;
    dp_d.start = start_defer_q && !flush_i;
    dp_d.advance = 1'b0;
    start_defer_d = 1'b0;
    fall_tick = 1'b0;
    rise_tick = 1'b0;
    prim_end = 1'b0;
    activate = 1'b0;
    accept = 1'b0;

    if (flush_i && !strobe_busy) begin
      // Stop at once: no further tick, pulse or done for the active primitive.
      state_d = StIdle;
    end else begin
      unique case (state_q)
        StIdle: begin
          req_d.tck  = pins_tck_eff;
          req_d.tms  = pins_tms_eff;
          req_d.tdi  = pins_tdi_eff;
          req_d.oe   = 1'b1;
          req_d.we_n = 1'b1;
        end
        StLaunch: begin
          if (launch_q != '0) begin
            launch_d = launch_q - LaunchW'(1);
          end else if (tick_i) begin
            unique case (act_q.kind)
              PrimTms, PrimShift: begin
                fall_tick = 1'b1;
              end
              PrimStrobe: begin
                req_d.tck = 1'b0;
                if (rt_i.strobe_setup != '0) begin
                  state_d = StStrobeSetup;
                  phase_cycles_d = rt_i.strobe_setup;
                end else begin
                  state_d = StStrobeLow;
                  req_d.we_n = 1'b0;
                  phase_cycles_d = (rt_i.strobe_width == '0) ? PhaseOne : rt_i.strobe_width;
                end
              end
              default: begin  // PrimWait
                req_d.tck = 1'b0;
                if (remaining_q == CountOne) begin
                  prim_end = 1'b1;
                end else begin
                  remaining_d = remaining_q - CountOne;
                  state_d = StWait;
                end
              end
            endcase
          end
        end
        StFall: begin
          fall_tick = tick_i;
        end
        StRise: begin
          rise_tick = tick_i;
        end
        StWait: begin
          if (tick_i) begin
            req_d.tck = 1'b0;
            if (remaining_q == CountOne) begin
              prim_end = 1'b1;
            end else begin
              remaining_d = remaining_q - CountOne;
            end
          end
        end
        StStrobeSetup: begin
          if (phase_cycles_q == PhaseOne) begin
            state_d = StStrobeLow;
            req_d.we_n = 1'b0;
            phase_cycles_d = (rt_i.strobe_width == '0) ? PhaseOne : rt_i.strobe_width;
          end else begin
            phase_cycles_d = phase_cycles_q - PhaseOne;
          end
        end
        StStrobeLow: begin
          if (phase_cycles_q == PhaseOne) begin
            req_d.we_n = 1'b1;
            rsp_d.strobe_end = 1'b1;
            if (rt_i.strobe_hold == '0) begin
              prim_end = 1'b1;
            end else begin
              state_d = StStrobeHold;
              phase_cycles_d = rt_i.strobe_hold;
            end
          end else begin
            phase_cycles_d = phase_cycles_q - PhaseOne;
          end
        end
        StStrobeHold: begin
          if (phase_cycles_q == PhaseOne) begin
            prim_end = 1'b1;
          end else begin
            phase_cycles_d = phase_cycles_q - PhaseOne;
          end
        end
        StTail: begin
          if (tick_i) begin
            req_d.tck = 1'b0;
            state_d   = StRelease;
          end
        end
        StRelease: begin
          state_d = StIdle;
        end
        default: begin
          state_d = StIdle;
        end
      endcase

      // Fall tick of a TMS-run edge or a shift bit: TCK low, TMS and TDI for the edge.
      if (fall_tick) begin
        req_d.tck = 1'b0;
        if (act_is_shift) begin
          req_d.tms = act_q.tms_last && (remaining_q == CountOne);
          req_d.tdi = dp_tdi_i;
        end else begin
          req_d.tms = tms_bits_q[0];
          unique case (act_q.tms_tdi)
            TdiZero: req_d.tdi = 1'b0;
            TdiOne:  req_d.tdi = 1'b1;
            default: req_d.tdi = pins_tdi_eff;
          endcase
        end
        state_d = StRise;
      end

      // Rise tick: TCK high, TDO of the bit (sampled now, before the pins raise TCK) to the
      // datapath.
      if (rise_tick) begin
        req_d.tck = 1'b1;
        rsp_d.rise = 1'b1;
        edges_d = edges_next;
        tms_bits_d = {1'b0, tms_bits_q[TmsRunMax-1:1]};
        if (act_is_shift) begin
          dp_d.advance = 1'b1;
          dp_d.tdo = tdo_i;
        end
        if (last_edge) begin
          prim_end = 1'b1;
        end else begin
          remaining_d = remaining_q - CountOne;
          state_d = StFall;
        end
      end

      if (prim_end) begin
        rsp_d.done = 1'b1;
        rsp_d.edges = rise_tick ? edges_next : '0;
        rsp_d.stopped_on_one = rise_tick && stop_now;
        if (state_q inside {StFall, StRise}) begin
          state_d = StTail;
        end else begin
          state_d = StRelease;
        end
      end
    end

    // When the active primitive ends, or from idle, the held primitive becomes active, else one
    // offered in this cycle (it then skips the holding register). A flush drops both.
    activate = !flush_i && (hold_valid_q || prim_valid_i) &&
        (prim_end || (state_q inside {StIdle, StRelease}));
    accept = prim_valid_i && !hold_valid_q && !flush_i && !activate;
    if (activate) begin
      hold_valid_d = 1'b0;
      act_d = next_prim;
      remaining_d = first_count(next_prim.kind, next_prim.count);
      edges_d = '0;
      tms_bits_d = next_prim.tms_bits;
      launch_d = launch_wait(next_prim.kind, state_q inside {StIdle, StRelease});
      state_d = StLaunch;
      if (next_prim.kind == PrimShift) begin
        dp_d.src = next_prim.src;
        // Back-to-back shifts: the previous shift's last advance leaves in this cycle, so the
        // datapath starts one cycle later (its first TDI bit is still ready long before the
        // next tick, which is at least tck_div_min cycles away).
        if (dp_d.advance) begin
          start_defer_d = 1'b1;
        end else begin
          dp_d.start = 1'b1;
        end
      end
    end
    if (accept) begin
      hold_d = prim_i;
      hold_valid_d = 1'b1;
    end
    if (flush_i) begin
      hold_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      hold_q <= '0;
      hold_valid_q <= 1'b0;
      act_q <= '0;
      remaining_q <= '0;
      edges_q <= '0;
      tms_bits_q <= '0;
      launch_q <= '0;
      phase_cycles_q <= '0;
      req_q <= PinsReset;
      rsp_q <= '0;
      dp_q <= '0;
      start_defer_q <= 1'b0;
    end else begin
      state_q <= state_d;
      hold_q <= hold_d;
      hold_valid_q <= hold_valid_d;
      act_q <= act_d;
      remaining_q <= remaining_d;
      edges_q <= edges_d;
      tms_bits_q <= tms_bits_d;
      launch_q <= launch_d;
      phase_cycles_q <= phase_cycles_d;
      req_q <= req_d;
      rsp_q <= rsp_d;
      dp_q <= dp_d;
      start_defer_q <= start_defer_d;
    end
  end

  assign prim_ready_o = !hold_valid_q;
  assign idle_o = (state_q == StIdle);
  assign drive_o = !idle_o;
  assign req_o = req_q;
  assign rsp_o = rsp_q;
  assign dp_req_o = dp_q;

`ifndef SYNTHESIS
  // The TCK_DIV floor keeps each fall tick at least DpLatency cycles after the datapath request.
  localparam int unsigned TickGapMin = 32'(Cfg.tck_div_min);
  localparam int unsigned AgeW = $clog2(DpLatency + 2);

  logic                   done_owed_q;  // the active primitive has not yet reported done
  logic        [AgeW-1:0] dp_age_q;  // cycles since dp_req_o.start or advance, saturated
  int unsigned            tick_gap_q;  // cycles since the last tick, saturated

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_owed_q <= 1'b0;
      dp_age_q <= '0;
      tick_gap_q <= TickGapMin;
    end else begin
      if (activate) begin
        done_owed_q <= 1'b1;
      end else if (rsp_d.done || (state_d == StIdle)) begin
        done_owed_q <= 1'b0;
      end
      if (dp_req_o.start || dp_req_o.advance) begin
        dp_age_q <= AgeW'(1);
      end else if (32'(dp_age_q) < DpLatency) begin
        dp_age_q <= dp_age_q + AgeW'(1);
      end
      if (tick_i) begin
        tick_gap_q <= 32'd1;
      end else if (tick_gap_q < TickGapMin) begin
        tick_gap_q <= tick_gap_q + 32'd1;
      end
    end
  end

  // Input: a primitive offered and not taken stays offered and unchanged (a flush may drop it).
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (prim_valid_i && !prim_ready_o && !flush_i) |=> (flush_i || (prim_valid_i && $stable(
      prim_i
  ))))
  else $error("fulcrum_tap_driver: primitive withdrawn or changed before ready");
  // Input: ticks from tck_gen are at least TCK_DIV_MIN cycles apart.
  assert property (@(posedge clk_i) disable iff (!rst_ni) tick_i |-> (tick_gap_q >= TickGapMin))
  else $error("fulcrum_tap_driver: ticks closer than the TCK_DIV floor");
  // The holding register is never overwritten.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (hold_valid_q && !activate && !flush_i) |=> (hold_valid_q && $stable(
      hold_q
  )))
  else $error("fulcrum_tap_driver: held primitive lost");
  // TCK changes only on ticks while driving: low on fall ticks, high on rise ticks.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((state_q != StIdle) && (req_d.tck != req_q.tck)) |-> tick_i)
  else $error("fulcrum_tap_driver: TCK changed off a tick");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (req_d.tck && !req_q.tck && (state_q != StIdle)) |-> rise_tick)
  else $error("fulcrum_tap_driver: TCK rose off a rise tick");
  // TMS and TDI change only on fall ticks, with TCK going (or staying) low.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((state_q != StIdle) && ((req_d.tms != req_q.tms) || (req_d.tdi != req_q.tdi))) |-> (fall_tick && !req_d.tck))
  else $error("fulcrum_tap_driver: TMS or TDI changed off a fall tick");
  // WE# is low exactly in the strobe's width phase, with TCK low throughout the strobe.
  assert property (@(posedge clk_i) disable iff (!rst_ni) (!req_o.we_n) == (state_q == StStrobeLow))
  else $error("fulcrum_tap_driver: WE# outside the strobe width");
  assert property (@(posedge clk_i) disable iff (!rst_ni) strobe_busy |-> !req_o.tck)
  else $error("fulcrum_tap_driver: TCK high during a strobe");
  // Done once per primitive, and every primitive that ends without a flush reports done.
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_d.done |-> done_owed_q)
  else $error("fulcrum_tap_driver: done without an active primitive");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!(state_q inside {StIdle, StTail, StRelease}) && (state_d inside {StIdle, StTail, StRelease}) &&
       !flush_i) |-> rsp_d.done)
  else $error("fulcrum_tap_driver: primitive ended without done");
  // Datapath: start and advance never together; advance only during a shift; each fall tick of
  // a shift takes a TDI bit that has had DpLatency cycles to settle.
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(dp_req_o.start && dp_req_o.advance))
  else $error("fulcrum_tap_driver: datapath start and advance together");
  assert property (@(posedge clk_i) disable iff (!rst_ni) dp_d.advance |-> (act_is_shift && (state_q == StRise)))
  else $error("fulcrum_tap_driver: advance outside a shift");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (fall_tick && act_is_shift) |-> (!dp_req_o.start && !dp_req_o.advance && (32'(dp_age_q) >= DpLatency)))
  else $error("fulcrum_tap_driver: shift TDI taken before the datapath latency");
  // Drive is on exactly while not idle, with the pads enabled.
  assert property (@(posedge clk_i) disable iff (!rst_ni) drive_o |-> req_o.oe)
  else $error("fulcrum_tap_driver: driving with the pads off");
`endif

endmodule
