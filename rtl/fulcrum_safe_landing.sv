// fulcrum_safe_landing: takes the TAP to Test-Logic-Reset after a fault, ABORT, TAP_RESET, a
// guard trip or PRESETn. The case comes from the follower when driving starts, so that every
// Update-DR passed under a BSR-selecting instruction loads the full safe image.
module fulcrum_safe_landing
  import fulcrum_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         tick_i,
    input  logic                         start_i,
    input  logic                         driver_idle_i,
    // Only the geometry fields are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  rt_cfg_t                      rt_i,
    // The DR count is the follower's own business; only state, sync and class pick the case.
    input  follower_status_t             fol_i,
    // Only TCK is needed: the landing ends once its low TCK has reached the pin flops.
    input  pin_req_t                     pins_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output pin_req_t                     req_o,
    output logic                         drive_o,
    output logic                         active_o,
    output logic                         done_o,
    output logic                         image_start_o,
    output logic             [CellW-1:0] safe_cell_o,
    input  logic                         safe_bit_i
);

  localparam int unsigned RunIdxW = 3;
  localparam int unsigned IrTotalW = 10;  // IR_PRE + IR_LEN + IR_POST, each 8 bits
  localparam int unsigned UnkLeadEdges = 5;
  localparam int unsigned TailEdges = 5;
  // UNKNOWN steps 1 and 2: TMS 0, 0, then 1, 0, 0 (bit j is the TMS level of edge j).
  localparam logic [UnkLeadEdges-1:0] UnkLeadTms = 5'b00100;
  localparam logic [RunIdxW-1:0] UnkLeadLast = RunIdxW'(UnkLeadEdges - 1);
  localparam logic [RunIdxW-1:0] TailLast = RunIdxW'(TailEdges - 1);
  localparam logic [PosW-1:0] BsrLen = PosW'(Cfg.bsr_len);
  localparam logic [PosW-1:0] PosOne = PosW'(1);
  localparam logic [IrTotalW-1:0] IrOne = IrTotalW'(1);
  localparam logic [CellW-1:0] CellOne = CellW'(1);

  typedef enum logic [1:0] {
    CaseUnknown  = 2'd0,
    CaseDrImage  = 2'd1,
    CaseIrFill   = 2'd2,
    CaseFiveHigh = 2'd3
  } land_case_e;

  // Each step makes one or more edges; its last edge names the next step.
  typedef enum logic [3:0] {
    StIdle     = 4'd0,
    StWait     = 4'd1,  // active; waiting for the driver to be idle and for a tick
    StUnkLead  = 4'd2,  // UNKNOWN steps 1 and 2
    StNavDr    = 4'd3,  // DR_IMAGE: walk the DR column to Shift-DR without Update-DR
    StNavIr    = 4'd4,  // IR_FILL: walk the IR column to Shift-IR
    StImage    = 4'd5,  // one safe image of L bits, TMS high on the last
    StUnkMid   = 4'd6,  // UNKNOWN: the TMS-low edge between image A and image B
    StIrFill   = 4'd7,  // IR_TOTAL ones, TMS high on the last
    StTail     = 4'd8,  // five TMS-high edges to Test-Logic-Reset
    StLastFall = 4'd9,  // the fall tick after the last rising edge: TCK low
    StFinish   = 4'd10  // wait for the low TCK to reach the pin flops
  } step_e;

  // Image segments in shift order: DR_PRE bypass bits, the target window, DR_POST bypass bits.
  typedef enum logic [1:0] {
    SegPre  = 2'd0,
    SegWin  = 2'd1,
    SegPost = 2'd2
  } seg_e;

  step_e                     step_q;
  land_case_e                case_q;
  logic                      second_q;  // UNKNOWN: image B is next
  logic                      rise_next_q;  // the next tick is a rise tick
  logic                      drive_q;
  logic                      done_q;
  logic                      img_start_q;
  logic                      tck_q;
  logic                      tms_q;
  logic                      tdi_q;
  logic       [ RunIdxW-1:0] run_idx_q;  // edge index within a fixed TMS run

  // Image position: incremental counters only, so the bit decision needs no subtraction.
  seg_e                      seg_q;
  logic       [    PosW-1:0] seg_left_q;  // bits left in the segment, this one included
  logic       [   CellW-1:0] cell_q;  // window cell of the next window bit
  logic                      img_first_q;  // no bit of the current image made yet
  logic                      post_zero_q;
  logic                      safe_bit_q;  // SAFE[cell_q], prefetched while TCK runs its half period

  logic       [IrTotalW-1:0] ir_total_q;
  logic       [IrTotalW-1:0] ir_left_q;  // IR fill bits left, this one included

  land_case_e                chosen_case;
  land_case_e                run_case;
  step_e                     first_step;
  step_e                     sched_step;
  step_e                     exec_step;
  step_e                     edge_next;
  logic                      edge_tms;
  logic                      edge_tdi;
  logic                      run_last;
  logic                      seg_last;
  logic                      img_last;
  logic                      ir_last;
  logic                      bypass_level;
  logic                      nav_dr_known;
  logic                      nav_ir_known;
  logic                      ticking;
  logic                      fall_tick;
  logic                      rise_tick;
  logic                      pre_zero;

  // -----------------------------------------------------------------------------------------
  // Tick phases. The first tick after the driver is idle is a fall tick, so a TCK left high
  // by a stopped primitive is brought low before any new TMS level can be sampled.
  // -----------------------------------------------------------------------------------------
  assign ticking = step_q inside {StUnkLead, StNavDr, StNavIr, StImage, StUnkMid, StIrFill,
                                  StTail, StLastFall};
  assign fall_tick = tick_i && ((step_q == StWait && driver_idle_i) || (ticking && !rise_next_q));
  assign rise_tick = tick_i && ticking && rise_next_q;

  // -----------------------------------------------------------------------------------------
  // Case and step selection. The follower's status is registered and settles within a few
  // cycles of a rising edge, well before the next tick.
  // -----------------------------------------------------------------------------------------
  always_comb begin
    chosen_case = CaseFiveHigh;
    if (!fol_i.synced) begin
      chosen_case = CaseUnknown;
    end else if (tap_in_dr_body(fol_i.state) && fol_i.bsr_class) begin
      chosen_case = CaseDrImage;
    end else if (tap_in_ir_body(fol_i.state)) begin
      chosen_case = CaseIrFill;
    end
  end

  always_comb begin
    first_step = StTail;
    unique case (chosen_case)
      CaseUnknown: first_step = StUnkLead;
      CaseDrImage: first_step = StNavDr;
      CaseIrFill:  first_step = StNavIr;
      default:     first_step = StTail;
    endcase
  end

  assign run_case = (step_q == StWait) ? chosen_case : case_q;
  assign sched_step = (step_q == StWait) ? first_step : step_q;

  // Navigation states that have a TMS rule; Shift starts the image (or fill) on this edge.
  assign nav_dr_known = fol_i.synced &&
      (fol_i.state inside {TapCaptureDr, TapExit1Dr, TapPauseDr, TapExit2Dr});
  assign nav_ir_known = fol_i.synced &&
      (fol_i.state inside {TapCaptureIr, TapExit1Ir, TapPauseIr, TapExit2Ir});

  always_comb begin
    exec_step = sched_step;
    if (sched_step == StNavDr) begin
      if (fol_i.synced && fol_i.state == TapShiftDr) begin
        exec_step = StImage;
      end else if (!nav_dr_known) begin
        // Outside the DR body no Update-DR is near: five TMS-high edges are safe.
        exec_step = StTail;
      end
    end else if (sched_step == StNavIr) begin
      if (fol_i.synced && fol_i.state == TapShiftIr) begin
        exec_step = StIrFill;
      end else if (!nav_ir_known) begin
        exec_step = StTail;
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // The edge made at a fall tick: TMS, TDI and the step after it.
  // -----------------------------------------------------------------------------------------
  assign seg_last = (seg_left_q <= PosOne);
  assign img_last = seg_last && ((seg_q == SegPost) || (seg_q == SegWin && post_zero_q));
  assign ir_last = (ir_left_q <= IrOne);
  // Free bypass bits are 0 in DR_IMAGE; in UNKNOWN they are 1 so that a stream landing in an
  // instruction register reads as BYPASS.
  assign bypass_level = (run_case == CaseUnknown);

  always_comb begin
    edge_tms  = 1'b1;
    edge_tdi  = 1'b1;
    edge_next = exec_step;
    run_last  = 1'b0;
    unique case (exec_step)
      StUnkLead: begin
        run_last = (run_idx_q == UnkLeadLast);
        edge_tms = UnkLeadTms[run_idx_q];
        if (run_last) begin
          edge_next = StImage;
        end
      end
      StNavDr: begin
        // Capture-DR 0, Exit1-DR 0, Pause-DR 1, Exit2-DR 0: never TMS high in Exit1 or Exit2.
        edge_tms = (fol_i.state == TapPauseDr);
      end
      StNavIr: begin
        edge_tms = (fol_i.state == TapPauseIr);
      end
      StImage: begin
        edge_tms = img_last;
        edge_tdi = (seg_q == SegWin) ? safe_bit_q : bypass_level;
        if (img_last) begin
          edge_next = (run_case == CaseUnknown && !second_q) ? StUnkMid : StTail;
        end
      end
      StUnkMid: begin
        edge_tms  = 1'b0;
        edge_next = StImage;
      end
      StIrFill: begin
        edge_tms = ir_last;
        if (ir_last) begin
          edge_next = StTail;
        end
      end
      StTail: begin
        run_last = (run_idx_q == TailLast);
        if (run_last) begin
          edge_next = StLastFall;
        end
      end
      StLastFall: begin
        edge_tms  = tms_q;
        edge_tdi  = tdi_q;
        edge_next = StFinish;
      end
      default: begin
        edge_next = exec_step;
      end
    endcase
  end

  // -----------------------------------------------------------------------------------------
  // Sequencer and pin request.
  // -----------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q      <= Cfg.resync_en ? StWait : StIdle;
      case_q      <= CaseUnknown;
      second_q    <= 1'b0;
      rise_next_q <= 1'b0;
      drive_q     <= 1'b0;
      done_q      <= 1'b0;
      img_start_q <= 1'b0;
      tck_q       <= PinsReset.tck;
      tms_q       <= PinsReset.tms;
      tdi_q       <= PinsReset.tdi;
    end else begin
      done_q      <= 1'b0;
      img_start_q <= 1'b0;
      if (fall_tick) begin
        step_q      <= edge_next;
        case_q      <= run_case;
        tck_q       <= 1'b0;
        tms_q       <= edge_tms;
        tdi_q       <= edge_tdi;
        rise_next_q <= (exec_step != StLastFall);
        drive_q     <= 1'b1;
        img_start_q <= (exec_step == StImage) && img_first_q;
        if (exec_step == StUnkMid) begin
          second_q <= 1'b1;
        end
      end else if (rise_tick) begin
        tck_q       <= 1'b1;
        rise_next_q <= 1'b0;
      end else if (step_q == StIdle) begin
        if (start_i) begin
          step_q   <= StWait;
          second_q <= 1'b0;
        end
      end else if (step_q == StFinish) begin
        if (!pins_i.tck) begin
          step_q  <= StIdle;
          drive_q <= 1'b0;
          done_q  <= 1'b1;
        end
      end
    end
  end

  // TMS-run edge index: restarts after each run and outside runs.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_idx_q <= '0;
    end else if (fall_tick) begin
      if ((exec_step == StUnkLead || exec_step == StTail) && !run_last) begin
        run_idx_q <= run_idx_q + RunIdxW'(1);
      end else begin
        run_idx_q <= '0;
      end
    end else if (step_q == StIdle || step_q == StWait) begin
      run_idx_q <= '0;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Image position. Outside an image the counters sit at the image's first bit, so an image
  // can start on the very first fall tick (DR_IMAGE from Shift-DR).
  // -----------------------------------------------------------------------------------------
  assign pre_zero = (rt_i.dr_pre == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_q       <= SegPre;
      seg_left_q  <= '0;
      cell_q      <= '0;
      img_first_q <= 1'b1;
      post_zero_q <= 1'b1;
      safe_bit_q  <= 1'b0;
    end else begin
      post_zero_q <= (rt_i.dr_post == '0);
      safe_bit_q  <= safe_bit_i;
      if (fall_tick && exec_step == StImage) begin
        img_first_q <= 1'b0;
        if (seg_q == SegWin) begin
          cell_q <= cell_q + CellOne;
        end
        if (seg_last) begin
          if (seg_q == SegPre) begin
            seg_q      <= SegWin;
            seg_left_q <= BsrLen;
          end else begin
            seg_q      <= SegPost;
            seg_left_q <= rt_i.dr_post;
          end
        end else begin
          seg_left_q <= seg_left_q - PosOne;
        end
      end else if (step_q != StImage) begin
        seg_q       <= pre_zero ? SegWin : SegPre;
        seg_left_q  <= pre_zero ? BsrLen : rt_i.dr_pre;
        cell_q      <= '0;
        img_first_q <= 1'b1;
      end
    end
  end

  // IR fill length, registered from the stable geometry registers (refused while busy).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ir_total_q <= '0;
      ir_left_q  <= '0;
    end else begin
      ir_total_q <= IrTotalW'(rt_i.ir_pre) + IrTotalW'(rt_i.ir_len) + IrTotalW'(rt_i.ir_post);
      if (fall_tick && exec_step == StIrFill) begin
        ir_left_q <= ir_left_q - IrOne;
      end else if (step_q != StIrFill) begin
        ir_left_q <= ir_total_q;
      end
    end
  end

  assign req_o         = '{tck: tck_q, tms: tms_q, tdi: tdi_q, oe: 1'b1, we_n: 1'b1};
  assign drive_o       = drive_q;
  assign active_o      = (step_q != StIdle);
  assign done_o        = done_q;
  assign image_start_o = img_start_q;
  assign safe_cell_o   = cell_q;

`ifndef SYNTHESIS
  // A net of its own keeps the reset's asynchronous use in the flops apart from the checks.
  logic in_reset;
  assign in_reset = !rst_ni;

  // TMS and TDI change only at fall ticks, while TCK is low.
  assert property (@(posedge clk_i) disable iff (in_reset) !fall_tick |=> $stable(
      tms_q
  ) && $stable(
      tdi_q
  ))
  else $error("fulcrum_safe_landing: TMS or TDI changed outside a fall tick");

  // TCK changes only on ticks: low at a fall tick, high at a rise tick.
  assert property (@(posedge clk_i) disable iff (in_reset) !tick_i |=> $stable(tck_q))
  else $error("fulcrum_safe_landing: TCK changed without a tick");
  assert property (@(posedge clk_i) disable iff (in_reset) fall_tick |=> !tck_q)
  else $error("fulcrum_safe_landing: fall tick left TCK high");
  assert property (@(posedge clk_i) disable iff (in_reset) rise_tick |=> tck_q)
  else $error("fulcrum_safe_landing: rise tick left TCK low");

  // Driving starts with a fall tick.
  assert property (@(posedge clk_i) disable iff (in_reset) $rose(drive_q) |-> !tck_q)
  else $error("fulcrum_safe_landing: driving started with TCK high");

  // DR_IMAGE: no TMS high in Exit1-DR or Exit2-DR before the image's last bit.
  assert property (@(posedge clk_i) disable iff (in_reset)
      fall_tick && run_case == CaseDrImage && (exec_step == StNavDr || exec_step == StImage) &&
      (fol_i.state == TapExit1Dr || fol_i.state == TapExit2Dr) |=> !tms_q)
  else $error("fulcrum_safe_landing: TMS high in Exit1-DR or Exit2-DR before the safe image");

  // Navigation only ever meets states of its own column.
  assert property (@(posedge clk_i) disable iff (in_reset)
      fall_tick && sched_step == StNavDr |-> nav_dr_known || fol_i.state == TapShiftDr)
  else $error("fulcrum_safe_landing: DR navigation outside the DR body");
  assert property (@(posedge clk_i) disable iff (in_reset)
      fall_tick && sched_step == StNavIr |-> nav_ir_known || fol_i.state == TapShiftIr)
  else $error("fulcrum_safe_landing: IR navigation outside the IR body");

  // Done only after the final fall tick, with TCK low at the pins; a one-cycle pulse.
  assert property (@(posedge clk_i) disable iff (in_reset)
      done_o |-> !tck_q && !pins_i.tck && !active_o && $past(
      step_q == StFinish
  ))
  else $error("fulcrum_safe_landing: done before TCK was low at the pins");
  assert property (@(posedge clk_i) disable iff (in_reset) done_o |=> !done_o)
  else $error("fulcrum_safe_landing: done longer than one cycle");

  // Active from start to done: a start while idle activates, and activity ends only with done.
  assert property (@(posedge clk_i) disable iff (in_reset) start_i && !active_o |=> active_o)
  else $error("fulcrum_safe_landing: start did not activate the landing");
  assert property (@(posedge clk_i) disable iff (in_reset) $fell(active_o) |-> done_o)
  else $error("fulcrum_safe_landing: active dropped without done");

  // Drive only while active; the image start only while driving, with TCK low.
  assert property (@(posedge clk_i) disable iff (in_reset) drive_o |-> active_o)
  else $error("fulcrum_safe_landing: driving while not active");
  assert property (@(posedge clk_i) disable iff (in_reset) image_start_o |-> drive_o && !tck_q)
  else $error("fulcrum_safe_landing: image start outside a fall tick");
`endif

endmodule
