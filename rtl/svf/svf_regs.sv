// svf_regs: the SVF player's APB4 register file: control and status, the first error, counters,
// TCK_DIV, the PUSH staging register and the text source mux in front of the FIFO, geometry,
// NON_BSR, LOCK and the MASK/SAFE window of the BSR store, and the interrupt.
module svf_regs
  import svf_pkg::*;
#(
    parameter svf_cfg_t Cfg = SvfCfgDefault,
    parameter type apb_req_t = fulcrum_pkg::apb_req_t,
    parameter type apb_rsp_t = fulcrum_pkg::apb_rsp_t
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // PPROT is not used: every register is open to every access type.
    /* verilator lint_off UNUSEDSIGNAL */
    input  apb_req_t                                    apb_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output apb_rsp_t                                    apb_rsp_o,
    // Byte stream port.
    input  logic                                        s_valid_i,
    output logic                                        s_ready_o,
    input  logic                          [        7:0] s_data_i,
    input  logic                                        s_last_i,
    // FIFO push side: {end of text, byte}.
    output logic                                        fifo_push_valid_o,
    output logic                          [        8:0] fifo_push_data_o,
    input  logic                                        fifo_push_ready_i,
    input  logic                          [        7:0] fifo_level_i,
    output logic                                        fifo_flush_o,
    // Control.
    output logic                                        start_o,
    output logic                                        clear_o,
    output logic                                        running_o,
    output logic                                        freeze_o,
    output logic                                        land_start_o,
    // Status of the units.
    input  logic                                        landing_active_i,
    // The DR count is the follower's own business; state, sync and class are shown in STATUS.
    /* verilator lint_off UNUSEDSIGNAL */
    input  fulcrum_pkg::follower_status_t               fol_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                        guard_trip_i,
    input  svf_err_t                                    parser_err_i,
    input  svf_err_t                                    exec_err_i,
    input  logic                          [  LineW-1:0] exec_line_i,
    input  logic                          [ CountW-1:0] exec_index_i,
    input  logic                          [ CountW-1:0] cmd_count_i,
    input  logic                          [ CountW-1:0] byte_count_i,
    input  logic                          [TckDivW-1:0] cur_tck_div_i,
    input  logic                                        clamped_i,
    input  logic                                        eot_i,
    input  logic                                        finished_i,
    input  logic                                        waiting_i,
    // Reused units' runtime registers, and the TCK_DIV register.
    output fulcrum_pkg::rt_cfg_t                        rt_o,
    output logic                          [TckDivW-1:0] tck_div_o,
    output fulcrum_pkg::win_req_t                       win_req_o,
    input  logic                          [       31:0] win_rdata_i,
    input  logic                                        win_rvalid_i,
    output logic                                        irq_o
);

  import fulcrum_pkg::OpcodeW;
  import fulcrum_pkg::NonBsrCount;
  import fulcrum_pkg::TapReset;
  import fulcrum_pkg::TapIdle;
  import fulcrum_pkg::WinSelMask;
  import fulcrum_pkg::WinSelSafe;

  localparam int unsigned DataW = 32;
  localparam int unsigned Lanes = DataW / 8;
  localparam int unsigned StgCntW = $clog2(Lanes + 1);
  localparam int unsigned BsrLen = int'(Cfg.scan.bsr_len);
  localparam int unsigned WinWords = (BsrLen + DataW - 1) / DataW;
  localparam int unsigned WinWordW = 5;  // 32 words per window
  localparam logic [16:0] ChainMax = 17'hFFFF;
  localparam logic [7:0] IrLenMin = 8'd2;
  localparam logic [7:0] IrLenMax = 8'd16;
  localparam int unsigned IrTotalW = 10;
  localparam logic [8:0] FifoDepth = 9'(Cfg.fifo_depth);
  localparam int unsigned CtrlActLane = CtrlStartBit / 8;  // START, ABORT and CLEAR share it
  localparam int unsigned CtrlSrcLane = CtrlSrcBit / 8;

  // -------------------------------------------------------------------------------------------
  // Decode
  // -------------------------------------------------------------------------------------------
  typedef enum logic [2:0] {
    AccRw,       // read/write register (or read-only, refused on write)
    AccRo,
    AccWo,       // PUSH, PUSH_LAST
    AccWin,      // MASK or SAFE window
    AccUnmapped
  } acc_e;

  logic setup;
  logic access;
  logic [ApbAddrW-1:0] paddr;
  logic [DataW-1:0] pwdata;
  logic [Lanes-1:0] pstrb;
  logic pwrite;
  acc_e acc;
  logic win_safe;
  logic [WinWordW-1:0] win_word;
  logic nb_hit;
  logic [1:0] nb_idx;

  assign setup = apb_req_i.psel && !apb_req_i.penable;
  assign access = apb_req_i.psel && apb_req_i.penable;
  assign paddr = apb_req_i.paddr;
  assign pwdata = apb_req_i.pwdata;
  assign pstrb = apb_req_i.pstrb;
  assign pwrite = apb_req_i.pwrite;

  assign win_safe = paddr[7];
  assign win_word = paddr[6:2];
  assign nb_hit = (paddr[ApbAddrW-1:4] == RegNonBsrBase[ApbAddrW-1:4]) && (paddr[1:0] == '0);
  assign nb_idx = paddr[3:2];

  always_comb begin
    acc = AccUnmapped;
    if (paddr[1:0] == '0) begin
      unique case (paddr)
        RegId, RegBuild0, RegBuild1, RegBuild2, RegStatus, RegErrCause, RegErrLine, RegErrCmd,
        RegErrBit, RegErrTdoExp, RegErrTdoAct, RegErrTdoMask, RegCmdCount, RegByteCount,
        RegCurTckDiv, RegFifoLevel:
        acc = AccRo;
        RegCtrl, RegTckDiv, RegIrqEn, RegIrqStatus, RegGeomDr, RegGeomIr, RegOpcode, RegLock:
        acc = AccRw;
        RegPush, RegPushLast: acc = AccWo;
        default: begin
          if (nb_hit) begin
            acc = AccRw;
          end else if ((paddr[ApbAddrW-1:8] == WinMask[ApbAddrW-1:8]) &&
                       (32'(win_word) < WinWords)) begin
            acc = AccWin;
          end
        end
      endcase
    end
  end

  function automatic logic [DataW-1:0] lane_merge(logic [DataW-1:0] old, logic [DataW-1:0] wdata,
                                                  logic [Lanes-1:0] strb);
    logic [DataW-1:0] merged;
    for (int unsigned l = 0; l < Lanes; l++) begin
      merged[8*l+:8] = strb[l] ? wdata[8*l+:8] : old[8*l+:8];
    end
    return merged;
  endfunction

  // -------------------------------------------------------------------------------------------
  // Registers
  // -------------------------------------------------------------------------------------------
  logic src_q;
  logic [TckDivW-1:0] tck_div_q;
  logic [1:0] irq_en_q;
  logic [1:0] irq_status_q;
  logic [15:0] dr_pre_q;
  logic [15:0] dr_post_q;
  logic [7:0] ir_pre_q;
  logic [7:0] ir_len_q;
  logic [7:0] ir_post_q;
  logic [OpcodeW-1:0] op_extest_q;
  logic [OpcodeW-1:0] op_sample_q;
  logic lock_q;
  logic [NonBsrCount-1:0][OpcodeW-1:0] nb_op_q;
  logic [NonBsrCount-1:0] nb_en_q;
  logic running_q;
  logic done_q;
  logic clamped_q;
  svf_err_t err_q;  // the first error; valid while latched
  logic [DataW-1:0] win_data_q;
  logic win_pending_q;

  // Staging of one PUSH write: bytes in text order, drained one a cycle.
  logic [Lanes-1:0][7:0] stg_q;
  logic [StgCntW-1:0] stg_count_q;
  logic stg_last_q;

  // -------------------------------------------------------------------------------------------
  // Transfer checks
  // -------------------------------------------------------------------------------------------
  logic [1:0] reg_wdata;  // the written bits of LOCK and IRQ_STATUS
  logic busy;
  logic [2:0] ctrl_act;
  logic ctrl_src;
  logic ctrl_start;
  logic ctrl_abort;
  logic ctrl_clear;
  logic start_ok;
  logic [StgCntW-1:0] push_n;
  logic [8:0] fifo_free;
  logic [16:0] geom_dr_sum;
  logic [IrTotalW-1:0] geom_ir_sum;
  logic read_wait;
  logic transfer_err;
  logic pready;
  logic wr_accept;
  logic locked_reg;

  assign busy = running_q || landing_active_i;
  // CTRL as the write leaves it: a byte lane without its PSTRB bit takes no action and keeps SRC.
  assign ctrl_act = pstrb[CtrlActLane] ? pwdata[CtrlClearBit:CtrlStartBit] : 3'b000;
  assign ctrl_src = pstrb[CtrlSrcLane] ? pwdata[CtrlSrcBit] : src_q;
  assign ctrl_start = ctrl_act[CtrlStartBit];
  assign ctrl_abort = ctrl_act[CtrlAbortBit];
  assign ctrl_clear = ctrl_act[CtrlClearBit];
  assign start_ok = !running_q && !err_q.valid && !landing_active_i && fol_i.synced &&
      (fol_i.state inside {TapReset, TapIdle});
  assign fifo_free = FifoDepth - 9'(fifo_level_i);
  assign reg_wdata = pstrb[0] ? pwdata[1:0] : 2'b00;

  always_comb begin
    push_n = '0;
    for (int unsigned l = 0; l < Lanes; l++) begin
      push_n = push_n + StgCntW'(pstrb[l]);
    end
  end

  logic [31:0] geom_dr_new;
  logic [23:0] geom_ir_new;
  assign geom_dr_new = lane_merge({dr_post_q, dr_pre_q}, pwdata, pstrb);
  assign geom_ir_new = 24'(lane_merge({8'd0, ir_post_q, ir_len_q, ir_pre_q}, pwdata, pstrb));
  assign geom_dr_sum = 17'(geom_dr_new[15:0]) + 17'(geom_dr_new[31:16]) + 17'(BsrLen);
  assign geom_ir_sum = IrTotalW'(geom_ir_new[7:0]) + IrTotalW'(geom_ir_new[15:8]) +
      IrTotalW'(geom_ir_new[23:16]);

  assign locked_reg = lock_q && ((paddr inside {RegGeomDr, RegGeomIr, RegOpcode, RegLock}) ||
                                 nb_hit || (acc == AccWin));

  // A PUSH waits for the staging register; a window read waits for the store.
  assign read_wait = (pwrite && (acc == AccWo) && (stg_count_q != '0)) ||
      (!pwrite && (acc == AccWin) && !win_rvalid_i && win_pending_q);

  always_comb begin
    transfer_err = 1'b0;
    if (acc == AccUnmapped) begin
      transfer_err = 1'b1;
    end else if (pwrite) begin
      if (acc == AccRo) begin
        transfer_err = 1'b1;
      end else if (locked_reg) begin
        transfer_err = 1'b1;
      end else if (acc == AccWo) begin
        transfer_err = src_q || (9'(push_n) > fifo_free);
      end else if (acc == AccWin) begin
        transfer_err = busy;
      end else begin
        unique case (paddr)
          RegCtrl: begin
            if ((32'(ctrl_act[0]) + 32'(ctrl_act[1]) + 32'(ctrl_act[2])) > 1) begin
              transfer_err = 1'b1;
            end else if (running_q) begin
              transfer_err = ctrl_start || ctrl_clear || (ctrl_src != src_q);
            end else if (ctrl_start) begin
              transfer_err = !start_ok;
            end else if (ctrl_clear) begin
              transfer_err = landing_active_i;
            end
          end
          RegTckDiv: begin
            transfer_err = busy ||
                (16'(lane_merge(32'(tck_div_q), pwdata, pstrb)) < Cfg.scan.tck_div_min);
          end
          RegGeomDr: transfer_err = busy || (geom_dr_sum > ChainMax);
          RegGeomIr: begin
            transfer_err = busy || (geom_ir_new[15:8] < IrLenMin) ||
                (geom_ir_new[15:8] > IrLenMax) || (geom_ir_sum > IrTotalW'(Cfg.scan.ir_shadow_w));
          end
          RegOpcode, RegLock: transfer_err = busy;
          default: transfer_err = busy && nb_hit;
        endcase
      end
    end
  end

  assign pready = access && !read_wait;
  assign wr_accept = pready && pwrite && !transfer_err;

  // -------------------------------------------------------------------------------------------
  // Errors: the first one is latched; the executor's win over the parser's in the same cycle.
  // -------------------------------------------------------------------------------------------
  logic abort_run;
  logic abort_idle;
  svf_err_t err_new;
  logic err_now;

  assign abort_run = wr_accept && (paddr == RegCtrl) && ctrl_abort && running_q;
  assign abort_idle = wr_accept && (paddr == RegCtrl) && ctrl_abort && !running_q &&
      !landing_active_i;

  always_comb begin
    err_new = '0;
    if (exec_err_i.valid) begin
      err_new = exec_err_i;  // it names the scan's own statement
    end else if (guard_trip_i) begin
      err_new.valid = 1'b1;
      err_new.cause = ErrGuardTrip;
      err_new.line  = exec_line_i;
      err_new.index = exec_index_i;
    end else if (abort_run) begin
      err_new.valid = 1'b1;
      err_new.cause = ErrAbort;
    end else if (parser_err_i.valid && running_q) begin
      err_new = parser_err_i;
    end
  end

  assign err_now = err_new.valid && !err_q.valid;

  // -------------------------------------------------------------------------------------------
  // Text source: staging register or stream port into the FIFO.
  // -------------------------------------------------------------------------------------------
  logic push_accept;
  logic stg_busy;
  logic stg_pop;
  logic [Lanes-1:0][7:0] stg_load;  // the enabled lanes, packed in lane order

  always_comb begin
    logic [StgCntW-1:0] slot;
    slot = '0;
    stg_load = '0;
    for (int unsigned l = 0; l < Lanes; l++) begin
      if (pstrb[l]) begin
        stg_load[slot[1:0]] = pwdata[8*l+:8];
        slot = slot + 1'b1;
      end
    end
  end

  // The staging register drains whatever SRC is, and the stream port waits for it, so a change
  // of SRC never strands pushed bytes and stream bytes always follow them in the text.
  assign push_accept = wr_accept && (acc == AccWo);
  assign stg_busy = (stg_count_q != '0);
  assign stg_pop = stg_busy && fifo_push_ready_i;

  always_comb begin
    if (stg_busy) begin
      fifo_push_valid_o = 1'b1;
      fifo_push_data_o  = {stg_last_q && (stg_count_q == StgCntW'(1)), stg_q[0]};
    end else begin
      fifo_push_valid_o = src_q && s_valid_i;
      fifo_push_data_o  = {s_last_i, s_data_i};
    end
  end

  assign s_ready_o = src_q && !stg_busy && fifo_push_ready_i;

  // -------------------------------------------------------------------------------------------
  // State
  // -------------------------------------------------------------------------------------------
  logic clear_accept;
  logic start_accept;

  assign start_accept = wr_accept && (paddr == RegCtrl) && ctrl_start;
  assign clear_accept = wr_accept && (paddr == RegCtrl) && ctrl_clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      src_q <= 1'b0;
      tck_div_q <= Cfg.scan.tck_div_rst;
      irq_en_q <= '0;
      irq_status_q <= '0;
      dr_pre_q <= Cfg.scan.dr_pre_rst;
      dr_post_q <= Cfg.scan.dr_post_rst;
      ir_pre_q <= Cfg.scan.ir_pre_rst;
      ir_len_q <= Cfg.scan.ir_len_rst;
      ir_post_q <= Cfg.scan.ir_post_rst;
      op_extest_q <= Cfg.scan.extest_rst;
      op_sample_q <= Cfg.scan.sample_rst;
      lock_q <= 1'b0;
      nb_op_q <= Cfg.scan.non_bsr_op_rst;
      nb_en_q <= Cfg.scan.non_bsr_en_rst;
      running_q <= 1'b0;
      done_q <= 1'b0;
      clamped_q <= 1'b0;
      err_q <= '0;
      stg_q <= '0;
      stg_count_q <= '0;
      stg_last_q <= 1'b0;
      win_data_q <= '0;
      win_pending_q <= 1'b0;
    end else begin
      // Register writes.
      if (wr_accept) begin
        unique case (paddr)
          RegCtrl: src_q <= ctrl_src;
          RegTckDiv: tck_div_q <= 16'(lane_merge(32'(tck_div_q), pwdata, pstrb));
          RegIrqEn: irq_en_q <= 2'(lane_merge(32'(irq_en_q), pwdata, pstrb));
          RegGeomDr: {dr_post_q, dr_pre_q} <= geom_dr_new;
          RegGeomIr: {ir_post_q, ir_len_q, ir_pre_q} <= geom_ir_new;
          RegOpcode:
          {op_sample_q, op_extest_q} <= lane_merge({op_sample_q, op_extest_q}, pwdata, pstrb);
          RegLock: lock_q <= lock_q || reg_wdata[0];
          default: begin
            if (nb_hit) begin
              {nb_en_q[nb_idx], nb_op_q[nb_idx]} <=
                  17'(lane_merge(32'({nb_en_q[nb_idx], nb_op_q[nb_idx]}), pwdata, pstrb));
            end
          end
        endcase
      end

      // Run state.
      if (start_accept) begin
        running_q <= 1'b1;
        done_q <= 1'b0;
        clamped_q <= 1'b0;
        err_q <= '0;
      end else if (clear_accept) begin
        done_q <= 1'b0;
        err_q <= '0;
        stg_count_q <= '0;
      end
      if (err_now) begin
        err_q <= err_new;
        running_q <= 1'b0;
      end else if (running_q && finished_i && !start_accept) begin
        running_q <= 1'b0;
        done_q <= 1'b1;
      end
      if (running_q && clamped_i) begin
        clamped_q <= 1'b1;
      end

      // Interrupt status: set by events, cleared by writing ones.
      if (wr_accept && (paddr == RegIrqStatus)) begin
        irq_status_q <= irq_status_q & ~reg_wdata[1:0];
      end
      if (err_now) begin
        irq_status_q[IrqErrorBit] <= 1'b1;
      end
      if (running_q && finished_i && !err_now && !start_accept) begin
        irq_status_q[IrqDoneBit] <= 1'b1;
      end

      // Staging: load with the enabled lanes in order, drain one a cycle.
      if (push_accept) begin
        stg_q <= stg_load;
        stg_count_q <= push_n;
        stg_last_q <= (paddr == RegPushLast);
      end else if (stg_pop) begin
        stg_q <= {8'h00, stg_q[Lanes-1:1]};
        stg_count_q <= stg_count_q - 1'b1;
      end
      if (clear_accept) begin
        stg_count_q <= '0;
      end

      // Window reads: requested in the setup phase, answered by the store.
      if (setup && !pwrite && (acc == AccWin)) begin
        win_pending_q <= 1'b1;
      end else if (win_rvalid_i || !apb_req_i.psel) begin
        win_pending_q <= 1'b0;
      end
      if (win_rvalid_i) begin
        win_data_q <= win_rdata_i;
      end
    end
  end

  // -------------------------------------------------------------------------------------------
  // Read data
  // -------------------------------------------------------------------------------------------
  logic [DataW-1:0] status_word;
  logic [DataW-1:0] rdata;

  always_comb begin
    status_word = '0;
    status_word[StRunningBit] = running_q;
    status_word[StWaitingBit] = running_q && waiting_i;
    status_word[StDoneBit] = done_q;
    status_word[StErrorBit] = err_q.valid;
    status_word[StLandingBit] = landing_active_i;
    status_word[StClampedBit] = clamped_q;
    status_word[StSyncedBit] = fol_i.synced;
    status_word[StEotBit] = eot_i;
    status_word[StTapStateLsb+:4] = fol_i.state;
    status_word[StBsrClassBit] = fol_i.bsr_class;
  end

  always_comb begin
    rdata = '0;
    unique case (paddr)
      RegId: rdata = SvfIdValue;
      RegBuild0: rdata = {Cfg.max_ir, Cfg.max_vector};
      RegBuild1: rdata = {8'd0, Cfg.fifo_depth, Cfg.max_hdr};
      RegBuild2: rdata = {Cfg.scan.bsr_len, Cfg.scan.tck_div_min};
      RegCtrl: rdata = 32'(src_q) << CtrlSrcBit;
      RegStatus: rdata = status_word;
      RegErrCause: rdata = 32'(err_q.cause);
      RegErrLine: rdata = 32'(err_q.line);
      RegErrCmd: rdata = err_q.index;
      RegErrBit: rdata = 32'(err_q.bit_pos);
      RegErrTdoExp: rdata = err_q.tdo_exp;
      RegErrTdoAct: rdata = err_q.tdo_act;
      RegErrTdoMask: rdata = err_q.tdo_mask;
      RegCmdCount: rdata = cmd_count_i;
      RegByteCount: rdata = byte_count_i;
      RegTckDiv: rdata = 32'(tck_div_q);
      RegCurTckDiv: rdata = 32'(cur_tck_div_i);
      RegFifoLevel: rdata = 32'(fifo_level_i);
      RegIrqEn: rdata = 32'(irq_en_q);
      RegIrqStatus: rdata = 32'(irq_status_q);
      RegGeomDr: rdata = {dr_post_q, dr_pre_q};
      RegGeomIr: rdata = {8'd0, ir_post_q, ir_len_q, ir_pre_q};
      RegOpcode: rdata = {op_sample_q, op_extest_q};
      RegLock: rdata = 32'(lock_q);
      default: begin
        if (nb_hit) begin
          rdata = 32'({nb_en_q[nb_idx], nb_op_q[nb_idx]});
        end else if (acc == AccWin) begin
          rdata = win_rvalid_i ? win_rdata_i : win_data_q;
        end
      end
    endcase
  end

  always_comb begin
    apb_rsp_o = '0;
    apb_rsp_o.pready = pready;
    apb_rsp_o.pslverr = pready && transfer_err;
    apb_rsp_o.prdata = (pready && !pwrite && !transfer_err) ? rdata : '0;
  end

  // Window port of the BSR store: MASK and SAFE only.
  always_comb begin
    win_req_o = '0;
    win_req_o.write = wr_accept && (acc == AccWin);
    win_req_o.read = setup && !pwrite && (acc == AccWin);
    win_req_o.sel = win_safe ? WinSelSafe : WinSelMask;
    win_req_o.word = 8'(win_word);
    win_req_o.wdata = pwdata;
    win_req_o.wstrb = pstrb;
  end

  // Runtime registers of the reused units: the geometry and opcodes from here, the rest (strobe,
  // polling, flash) have no use in the player and keep their configured reset values.
  always_comb begin
    rt_o = '0;
    rt_o.tck_div = tck_div_q;
    rt_o.settle = Cfg.scan.settle_rst;
    rt_o.strobe_setup = Cfg.scan.strobe_setup_rst;
    rt_o.strobe_width = Cfg.scan.strobe_width_rst;
    rt_o.strobe_hold = Cfg.scan.strobe_hold_rst;
    rt_o.poll_max = Cfg.scan.poll_max_rst;
    rt_o.poll_en = 1'b0;
    rt_o.dr_pre = dr_pre_q;
    rt_o.dr_post = dr_post_q;
    rt_o.ir_pre = ir_pre_q;
    rt_o.ir_len = ir_len_q;
    rt_o.ir_post = ir_post_q;
    rt_o.op_extest = op_extest_q;
    rt_o.op_sample = op_sample_q;
    rt_o.non_bsr_op = nb_op_q;
    rt_o.non_bsr_en = nb_en_q;
  end

  assign tck_div_o = tck_div_q;
  assign start_o = start_accept;
  assign clear_o = clear_accept;
  assign running_o = running_q;
  assign freeze_o = err_q.valid || err_now;
  assign land_start_o = err_now || abort_idle;
  assign fifo_flush_o = clear_accept;
  assign irq_o = |(irq_status_q & irq_en_q);

`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !rst_ni;

  // Protocol (input): an access phase holds until PREADY.
  assert property (@(posedge clk_i) disable iff (in_reset)
      (access && !pready) |=> (apb_req_i.psel && apb_req_i.penable &&
      $stable(
      apb_req_i.paddr
  ) && $stable(
      apb_req_i.pwrite
  )))
  else $error("svf_regs: access phase dropped or changed before PREADY");
  // PSLVERR only with PREADY, and a refused transfer changes nothing it names.
  assert property (@(posedge clk_i) disable iff (in_reset) apb_rsp_o.pslverr |-> apb_rsp_o.pready)
  else $error("svf_regs: PSLVERR without PREADY");
  assert property (@(posedge clk_i) disable iff (in_reset)
      apb_rsp_o.pslverr |-> (!win_req_o.write && !push_accept && !start_accept && !clear_accept))
  else $error("svf_regs: refused transfer had an effect");
  // The staging register never overflows the FIFO, and one error is latched at a time.
  assert property (@(posedge clk_i) disable iff (in_reset) push_accept |-> (stg_count_q == '0))
  else $error("svf_regs: staging reloaded before drained");
  // Staged bytes had their room checked when the PUSH was taken, and nothing else fills the FIFO
  // while they drain, so they never wait; a stream byte taken is the FIFO's push in that cycle,
  // never one of the staged bytes' slots.
  assert property (@(posedge clk_i) disable iff (in_reset) stg_busy |-> fifo_push_ready_i)
  else $error("svf_regs: staged byte found the FIFO full");
  assert property (@(posedge clk_i) disable iff (in_reset)
      (s_valid_i && s_ready_o) |->
      (fifo_push_valid_o && fifo_push_ready_i && (fifo_push_data_o == {s_last_i, s_data_i})))
  else $error("svf_regs: stream byte taken but not pushed into the FIFO");
  assert property (@(posedge clk_i) disable iff (in_reset) err_now |-> !err_q.valid)
  else $error("svf_regs: second error latched");
  // CTRL byte lanes without their PSTRB bit change nothing: no action from lane 0, SRC kept.
  assert property (@(posedge clk_i) disable iff (in_reset)
      (wr_accept && (paddr == RegCtrl) && !pstrb[CtrlActLane]) |->
      (!start_accept && !clear_accept && !abort_run && !abort_idle))
  else $error("svf_regs: CTRL action from a disabled byte lane");
  assert property (@(posedge clk_i) disable iff (in_reset)
      (wr_accept && (paddr == RegCtrl) && !pstrb[CtrlSrcLane]) |=> $stable(
      src_q
  ))
  else $error("svf_regs: SRC changed from a disabled byte lane");
`endif

endmodule
