// tb_landing_env: one fulcrum_safe_landing with models written from the specification: the pin
// flops with the ownership mux, a behavioural TAP follower status, a behavioural 1149.1 chain
// (bypass bits, target BSR), a tick source, a stimulus program and a checker of sections 2 and 5.
module tb_landing_env
  import fulcrum_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter int unsigned EnvId = 0,
    // 1: every combination of start state and follower mode; N: every N-th one (long BSRs).
    parameter int unsigned StatesStride = 1
) (
    input  logic clk_i,
    output bit   finished_o
);
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned BsrLen = int'(Cfg.bsr_len);
  localparam bit ResyncEn = Cfg.resync_en;
  localparam int unsigned TailEdges = 5;  // TMS-high edges that end every case
  localparam int unsigned SyncEdges = 5;  // consecutive TMS-high edges that synchronize
  localparam int unsigned TickLatencyMax = 2;  // tick cycle to pin change, cycles
  localparam int unsigned DoneLatencyMax = 4;  // final TCK fall at the pins to done_o, cycles
  localparam int unsigned ResyncLatencyMax = 4;  // PRESETn release to active_o, cycles
  localparam int unsigned SrcHalf = 3;  // half period of the other pin sources, cycles
  localparam int unsigned DrCountMax = 65535;
  localparam int unsigned IrCountMax = 255;
  localparam int unsigned IdleCheckTicks = 40;  // ticks watched for a landing that must not start

  typedef enum int {
    CaseUnknown,
    CaseDrImage,
    CaseIrFill,
    CaseFiveHigh
  } land_case_e;

  typedef enum int {
    ModeSyncBsr,
    ModeSyncOther,
    ModeUnsync
  } start_mode_e;

  // How the pins look when the landing starts.
  typedef enum int {
    EndTckLow,   // legacy traffic stopped with TCK low
    EndTckHigh,  // legacy traffic stopped right after a rising edge
    EndOeOff,    // legacy enable off (TCK raw level random)
    EndDriver    // the engine's driver still busy: a WE# strobe, optionally edges
  } start_end_e;

  typedef struct packed {
    logic tck;
    logic tms;
    logic tdi;
  } eff_t;

  typedef struct packed {
    logic tms;
    logic tdi;
  } edge_t;

  typedef struct {
    longint unsigned cyc;
    eff_t            old_v;
    eff_t            new_v;
  } change_t;

  typedef struct {
    longint unsigned  cyc;
    follower_status_t fol;
    tap_state_e       tap;
    bit               tap_bsr;  // the target's instruction selects the BSR
  } tick_t;

  // -----------------------------------------------------------------------------------------
  // Signals
  // -----------------------------------------------------------------------------------------
  logic                             rst_n;
  logic                             tick;
  logic                             start;
  logic                             driver_idle;
  rt_cfg_t                          rt;
  follower_status_t                 fol_q;
  follower_status_t                 fol_d;
  pin_req_t                         pins_q;
  pin_req_t                         sel_req;
  pin_req_t                         land_req;
  pin_req_t                         src_req;
  logic                             src_drive;
  logic                             land_drive;
  logic                             land_active;
  logic                             land_done;
  logic                             land_image_start;
  logic             [    CellW-1:0] safe_cell;
  logic                             safe_bit;
  logic             [BsrLenMax-1:0] safe_vec;
  int unsigned                      tick_period;
  int unsigned                      tick_cnt;

  fulcrum_safe_landing #(
      .Cfg(Cfg)
  ) dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .tick_i       (tick),
      .start_i      (start),
      .driver_idle_i(driver_idle),
      .rt_i         (rt),
      .fol_i        (fol_q),
      .pins_i       (pins_q),
      .req_o        (land_req),
      .drive_o      (land_drive),
      .active_o     (land_active),
      .done_o       (land_done),
      .image_start_o(land_image_start),
      .safe_cell_o  (safe_cell),
      .safe_bit_i   (safe_bit)
  );

  // bsr_store port: SAFE by cell, cells at or above BSR_LEN read 0.
  assign safe_bit = (int'(safe_cell) < BsrLen) ? safe_vec[safe_cell] : 1'b0;

  function automatic string tag();
    return $sformatf("[env%0d bsr%0d resync%0d]", EnvId, BsrLen, ResyncEn);
  endfunction

  function automatic void fail_if(bit condition, string message);
    if (condition) tb_util_pkg::check(1'b0, {tag(), " ", message});
  endfunction

  function automatic void expect_that(bit condition, string message);
    tb_util_pkg::check(condition, {tag(), " ", message});
  endfunction

  // Effective levels at the target (board pull-ups and pull-down).
  function automatic logic eff_tck(pin_req_t p);
    return p.oe & p.tck;
  endfunction
  function automatic logic eff_tms(pin_req_t p);
    return p.oe ? p.tms : 1'b1;
  endfunction
  function automatic logic eff_tdi(pin_req_t p);
    return p.oe ? p.tdi : 1'b1;
  endfunction
  function automatic eff_t eff_of(pin_req_t p);
    return '{tck: eff_tck(p), tms: eff_tms(p), tdi: eff_tdi(p)};
  endfunction

  function automatic int unsigned dr_total();
    return int'(rt.dr_pre) + BsrLen + int'(rt.dr_post);
  endfunction
  function automatic int unsigned ir_total();
    return int'(rt.ir_pre) + int'(rt.ir_len) + int'(rt.ir_post);
  endfunction
  function automatic logic [OpcodeW-1:0] ir_mask();
    return OpcodeW'((32'd1 << rt.ir_len) - 1);
  endfunction

  // -----------------------------------------------------------------------------------------
  // Tick source (tck_gen's role): one pulse every tick_period cycles.
  // -----------------------------------------------------------------------------------------
  initial begin
    tick = 1'b0;
    tick_cnt = 0;
    tick_period = 8;
  end

  always @(posedge clk_i) begin
    if (tick_cnt + 1 >= tick_period) begin
      tick_cnt <= 0;
      tick <= 1'b1;
    end else begin
      tick_cnt <= tick_cnt + 1;
      tick <= 1'b0;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Pin flops with the ownership of section 3: landing, else the other source, else hold.
  // -----------------------------------------------------------------------------------------
  always_comb begin
    if (land_drive) sel_req = land_req;
    else if (src_drive) sel_req = src_req;
    else sel_req = pins_q;
  end

  always @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) pins_q <= PinsReset;
    else pins_q <= sel_req;
  end

  logic rise_now;
  assign rise_now = eff_tck(sel_req) && !eff_tck(pins_q);

  // -----------------------------------------------------------------------------------------
  // Behavioural follower status (section 4), updated with the pin flops.
  // -----------------------------------------------------------------------------------------
  logic        [IrShadowMax-1:0] fshadow_q;
  logic        [IrShadowMax-1:0] fshadow_d;
  int unsigned                   fircnt_q;
  int unsigned                   fircnt_d;
  int unsigned                   fhigh_q;
  int unsigned                   fhigh_d;

  function automatic logic decode_bsr_class(logic [IrShadowMax-1:0] shadow, int unsigned count);
    logic [OpcodeW-1:0] opcode;
    int unsigned total;
    total = ir_total();
    if (count < total) return 1'b1;  // unknown instruction
    opcode = '0;
    for (int j = 0; j < int'(rt.ir_len); j++) begin
      opcode[j] = shadow[IrShadowMax-total+int'(rt.ir_pre)+j];
    end
    return (opcode == (rt.op_extest & ir_mask())) || (opcode == (rt.op_sample & ir_mask()));
  endfunction

  always_comb begin
    tap_state_e cur;
    tap_state_e nxt;
    logic tms;
    logic tdi;
    int unsigned dr_count;
    fol_d = fol_q;
    fshadow_d = fshadow_q;
    fircnt_d = fircnt_q;
    fhigh_d = fhigh_q;
    dr_count = int'(fol_q.dr_count);
    if (land_image_start) dr_count = 0;
    if (rise_now) begin
      tms = eff_tms(sel_req);
      tdi = eff_tdi(sel_req);
      fhigh_d = tms ? ((fhigh_q < SyncEdges) ? fhigh_q + 1 : SyncEdges) : 0;
      if (!fol_q.synced) begin
        fol_d.state = TapReset;
        if (fhigh_d >= SyncEdges) begin
          fol_d.synced = 1'b1;
          fol_d.bsr_class = 1'b0;
        end
      end else begin
        cur = fol_q.state;
        nxt = tap_next(cur, tms);
        if (cur == TapShiftIr) begin
          fshadow_d = {tdi, fshadow_q[IrShadowMax-1:1]};
          fircnt_d  = (fircnt_q < IrCountMax) ? fircnt_q + 1 : IrCountMax;
        end
        if (cur == TapShiftDr && dr_count < DrCountMax) dr_count = dr_count + 1;
        if (nxt == TapCaptureIr) fircnt_d = 0;
        if (nxt == TapCaptureDr) dr_count = 0;
        if (nxt == TapUpdateIr) fol_d.bsr_class = decode_bsr_class(fshadow_d, fircnt_d);
        if (nxt == TapReset) fol_d.bsr_class = 1'b0;
        fol_d.state = nxt;
      end
    end
    fol_d.dr_count = PosW'(dr_count);
    fol_d.count_is_len = (dr_count == dr_total());
  end

  always @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      fol_q <= '{
          state: TapReset,
          synced: 1'b0,
          bsr_class: 1'b0,
          dr_count: '0,
          count_is_len: 1'b0
      };
      fshadow_q <= '0;
      fircnt_q <= 0;
      fhigh_q <= 0;
    end else begin
      fol_q <= fol_d;
      fshadow_q <= fshadow_d;
      fircnt_q <= fircnt_d;
      fhigh_q <= fhigh_d;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Behavioural chain: DR_PRE / IR_PRE bits nearest TDO, the target, DR_POST / IR_POST bits.
  // Index 0 of a chain queue is the bit nearest TDO. PRESETn does not reach the target.
  // -----------------------------------------------------------------------------------------
  tap_state_e               tap_state;
  logic       [OpcodeW-1:0] tap_instr;
  bit                       ir_chain  [$];
  bit                       dr_chain  [$];

  function automatic logic [OpcodeW-1:0] idcode_opcode();
    // Of 2, 3, 0, 1 at most three are EXTEST, SAMPLE or BYPASS.
    for (int unsigned k = 0; k < 4; k++) begin
      logic [OpcodeW-1:0] op;
      op = OpcodeW'((k + 2) % 4) & ir_mask();
      if (op != (rt.op_extest & ir_mask()) && op != (rt.op_sample & ir_mask()) && op != ir_mask())
        return op;
    end
    return '0;
  endfunction

  function automatic logic [OpcodeW-1:0] bypass_opcode();
    return ir_mask();
  endfunction

  function automatic bit tap_bsr_selected();
    return ((tap_instr & ir_mask()) == (rt.op_extest & ir_mask())) ||
        ((tap_instr & ir_mask()) == (rt.op_sample & ir_mask()));
  endfunction

  function automatic void chain_capture_dr();
    dr_chain.delete();
    for (int i = 0; i < int'(rt.dr_pre); i++) dr_chain.push_back(1'b0);
    if (tap_bsr_selected()) begin
      for (int i = 0; i < BsrLen; i++) dr_chain.push_back(1'($urandom_range(0, 1)));
    end else begin
      dr_chain.push_back(1'b0);
    end
    for (int i = 0; i < int'(rt.dr_post); i++) dr_chain.push_back(1'b0);
  endfunction

  function automatic void chain_capture_ir();
    ir_chain.delete();
    for (int i = 0; i < int'(ir_total()); i++) begin
      ir_chain.push_back((i == int'(rt.ir_pre)) ? 1'b1 : 1'b0);
    end
  endfunction

  function automatic void chain_randomize();
    ir_chain.delete();
    dr_chain.delete();
    for (int i = 0; i < int'(ir_total()); i++) ir_chain.push_back(1'($urandom_range(0, 1)));
    for (int i = 0; i < int'(dr_total()); i++) dr_chain.push_back(1'($urandom_range(0, 1)));
  endfunction

  // -----------------------------------------------------------------------------------------
  // Checker state of the landing in progress.
  // -----------------------------------------------------------------------------------------
  longint unsigned cyc;
  bit in_reset;
  longint unsigned release_cyc;
  bit resync_pending;
  bit start_check_due;
  longint unsigned start_cyc;
  bit start_cyc_valid;

  bit sess_on;
  bit sess_resync;
  longint unsigned sess_start_cyc;
  bit sess_seen_idle;
  longint unsigned sess_idle_cyc;
  bit sess_drove;
  bit sess_drop_reported;
  tick_t sess_ticks[$];
  change_t sess_changes[$];
  longint unsigned sess_images[$];
  int unsigned sess_rises;
  int unsigned sess_upd_dr;
  int unsigned sess_upd_dr_bsr;
  int unsigned sess_upd_ir;
  bit sess_upd_ir_bypass;

  // Results of the last completed landing, for the program.
  int unsigned done_count;
  int unsigned abort_count;
  land_case_e last_case;
  int unsigned last_edges;
  int tick_latency;  // -1 until the first landing measured it
  int unsigned case_count[4];  // completed landings by case
  int unsigned ignored_starts;  // start_i pulses seen while a landing was active

  // Bits of the safe image as the specification gives them.
  function automatic logic image_bit(int unsigned i, logic bypass_value);
    int unsigned pre;
    pre = int'(rt.dr_pre);
    if (i < pre || i >= pre + BsrLen) return bypass_value;
    return safe_vec[i-pre];
  endfunction

  // Reference model of section 5: the expected {TMS, TDI} of every rising edge.
  function automatic void build_expected(input land_case_e lc, input tap_state_e start_state,
                                         output edge_t seq[$], output int unsigned nav_edges);
    tap_state_e  s;
    int unsigned len;
    seq.delete();
    nav_edges = 0;
    len = dr_total();
    case (lc)
      CaseFiveHigh: begin
        for (int k = 0; k < int'(TailEdges); k++) seq.push_back('{tms: 1'b1, tdi: 1'b1});
      end
      CaseDrImage: begin
        s = start_state;
        while (s != TapShiftDr) begin
          logic tms;
          tms = (s == TapPauseDr);
          seq.push_back('{tms: tms, tdi: 1'b1});
          s = tap_next(s, tms);
          nav_edges++;
        end
        for (int unsigned i = 0; i < len; i++) begin
          seq.push_back('{tms: (i == len - 1), tdi: image_bit(i, 1'b0)});
        end
        for (int k = 0; k < int'(TailEdges); k++) seq.push_back('{tms: 1'b1, tdi: 1'b1});
      end
      CaseIrFill: begin
        s = start_state;
        while (s != TapShiftIr) begin
          logic tms;
          tms = (s == TapPauseIr);
          seq.push_back('{tms: tms, tdi: 1'b1});
          s = tap_next(s, tms);
          nav_edges++;
        end
        for (int unsigned i = 0; i < ir_total(); i++) begin
          seq.push_back('{tms: (i == ir_total() - 1), tdi: 1'b1});
        end
        for (int k = 0; k < int'(TailEdges); k++) seq.push_back('{tms: 1'b1, tdi: 1'b1});
      end
      default: begin  // UNKNOWN
        seq.push_back('{tms: 1'b0, tdi: 1'b1});
        seq.push_back('{tms: 1'b0, tdi: 1'b1});
        seq.push_back('{tms: 1'b1, tdi: 1'b1});
        seq.push_back('{tms: 1'b0, tdi: 1'b1});
        seq.push_back('{tms: 1'b0, tdi: 1'b1});
        nav_edges = 5;
        for (int unsigned i = 0; i < len; i++) begin
          seq.push_back('{tms: (i == len - 1), tdi: image_bit(i, 1'b1)});
        end
        seq.push_back('{tms: 1'b0, tdi: 1'b1});
        for (int unsigned i = 0; i < len; i++) begin
          seq.push_back('{tms: (i == len - 1), tdi: image_bit(i, 1'b1)});
        end
        for (int k = 0; k < int'(TailEdges); k++) seq.push_back('{tms: 1'b1, tdi: 1'b1});
      end
    endcase
  endfunction

  function automatic land_case_e case_of(follower_status_t f);
    if (!f.synced) return CaseUnknown;
    if (tap_in_dr_body(f.state) && f.bsr_class) return CaseDrImage;
    if (tap_in_ir_body(f.state)) return CaseIrFill;
    return CaseFiveHigh;
  endfunction

  // Ticks are recorded in cycle order: binary search.
  function automatic int find_tick(longint unsigned at_cyc);
    int lo;
    int hi;
    lo = 0;
    hi = sess_ticks.size() - 1;
    while (lo <= hi) begin
      int mid;
      mid = (lo + hi) / 2;
      if (sess_ticks[mid].cyc == at_cyc) return mid;
      if (sess_ticks[mid].cyc < at_cyc) lo = mid + 1;
      else hi = mid - 1;
    end
    return -1;
  endfunction

  // Offline checks of one landing, at done_o.
  function automatic void analyze(longint unsigned done_cyc);
    int rise_idx[$];
    int r0;
    int first_fall;
    int eligible;
    int latency;
    int last_fall_tick;
    bit final_fall_seen;
    longint unsigned final_fall_cyc;
    land_case_e lc;
    edge_t exp_seq[$];
    int unsigned nav_edges;
    tap_state_e tap_at_start;
    int first_diff;
    string diff_msg;

    foreach (sess_changes[k]) begin
      if (!sess_changes[k].old_v.tck && sess_changes[k].new_v.tck) rise_idx.push_back(k);
    end
    if (rise_idx.size() == 0) begin
      expect_that(1'b0, "landing made no rising edge");
      return;
    end
    // The tick that made the first rising edge fixes the tick-to-pin latency.
    r0 = -1;
    foreach (sess_ticks[t]) if (sess_ticks[t].cyc <= sess_changes[rise_idx[0]].cyc) r0 = t;
    if (r0 < 1) begin
      expect_that(1'b0, "first rising edge not preceded by a fall tick of the landing");
      return;
    end
    latency = int'(sess_changes[rise_idx[0]].cyc - sess_ticks[r0].cyc);
    expect_that(latency <= int'(TickLatencyMax), $sformatf(
                "tick to pin latency %0d cycles (at most %0d)", latency, TickLatencyMax));
    if (tick_latency < 0) tick_latency = latency;
    expect_that(latency == tick_latency, $sformatf(
                "tick to pin latency %0d differs from earlier landings (%0d)", latency, tick_latency
                ));
    first_fall = r0 - 1;

    // Driving starts at the first or second tick once the driver is idle.
    eligible   = -1;
    foreach (sess_ticks[t]) begin
      if (eligible < 0 && sess_ticks[t].cyc >= sess_idle_cyc) eligible = t;
    end
    expect_that(sess_seen_idle && (first_fall == eligible || first_fall == eligible + 1), $sformatf(
                "first fall tick is tick %0d, driver idle from tick %0d", first_fall, eligible));

    // Case and expected sequence from the follower when driving starts.
    lc = case_of(sess_ticks[first_fall].fol);
    tap_at_start = sess_ticks[first_fall].tap;
    build_expected(lc, sess_ticks[first_fall].fol.state, exp_seq, nav_edges);
    last_case  = lc;
    last_edges = rise_idx.size();
    case_count[lc]++;
    expect_that(rise_idx.size() == exp_seq.size(), $sformatf(
                "%s: %0d rising edges, expected %0d", lc.name(), rise_idx.size(), exp_seq.size()));
    // First difference of TMS/TDI against the reference sequence.
    first_diff = -1;
    for (int k = 0; k < rise_idx.size() && k < exp_seq.size(); k++) begin
      change_t ch;
      ch = sess_changes[rise_idx[k]];
      if (first_diff < 0 && (ch.new_v.tms != exp_seq[k].tms || ch.new_v.tdi != exp_seq[k].tdi))
        first_diff = k;
    end
    diff_msg = $sformatf("%s: TMS/TDI of every edge as the reference", lc.name());
    if (first_diff >= 0) begin
      change_t ch;
      ch = sess_changes[rise_idx[first_diff]];
      diff_msg = $sformatf(
          "%s edge %0d: TMS %0b TDI %0b, expected TMS %0b TDI %0b",
          lc.name(),
          first_diff,
          ch.new_v.tms,
          ch.new_v.tdi,
          exp_seq[first_diff].tms,
          exp_seq[first_diff].tdi
      );
    end
    expect_that(first_diff < 0, diff_msg);

    // Every rising edge on its rise tick, no tick lost.
    for (int k = 0; k < rise_idx.size(); k++) begin
      int t;
      t = r0 + 2 * k;
      if (t >= sess_ticks.size() ||
          sess_changes[rise_idx[k]].cyc != sess_ticks[t].cyc + longint'(latency)) begin
        expect_that(1'b0, $sformatf(
                    "rising edge %0d not on rise tick %0d of the landing", k, 2 * k + 1));
        break;
      end
    end

    // Every pin change on a tick of the landing: rises on rise ticks, all else on fall ticks.
    last_fall_tick  = first_fall + 2 * int'(rise_idx.size());
    final_fall_seen = 1'b0;
    final_fall_cyc  = 0;
    foreach (sess_changes[k]) begin
      change_t ch;
      int t;
      bit is_rise;
      bit tms_tdi_changed;
      ch = sess_changes[k];
      t = (ch.cyc >= longint'(latency)) ? find_tick(ch.cyc - longint'(latency)) : -1;
      is_rise = !ch.old_v.tck && ch.new_v.tck;
      tms_tdi_changed = (ch.old_v.tms != ch.new_v.tms) || (ch.old_v.tdi != ch.new_v.tdi);
      fail_if(t < first_fall || t > last_fall_tick, $sformatf(
              "pin change at cycle %0d not on a tick of the landing", ch.cyc));
      if (t >= first_fall) begin
        if (is_rise) begin
          fail_if(((t - first_fall) % 2) != 1, $sformatf(
                  "TCK rose at cycle %0d on a fall tick", ch.cyc));
          fail_if(tms_tdi_changed, $sformatf(
                  "TMS/TDI changed with the rising TCK at cycle %0d", ch.cyc));
        end else begin
          fail_if(((t - first_fall) % 2) != 0, $sformatf(
                  "TMS/TDI/TCK fall at cycle %0d on a rise tick", ch.cyc));
          fail_if(tms_tdi_changed && ch.new_v.tck, $sformatf(
                  "TMS/TDI changed while TCK high at cycle %0d", ch.cyc));
        end
        if (t == last_fall_tick && ch.old_v.tck && !ch.new_v.tck) begin
          final_fall_seen = 1'b1;
          final_fall_cyc  = ch.cyc;
        end
      end
    end
    expect_that(final_fall_seen, "TCK brought low at the fall tick after the last rising edge");
    if (final_fall_seen) begin
      expect_that(done_cyc > final_fall_cyc && done_cyc <= final_fall_cyc + DoneLatencyMax,
                  $sformatf("done_o %0d cycles after the final TCK fall", done_cyc - final_fall_cyc
                  ));
    end

    // image_start: once, at the image's first fall tick, for DR_IMAGE only.
    case (lc)
      CaseDrImage: begin
        int fi;
        fi = first_fall + 2 * int'(nav_edges);
        expect_that(sess_images.size() == 1, $sformatf(
                    "DR_IMAGE: %0d image_start pulses, expected 1", sess_images.size()));
        if (sess_images.size() >= 1 && fi + 1 < sess_ticks.size()) begin
          expect_that(sess_images[0] >= sess_ticks[fi].cyc && sess_images[0] < sess_ticks[fi+1].cyc,
                      $sformatf(
                      "DR_IMAGE: image_start at cycle %0d, first image fall tick %0d",
                      sess_images[0],
                      sess_ticks[fi].cyc
                      ));
        end
        expect_that(
            sess_upd_dr == 1 && sess_upd_ir == 0 &&
                        sess_upd_dr_bsr == (sess_ticks[first_fall].tap_bsr ? 1 : 0),
            $sformatf(
            "DR_IMAGE: updates DR %0d (BSR %0d) IR %0d, expected one Update-DR",
            sess_upd_dr,
            sess_upd_dr_bsr,
            sess_upd_ir
            ));
      end
      CaseIrFill: begin
        expect_that(sess_images.size() == 0, "IR_FILL: no image_start");
        expect_that(sess_upd_ir == 1 && sess_upd_dr == 0 && sess_upd_ir_bypass, $sformatf(
                    "IR_FILL: updates IR %0d DR %0d, expected one Update-IR loading all ones",
                    sess_upd_ir,
                    sess_upd_dr
                    ));
      end
      CaseFiveHigh: begin
        expect_that(sess_images.size() == 0, "FIVE_HIGH: no image_start");
        expect_that(sess_upd_ir == 0 && sess_upd_dr == (tap_in_dr_body(tap_at_start) ? 1 : 0),
                    $sformatf(
                    "FIVE_HIGH from %s: updates IR %0d DR %0d",
                    tap_at_start.name(),
                    sess_upd_ir,
                    sess_upd_dr
                    ));
      end
      default: begin
        bit ir_column;
        ir_column = tap_in_ir_body(tap_at_start) || tap_at_start == TapSelectIr;
        expect_that(sess_images.size() <= 2, "UNKNOWN: at most two image_start pulses");
        expect_that(sess_upd_ir + sess_upd_dr == 1 && (ir_column ? sess_upd_ir : sess_upd_dr) == 1,
                    $sformatf(
                    "UNKNOWN from %s: updates IR %0d DR %0d, expected one %s",
                    tap_at_start.name(),
                    sess_upd_ir,
                    sess_upd_dr,
                    ir_column ? "Update-IR" : "Update-DR"
                    ));
      end
    endcase
  endfunction

  // One rising edge at the target.
  function automatic void tap_step(logic tms, logic tdi, bit by_landing);
    tap_state_e nxt;
    nxt = tap_next(tap_state, tms);
    if (tap_state == TapShiftDr && dr_chain.size() > 0) begin
      dr_chain.push_back(tdi);
      void'(dr_chain.pop_front());
    end
    if (tap_state == TapShiftIr && ir_chain.size() > 0) begin
      ir_chain.push_back(tdi);
      void'(ir_chain.pop_front());
    end
    case (nxt)
      TapCaptureDr: chain_capture_dr();
      TapCaptureIr: chain_capture_ir();
      TapUpdateDr: begin
        if (by_landing) begin
          sess_upd_dr++;
          if (tap_bsr_selected()) begin
            bit ok;
            sess_upd_dr_bsr++;
            ok = (dr_chain.size() == dr_total());
            for (int c = 0; ok && c < BsrLen; c++) begin
              int idx;
              idx = int'(rt.dr_pre) + c;
              if (dr_chain[idx] != safe_vec[c]) begin
                ok = 1'b0;
                tb_util_pkg::check(1'b0, $sformatf(
                                   "%s Update-DR under a BSR instruction loads cell %0d = %0b, safe %0b",
                                   tag(),
                                   c,
                                   dr_chain[idx],
                                   safe_vec[c]
                                   ));
              end
            end
            expect_that(ok, "Update-DR under a BSR-selecting instruction loads the safe image");
          end
        end
      end
      TapUpdateIr: begin
        logic [OpcodeW-1:0] op;
        bit all_ones;
        op = '0;
        all_ones = 1'b1;
        for (int j = 0; j < int'(rt.ir_len); j++) begin
          int idx;
          idx   = int'(rt.ir_pre) + j;
          op[j] = ir_chain[idx];
        end
        foreach (ir_chain[b]) all_ones &= ir_chain[b];
        tap_instr = op;
        if (by_landing) begin
          sess_upd_ir++;
          sess_upd_ir_bypass = all_ones;
        end
      end
      TapReset: tap_instr = idcode_opcode();
      default: ;
    endcase
    tap_state = nxt;
  endfunction

  function automatic void open_session();
    sess_on = 1'b1;
    sess_start_cyc = cyc;
    sess_seen_idle = 1'b0;
    sess_idle_cyc = 0;
    sess_drove = 1'b0;
    sess_drop_reported = 1'b0;
    sess_ticks.delete();
    sess_changes.delete();
    sess_images.delete();
    sess_rises = 0;
    sess_upd_dr = 0;
    sess_upd_dr_bsr = 0;
    sess_upd_ir = 0;
    sess_upd_ir_bypass = 1'b0;
  endfunction

  initial begin
    cyc = 0;
    in_reset = 1'b1;
    release_cyc = 0;
    resync_pending = 1'b0;
    start_check_due = 1'b0;
    start_cyc = 0;
    start_cyc_valid = 1'b0;
    sess_on = 1'b0;
    sess_resync = 1'b0;
    done_count = 0;
    abort_count = 0;
    last_case = CaseUnknown;
    last_edges = 0;
    tick_latency = -1;
    ignored_starts = 0;
    foreach (case_count[c]) case_count[c] = 0;
  end

  // The checker samples every cycle's settled values at the clock edge, before the flops move.
  always @(posedge clk_i) begin
    if (!rst_n) begin
      if (sess_on) abort_count++;
      sess_on = 1'b0;
      in_reset = 1'b1;
      start_check_due = 1'b0;
      start_cyc_valid = 1'b0;
    end else begin
      if (in_reset) begin
        in_reset = 1'b0;
        release_cyc = cyc;
        resync_pending = ResyncEn;
      end

      if (start_check_due) begin
        expect_that(land_active, "active_o high in the cycle after start_i");
        start_check_due = 1'b0;
      end
      if (start && !land_active && !sess_on) begin
        start_check_due = 1'b1;
        start_cyc = cyc;
        start_cyc_valid = 1'b1;
      end

      if (land_active && !sess_on) begin
        bit by_start;
        bit by_resync;
        by_start  = start_cyc_valid && (cyc - start_cyc <= 1);
        by_resync = resync_pending && (cyc - release_cyc <= ResyncLatencyMax);
        expect_that(by_start || by_resync, "active_o rises only after start_i or PRESETn resync");
        open_session();
        sess_resync = by_resync && !by_start;
        resync_pending = 1'b0;
        start_cyc_valid = 1'b0;
      end
      if (resync_pending && cyc - release_cyc > ResyncLatencyMax) begin
        expect_that(1'b0, "no landing started by itself after PRESETn with resync_en");
        resync_pending = 1'b0;
      end

      if (sess_on) begin
        if (start) ignored_starts++;
        if (driver_idle && !sess_seen_idle) begin
          sess_seen_idle = 1'b1;
          sess_idle_cyc  = cyc;
        end
        if (land_drive) begin
          fail_if(!sess_seen_idle, "drive_o before driver_idle_i");
          sess_drove = 1'b1;
        end else if (sess_drove && !land_done && !sess_drop_reported) begin
          expect_that(1'b0, "drive_o dropped before done_o");
          sess_drop_reported = 1'b1;
        end
        if (tick)
          sess_ticks.push_back('{cyc: cyc, fol: fol_q, tap: tap_state,
                               tap_bsr: tap_bsr_selected()});
        if (land_drive) begin
          eff_t old_v;
          eff_t new_v;
          old_v = eff_of(pins_q);
          new_v = eff_of(sel_req);
          if (old_v != new_v) sess_changes.push_back('{cyc: cyc, old_v: old_v, new_v: new_v});
          if (rise_now) sess_rises++;
          fail_if(pins_q.we_n && !land_req.we_n, "landing pulled WE# low");
          fail_if(
              rise_now && fol_q.synced && fol_q.bsr_class &&
                  (fol_q.state == TapExit1Dr || fol_q.state == TapExit2Dr) &&
                  eff_tms(
              sel_req) && !fol_q.count_is_len,
              "landing edge into Update-DR with a count other than L (guard would trip)");
        end
        if (land_image_start) sess_images.push_back(cyc);
        if (!land_active && !land_done) begin
          expect_that(1'b0, "active_o fell before done_o");
          sess_on = 1'b0;
        end else if (land_done) begin
          expect_that(pins_q.tck == 1'b0 && pins_q.oe == 1'b1, "done_o with TCK low, enable on");
          expect_that(fol_q.synced && fol_q.state == TapReset && !fol_q.bsr_class,
                      "done_o with the follower synchronized in Test-Logic-Reset, class not BSR");
          expect_that(tap_state == TapReset, $sformatf(
                      "done_o with the target TAP in Test-Logic-Reset (is %s)", tap_state.name()));
          analyze(cyc);
          sess_on = 1'b0;
          done_count++;
        end
      end else begin
        fail_if(land_drive, "drive_o outside a landing");
        fail_if(land_done, "done_o outside a landing");
        fail_if(land_image_start, "image_start_o outside a landing");
      end

      if (rise_now) tap_step(eff_tms(sel_req), eff_tdi(sel_req), land_drive);
    end
    cyc++;
  end

  // Stimulus program. Every timed task has one or two call sites (Verilator inlines timed tasks):
  // edges are planned by functions and played by src_play, landings are listed as jobs.
  // -----------------------------------------------------------------------------------------
  typedef enum int {
    GeomKeep,
    GeomDefault,  // DR_PRE 0, DR_POST 0, IR 0/4/0, EXTEST 0, SAMPLE 1
    GeomWide,     // bypass bits on both sides, other opcodes
    GeomMixed,
    GeomRandom
  } geom_e;

  typedef struct {
    tap_state_e  s;
    start_mode_e mode;
    start_end_e  how;
    bit          wait_edges;     // the driver makes edges before it reports idle
    int unsigned extra_percent;  // start_i pulses while active, percent of cycles
    bit          reset_inside;   // PRESETn in the middle of the landing
    geom_e       geom;
    int unsigned period;         // tick period
  } job_t;

  edge_t plan[$];
  job_t  jobs[$];

  function automatic logic rand_bit();
    return 1'($urandom_range(0, 1));
  endfunction

  function automatic void plan_edge(logic tms, logic tdi);
    plan.push_back('{tms: tms, tdi: tdi});
  endfunction

  function automatic void plan_shift_random(int unsigned n);
    repeat (n) plan_edge(1'b0, rand_bit());
  endfunction

  // Synchronize, then load the target instruction (all other devices BYPASS), to Update-IR.
  function automatic void plan_sync_load(logic [OpcodeW-1:0] opcode, bit short_ir);
    int unsigned n;
    repeat (SyncEdges + 1) plan_edge(1'b1, 1'b1);
    plan_edge(1'b0, 1'b1);
    plan_edge(1'b1, 1'b1);
    plan_edge(1'b1, 1'b1);
    plan_edge(1'b0, 1'b1);
    plan_edge(1'b0, 1'b1);
    n = short_ir ? $urandom_range(1, ir_total() - 1) : ir_total();
    for (int unsigned k = 0; k < n; k++) begin
      logic b;
      if (k >= rt.ir_pre && k < rt.ir_pre + rt.ir_len) b = opcode[k-rt.ir_pre];
      else b = 1'b1;
      plan_edge(k == n - 1, b);
    end
    plan_edge(1'b1, 1'b1);
  endfunction

  // From Update-IR to the given state.
  function automatic void plan_goto(tap_state_e s);
    int unsigned pauses;
    pauses = $urandom_range(1, 4);
    case (s)
      TapReset: repeat (3) plan_edge(1'b1, 1'b1);
      TapIdle: plan_edge(1'b0, 1'b1);
      TapSelectDr: plan_edge(1'b1, 1'b1);
      TapCaptureDr: begin
        plan_edge(1'b1, 1'b1);
        plan_edge(1'b0, 1'b1);
      end
      TapShiftDr, TapExit1Dr, TapPauseDr, TapExit2Dr, TapUpdateDr: begin
        plan_edge(1'b1, 1'b1);
        plan_edge(1'b0, 1'b1);
        plan_edge(1'b0, 1'b1);
        plan_shift_random($urandom_range(0, dr_total() + 3));
        if (s != TapShiftDr) plan_edge(1'b1, rand_bit());  // Exit1-DR
        if (s == TapUpdateDr) plan_edge(1'b1, 1'b1);
        if (s == TapPauseDr || s == TapExit2Dr) repeat (pauses) plan_edge(1'b0, 1'b1);
        if (s == TapExit2Dr) plan_edge(1'b1, 1'b1);
      end
      TapSelectIr: begin
        plan_edge(1'b1, 1'b1);
        plan_edge(1'b1, 1'b1);
      end
      TapCaptureIr: begin
        plan_edge(1'b1, 1'b1);
        plan_edge(1'b1, 1'b1);
        plan_edge(1'b0, 1'b1);
      end
      TapShiftIr, TapExit1Ir, TapPauseIr, TapExit2Ir: begin
        plan_edge(1'b1, 1'b1);
        plan_edge(1'b1, 1'b1);
        plan_edge(1'b0, 1'b1);
        plan_edge(1'b0, 1'b1);
        plan_shift_random($urandom_range(0, ir_total() + 3));
        if (s != TapShiftIr) plan_edge(1'b1, rand_bit());  // Exit1-IR
        if (s == TapPauseIr || s == TapExit2Ir) repeat (pauses) plan_edge(1'b0, 1'b1);
        if (s == TapExit2Ir) plan_edge(1'b1, 1'b1);
      end
      default: ;  // Update-IR: already there
    endcase
  endfunction

  // Random edges that never make five TMS-high edges in a row.
  function automatic void plan_unsync_traffic(int unsigned n);
    for (int unsigned k = 0; k < n; k++)
    plan_edge((k % SyncEdges) != SyncEdges - 1 && rand_bit(), rand_bit());
  endfunction

  // The other source plays the planned edges: TMS/TDI with TCK low, then TCK high.
  task automatic src_play();
    while (plan.size() > 0) begin
      edge_t e;
      e = plan.pop_front();
      @(negedge clk_i);
      src_req.tck  = 1'b0;
      src_req.tms  = e.tms;
      src_req.tdi  = e.tdi;
      src_req.oe   = 1'b1;
      src_req.we_n = 1'b1;
      repeat (SrcHalf) @(negedge clk_i);
      src_req.tck = 1'b1;
      repeat (SrcHalf) @(negedge clk_i);
    end
  endtask

  task automatic pulse_start();
    @(negedge clk_i);
    start = 1'b1;
    @(negedge clk_i);
    start = 1'b0;
  endtask

  task automatic assert_reset(int unsigned n);
    @(negedge clk_i);
    rst_n = 1'b0;
    start = 1'b0;
    src_drive = 1'b0;
    driver_idle = 1'b1;
    repeat (n) @(negedge clk_i);
    rst_n = 1'b1;
  endtask

  function automatic int unsigned landing_budget();
    return (2 * dr_total() + 2 * ir_total() + 64) * 2 * tick_period + 4400;
  endfunction

  // Waits for the next done_o. Extra start pulses (to be ignored) while the landing is active and
  // before its last edges; max_edges is the expected edge count (0: no extra pulses).
  task automatic wait_landing(int unsigned extra_percent, int unsigned max_edges, output bit ok);
    int unsigned n0;
    int unsigned budget;
    int unsigned t;
    n0 = done_count;
    budget = landing_budget();
    t = 0;
    while (done_count == n0 && t < budget) begin
      @(negedge clk_i);
      t++;
      start = land_active && sess_on && (sess_rises + 2 < max_edges) &&
          ($urandom_range(0, 99) < extra_percent);
    end
    @(negedge clk_i);
    start = 1'b0;
    ok = (done_count != n0);
    expect_that(ok, "landing finished within its budget");
  endtask

  // No landing may start: resync_en clear after PRESETn.
  task automatic expect_no_landing();
    int unsigned n0;
    n0 = done_count;
    repeat (IdleCheckTicks * tick_period) @(negedge clk_i);
    expect_that(!land_active && !sess_on && done_count == n0 && !land_drive,
                "no landing after PRESETn with resync_en clear");
  endtask

  function automatic int unsigned expected_edges(land_case_e lc, tap_state_e s);
    edge_t seq[$];
    int unsigned nav;
    build_expected(lc, s, seq, nav);
    return seq.size();
  endfunction

  function automatic land_case_e intended_case(start_mode_e mode, tap_state_e s);
    if (mode == ModeUnsync) return CaseUnknown;
    if (tap_in_dr_body(s) && mode == ModeSyncBsr) return CaseDrImage;
    if (tap_in_ir_body(s)) return CaseIrFill;
    return CaseFiveHigh;
  endfunction

  function automatic void set_geometry(int unsigned pre, int unsigned post, int unsigned ipre,
                                       int unsigned ilen, int unsigned ipost,
                                       logic [OpcodeW-1:0] extest, logic [OpcodeW-1:0] sample);
    rt.dr_pre = 16'(pre);
    rt.dr_post = 16'(post);
    rt.ir_pre = 8'(ipre);
    rt.ir_len = 8'(ilen);
    rt.ir_post = 8'(ipost);
    rt.op_extest = extest;
    rt.op_sample = sample;
    // The board changes with the geometry: the chain model follows it.
    chain_randomize();
    tap_instr = idcode_opcode();
  endfunction

  function automatic void apply_geometry(geom_e g);
    int unsigned pre;
    int unsigned post;
    int unsigned ilen;
    logic [OpcodeW-1:0] extest;
    logic [OpcodeW-1:0] sample;
    case (g)
      GeomDefault: set_geometry(0, 0, 0, 4, 0, 16'h0000, 16'h0001);
      GeomWide: set_geometry(2, 3, 3, 5, 2, 16'h0003, 16'h0011);
      GeomMixed: set_geometry(1, 2, 2, 4, 1, 16'h0000, 16'h0001);
      GeomRandom: begin
        // GEOM_DR: DR_PRE + DR_POST + 1 <= idcode_depth; GEOM_IR: IR_LEN 2..16, IR_TOTAL <= shadow.
        pre = $urandom_range(0, 4);
        post = $urandom_range(0, int'(Cfg.idcode_depth) - 1 - pre);
        ilen = $urandom_range(2, 8);
        extest = OpcodeW'($urandom_range(0, (1 << ilen) - 2));
        do sample = OpcodeW'($urandom_range(0, (1 << ilen) - 2)); while (sample == extest);
        set_geometry(pre, post, $urandom_range(0, 6), ilen, $urandom_range(0, 10), extest, sample);
      end
      default: ;
    endcase
  endfunction

  function automatic void randomize_safe();
    for (int c = 0; c < int'(BsrLenMax); c++) safe_vec[c] = rand_bit();
  endfunction

  // One landing from a prepared start: state, follower mode, pin condition at the start.
  task automatic run_landing(job_t j);
    logic [OpcodeW-1:0] opcode;
    bit short_ir;
    land_case_e want;
    tap_state_e s_at;
    bit ok;
    int unsigned n_done;
    int unsigned max_edges;

    @(negedge clk_i);
    apply_geometry(j.geom);
    randomize_safe();
    tick_period = j.period;

    // Instruction: BSR-selecting (EXTEST, SAMPLE or an unknown short scan), or another one.
    short_ir = 1'b0;
    if (j.mode == ModeSyncOther) begin
      opcode = rand_bit() ? bypass_opcode() : idcode_opcode();
    end else begin
      opcode   = rand_bit() ? rt.op_extest : rt.op_sample;
      short_ir = (j.mode == ModeSyncBsr) && ($urandom_range(0, 3) == 0);
    end
    src_req   = pins_q;
    src_drive = 1'b1;
    plan_sync_load(opcode, short_ir);
    plan_goto(j.s);
    src_play();
    expect_that(tap_state == j.s, $sformatf("setup reached %s (is %s)", j.s.name(), tap_state.name()
                ));
    expect_that(
        fol_q.synced && fol_q.state == j.s &&
                fol_q.bsr_class == (j.mode != ModeSyncOther && j.s != TapReset),
        $sformatf("follower model at %s, class %0b", fol_q.state.name(), fol_q.bsr_class));

    // Pins at the start.
    @(negedge clk_i);
    case (j.how)
      EndTckLow: src_req.tck = 1'b0;
      EndOeOff: begin
        src_req.tck = rand_bit();
        src_req.oe  = 1'b0;
      end
      EndDriver: begin
        // The driver finishes a WE# strobe (and possibly edges) before it reports idle.
        driver_idle = 1'b0;
        start = (j.mode != ModeUnsync);
        src_req.tck = 1'b0;
        @(negedge clk_i);
        start = 1'b0;
        repeat ($urandom_range(0, 8)) @(negedge clk_i);
        src_req.we_n = 1'b0;
        repeat ($urandom_range(1, 60)) @(negedge clk_i);
        src_req.we_n = 1'b1;
        repeat ($urandom_range(0, 8)) @(negedge clk_i);
        if (j.wait_edges) plan_unsync_traffic($urandom_range(1, 6));
        src_play();
        @(negedge clk_i);
        if (rand_bit()) src_req.tck = 1'b0;
        repeat (SrcHalf) @(negedge clk_i);
      end
      default:   ;  // TCK high after the last edge
    endcase
    repeat (SrcHalf) @(negedge clk_i);
    src_drive   = 1'b0;
    driver_idle = 1'b1;

    if (j.mode == ModeUnsync) begin
      // PRESETn clears the follower; the target keeps its state.
      assert_reset($urandom_range(1, 4));
      if (!ResyncEn) begin
        expect_no_landing();
        // Legacy traffic after reset, never five TMS-high edges in a row: still unsynchronized.
        if (j.how != EndTckLow) begin
          @(negedge clk_i);
          src_req   = pins_q;
          src_drive = 1'b1;
          plan_unsync_traffic($urandom_range(1, 6));
          src_play();
          @(negedge clk_i);
          if (j.how == EndOeOff) src_req.oe = 1'b0;
          @(negedge clk_i);
          src_drive = 1'b0;
        end
      end
    end
    if ((j.mode != ModeUnsync && j.how != EndDriver) || (j.mode == ModeUnsync && !ResyncEn)) begin
      pulse_start();
    end

    // What the landing will see: the program's view of the start.
    s_at = tap_state;
    want = (j.mode == ModeUnsync) ? CaseUnknown : case_of(fol_q);
    if (!j.wait_edges || j.how != EndDriver) begin
      expect_that(want == intended_case(j.mode, j.s), $sformatf(
                  "start %s mode %s: follower gives %s", j.s.name(), j.mode.name(), want.name()));
    end
    max_edges = expected_edges(want, fol_q.state);

    if (j.reset_inside) begin
      int unsigned r;
      n_done = done_count;
      r = $urandom_range(1, max_edges * 2 * tick_period + 20);
      for (int unsigned t = 0; t < r && done_count == n_done; t++) @(negedge clk_i);
      assert_reset($urandom_range(1, 5));
      if (!ResyncEn) begin
        expect_no_landing();
        pulse_start();
      end
      want = CaseUnknown;
      max_edges = expected_edges(CaseUnknown, TapReset);
    end
    wait_landing(j.extra_percent, max_edges, ok);
    if (ok) begin
      expect_that(last_case == want, $sformatf(
                  "start %s (%s, %s%s): case %s, expected %s",
                  s_at.name(),
                  j.mode.name(),
                  j.how.name(),
                  j.reset_inside ? ", PRESETn inside" : "",
                  last_case.name(),
                  want.name()
                  ));
      expect_that(last_edges == max_edges, $sformatf(
                  "%0d edges, expected %0d", last_edges, max_edges));
    end
  endtask

  function automatic void add_job(tap_state_e s, start_mode_e mode, start_end_e how, bit wait_edges,
                                  int unsigned extra_percent, bit reset_inside, geom_e geom,
                                  int unsigned period);
    jobs.push_back('{s: s, mode: mode, how: how, wait_edges: wait_edges,
                   extra_percent: extra_percent, reset_inside: reset_inside, geom: geom,
                   period: period});
  endfunction

  // Every start state under each follower mode, two geometries, varied pin conditions.
  function automatic void plan_states();
    int unsigned combo;
    combo = 0;
    for (int g = 0; g < 2; g++) begin
      for (int m = 0; m < 3; m++) begin
        for (int st = 0; st < 16; st++) begin
          start_end_e how;
          geom_e geom;
          combo++;
          if ((combo % StatesStride) != 0) continue;
          how = start_end_e'((st + m + g) % 4);
          if (m == int'(ModeUnsync) && how == EndDriver) how = EndTckHigh;
          geom = GeomKeep;
          if (jobs.size() == 0 || (m == 0 && st == 0)) geom = (g == 0) ? GeomDefault : GeomWide;
          add_job(tap_state_e'(st), start_mode_e'(m), how, 1'b0, 0, 1'b0, geom,
                  8 + 4 * ((st + m) % 3));
        end
      end
    end
  endfunction

  function automatic void plan_directed();
    geom_e geom;
    geom = GeomMixed;
    // The driver's wait, with and without edges before it reports idle.
    for (int st = 0; st < 16; st += StatesStride) begin
      add_job(tap_state_e'(st), ModeSyncBsr, EndDriver, st[0], 0, 1'b0, geom, 8);
      geom = GeomKeep;
    end
    // start_i ignored while active, including during the driver's wait.
    for (int st = 0; st < 16; st += 3 * StatesStride) begin
      add_job(tap_state_e'(st), ModeSyncBsr, EndDriver, 1'b0, 30, 1'b0, GeomKeep, 8);
      add_job(tap_state_e'(st), ModeUnsync, EndTckLow, 1'b0, 30, 1'b0, GeomKeep, 8);
    end
    // TCK left high and enable off at the start.
    for (int st = 0; st < 16; st += StatesStride) begin
      add_job(tap_state_e'(st), ModeSyncBsr, EndTckHigh, 1'b0, 0, 1'b0, GeomKeep, 9);
      add_job(tap_state_e'(st), ModeSyncOther, EndOeOff, 1'b0, 0, 1'b0, GeomKeep, 10);
    end
    // PRESETn in the middle of a landing, from every follower mode.
    for (int st = 0; st < 16; st += StatesStride) begin
      add_job(tap_state_e'(st), start_mode_e'(st % 3), EndTckLow, 1'b0, 0, 1'b1, GeomKeep, 8);
    end
  endfunction

  function automatic void plan_random(int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      start_mode_e mode;
      start_end_e  how;
      mode = start_mode_e'($urandom_range(0, 2));
      how  = start_end_e'($urandom_range(0, 3));
      if (mode == ModeUnsync && how == EndDriver) how = EndTckLow;
      add_job(tap_state_e'($urandom_range(0, 15)), mode, how, rand_bit(), $urandom_range(0, 1) * 10,
              $urandom_range(0, 6) == 0, ($urandom_range(0, 3) == 0) ? GeomRandom : GeomKeep,
              $urandom_range(8, 20));
    end
  endfunction

  initial begin
    string test;
    int unsigned seed;
    bit ok;
    finished_o = 1'b0;
    rst_n = 1'b0;
    start = 1'b0;
    driver_idle = 1'b1;
    src_drive = 1'b0;
    src_req = PinsReset;
    rt = '0;
    safe_vec = '0;
    if (!$value$plusargs("test=%s", test)) test = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed * 16 + EnvId));
    // The target starts in a random state with a random instruction and random chain contents.
    set_geometry(0, 0, 0, 4, 0, 16'h0000, 16'h0001);
    randomize_safe();
    tap_state = tap_state_e'($urandom_range(0, 15));
    tap_instr = rand_bit() ? rt.op_extest : OpcodeW'($urandom_range(0, 15));
    repeat (3) @(negedge clk_i);
    rst_n = 1'b1;
    // The first landing after PRESETn: by itself with resync_en, else only on start_i.
    if (!ResyncEn) begin
      expect_no_landing();
      pulse_start();
    end
    wait_landing(0, 0, ok);
    if (ok) begin
      expect_that(last_case == CaseUnknown && last_edges == 2 * dr_total() + 11, $sformatf(
                  "first landing after PRESETn: %s with %0d edges (2L+11 = %0d)",
                  last_case.name(),
                  last_edges,
                  2 * dr_total() + 11
                  ));
    end
    case (test)
      "states": plan_states();
      "directed": plan_directed();
      default: plan_random((BsrLen > 256) ? 6 : 40);
    endcase
    while (jobs.size() > 0 && tb_util_pkg::checks_failed < 50) begin
      job_t j;
      j = jobs.pop_front();
      run_landing(j);
    end
    repeat (20) @(negedge clk_i);
    expect_that(!land_active && !land_drive, "idle at the end");
    // The directed lists must reach what they aim at.
    if (test == "states") begin
      foreach (case_count[c]) begin
        land_case_e lc;
        lc = land_case_e'(c);
        expect_that(case_count[c] > 0, $sformatf("states: case %s exercised", lc.name()));
      end
    end
    if (test == "directed") begin
      expect_that(ignored_starts > 0, "directed: start_i pulses while active");
      expect_that(abort_count > 0, "directed: landings cut by PRESETn");
    end
    $display(
        "%s %s: %0d landings (UNKNOWN %0d, DR_IMAGE %0d, IR_FILL %0d, FIVE_HIGH %0d), %0d cut by PRESETn, %0d ignored starts, tick latency %0d",
        tag(), test, done_count, case_count[CaseUnknown], case_count[CaseDrImage],
        case_count[CaseIrFill], case_count[CaseFiveHigh], abort_count, ignored_starts,
        tick_latency);
    finished_o = 1'b1;
  end

endmodule
