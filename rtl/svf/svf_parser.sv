// svf_parser: the SVF grammar, one token per cycle. It keeps the persistent state of every
// command kind, writes hex digits into the free bank of the vector store in arrival order, tracks
// the TAP state the text leaves, and hands the executor one descriptor at a time.
module svf_parser
  import svf_pkg::*;
#(
    parameter svf_cfg_t Cfg = SvfCfgDefault
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  start_i,
    input  logic                                  clear_i,
    input  logic                                  freeze_i,
    input  fulcrum_pkg::tap_state_e               start_state_i,
    input  logic                    [TckDivW-1:0] tck_div_i,
    input  svf_token_t                            tok_i,
    input  logic                                  tok_valid_i,
    output logic                                  tok_ready_o,
    output svf_store_wr_t                         wr_o,
    output svf_desc_t                             desc_o,
    output logic                                  desc_valid_o,
    input  logic                                  desc_ready_i,
    // Only the banks of the used fields matter here, not the lengths or digit counts.
    /* verilator lint_off UNUSEDSIGNAL */
    input  svf_hold_t               [        1:0] hold_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output svf_arith_req_t                        arith_req_o,
    output logic                                  arith_start_o,
    input  logic                                  arith_busy_i,
    input  logic                                  arith_done_i,
    input  logic                    [ ArithW-1:0] arith_result_i,
    input  logic                                  arith_overflow_i,
    output svf_err_t                              err_o,
    output logic                    [ CountW-1:0] cmd_count_o,
    output logic                                  eot_o,
    output logic                                  clamped_o
);

  import fulcrum_pkg::tap_state_e;
  import fulcrum_pkg::TapReset;
  import fulcrum_pkg::TapIdle;
  import fulcrum_pkg::tap_next;

  localparam int unsigned RemW = LenW + 2;  // signed bits left in a field
  localparam int unsigned NibW = $clog2(DigitsPerWord);
  localparam logic [NibW-1:0] NibLast = NibW'(DigitsPerWord - 1);
  localparam logic [TckDivW-1:0] TckDivMax = '1;
  localparam logic [ArithW-1:0] CyclesLimit = ArithW'({CyclesW{1'b1}});
  localparam logic [PathCntW-1:0] PathFull = PathCntW'(PathMax);

  // Capacity of each kind, in bits.
  function automatic logic [MantW-1:0] kind_cap(svf_kind_e kind);
    unique case (kind)
      KindSdr: return MantW'(Cfg.max_vector);
      KindSir: return MantW'(Cfg.max_ir);
      default: return MantW'(Cfg.max_hdr);
    endcase
  endfunction

  function automatic logic kind_ir(svf_kind_e kind);
    return kind inside {KindSir, KindHir, KindTir};
  endfunction

  function automatic svf_seg_e kind_seg(svf_kind_e kind);
    unique case (kind)
      KindHir, KindHdr: return SegHeader;
      KindTir, KindTdr: return SegTrailer;
      default: return SegBody;
    endcase
  endfunction

  // Bits a first nonzero hex digit needs.
  function automatic logic [2:0] digit_bits(logic [3:0] digit);
    if (digit >= 4'd8) return 3'd4;
    if (digit >= 4'd4) return 3'd3;
    if (digit >= 4'd2) return 3'd2;
    return 3'd1;
  endfunction

  typedef enum logic [4:0] {
    PsCmd          = 5'd0,   // a command word (or the end of text)
    PsLen          = 5'd1,   // scan kinds: the length
    PsField        = 5'd2,   // TDI, TDO, MASK, SMASK or ';'
    PsOpen         = 5'd3,   // '(' of a field
    PsDigits       = 5'd4,   // hex digits up to ')'
    PsEndState     = 5'd5,   // ENDIR/ENDDR: the state
    PsSemi         = 5'd6,   // ';' closes the statement
    PsRunFirst     = 5'd7,   // RUNTEST: run state or number
    PsRunNum       = 5'd8,   // RUNTEST: number after the run state
    PsRunUnit      = 5'd9,   // TCK, SCK or SEC
    PsRunAfterCnt  = 5'd10,  // number (min time), ENDSTATE or ';'
    PsRunSec       = 5'd11,  // SEC after the min time
    PsRunArith     = 5'd12,  // converting the min time
    PsRunAfterTime = 5'd13,  // MAXIMUM, ENDSTATE or ';'
    PsRunMaxNum    = 5'd14,
    PsRunMaxSec    = 5'd15,
    PsRunAfterMax  = 5'd16,  // ENDSTATE or ';'
    PsRunEnd       = 5'd17,  // the end state
    PsStateList    = 5'd18,  // STATE: states up to ';'
    PsFreqFirst    = 5'd19,  // FREQUENCY: number or ';'
    PsFreqHz       = 5'd20,
    PsFreqArith    = 5'd21,
    PsTrst         = 5'd22,
    PsHalt         = 5'd23   // end of text or error: nothing more until start or clear
  } ps_e;

  // Field being read: the three stored ones, or SMASK (checked only).
  typedef enum logic [1:0] {
    CurTdi   = 2'd0,
    CurTdo   = 2'd1,
    CurMask  = 2'd2,
    CurSmask = 2'd3
  } cur_field_e;

  // -------------------------------------------------------------------------------------------
  // State
  // -------------------------------------------------------------------------------------------
  ps_e ps_q, ps_d;
  svf_word_e cmd_q, cmd_d;  // command word of the statement
  logic [LineW-1:0] cmd_line_q, cmd_line_d;
  logic [CountW-1:0] cmd_count_q, cmd_count_d;
  tap_state_e cur_state_q, cur_state_d;  // TAP state after the statements parsed
  tap_state_e endir_q, endir_d;
  tap_state_e enddr_q, enddr_d;
  tap_state_e run_state_q, run_state_d;
  tap_state_e run_end_q, run_end_d;
  logic eot_q, eot_d;

  // Persistent per kind.
  logic [KindCount-1:0][LenW-1:0] len_q, len_d;
  svf_field_t [KindCount-1:0] tdi_q, tdi_d;
  svf_field_t [KindCount-1:0] tdo_q, tdo_d;
  svf_field_t [KindCount-1:0] mask_q, mask_d;
  logic [KindCount-1:0][FieldCount-1:0] lat_q, lat_d;  // bank written last, per field

  // Statement scratch.
  svf_kind_e kind_q, kind_d;
  logic [LenW-1:0] new_len_q, new_len_d;
  logic [3:0] given_q, given_d;  // by cur_field_e
  svf_field_t [FieldCount-1:0] fld_q, fld_d;  // fields given in this statement
  cur_field_e cur_q, cur_d;
  logic cur_bank_q, cur_bank_d;
  logic signed [RemW-1:0] rem_q, rem_d;
  logic nz_q, nz_d;  // a nonzero digit was stored
  logic [DigitW-1:0] dcount_q, dcount_d;
  logic [WordW-1:0] acc_q, acc_d;
  svf_store_wr_t wr_q, wr_d;

  // RUNTEST and FREQUENCY scratch.
  logic [MantW-1:0] num_mant_q, num_mant_d;
  logic signed [ExpW-1:0] num_exp_q, num_exp_d;
  logic num_int_q, num_int_d;
  logic [LineW-1:0] num_line_q, num_line_d;
  logic run_given_q, run_given_d;
  tap_state_e run_new_q, run_new_d;
  logic end_given_q, end_given_d;
  tap_state_e end_new_q, end_new_d;
  logic has_count_q, has_count_d;
  logic sck_q, sck_d;
  logic [CountW-1:0] count_q, count_d;
  logic [CyclesW-1:0] cycles_q, cycles_d;
  logic [TckDivW-1:0] tck_div_q, tck_div_d;
  logic clamped_q, clamped_d;

  // STATE scratch.
  logic [PathCntW-1:0] st_count_q, st_count_d;
  tap_state_e st_first_q, st_first_d;
  logic [LineW-1:0] st_first_line_q, st_first_line_d;
  tap_state_e st_last_q, st_last_d;
  logic [LineW-1:0] st_last_line_q, st_last_line_d;
  logic [PathMax-1:0] st_tms_q, st_tms_d;

  // Outputs.
  svf_desc_t desc_q, desc_d;
  logic desc_valid_q, desc_valid_d;
  svf_err_t err_q, err_d;
  svf_arith_req_t arith_req_q, arith_req_d;
  logic arith_start_q, arith_start_d;

  // -------------------------------------------------------------------------------------------
  // Token view
  // -------------------------------------------------------------------------------------------
  logic take;  // the token is consumed in this cycle
  logic close_stmt;  // a ';' closes a statement that is not a scan or STATE
  logic stall;  // hold the token
  logic is_word;
  logic is_num;
  logic is_semi;
  svf_word_e word;
  logic tok_is_state;
  logic word_stable;
  tap_state_e tok_state;

  assign is_word = tok_i.kind == TokWord;
  assign is_num = tok_i.kind == TokNumber;
  assign is_semi = tok_i.kind == TokSemi;
  assign word = tok_i.word;
  assign tok_is_state = is_word && word_is_state(word);
  assign tok_state = svf_pkg::word_state(word);
  assign word_stable = tok_is_state && state_is_stable(tok_state);

  // Bank hold: the executor still reads bank ~lat of this field.
  logic target_bank;
  logic target_held;

  assign target_bank = !lat_q[kind_q][cur_q[1:0]];

  logic [1:0] hold_used;
  logic [1:0] hold_bank;

  always_comb begin
    target_held = 1'b0;
    for (int unsigned h = 0; h < 2; h++) begin
      unique case (cur_q)
        CurTdi: begin
          hold_used[h] = hold_i[h].seg[kind_seg(kind_q)].tdi.used;
          hold_bank[h] = hold_i[h].seg[kind_seg(kind_q)].tdi.bank;
        end
        CurTdo: begin
          hold_used[h] = hold_i[h].seg[kind_seg(kind_q)].tdo.used;
          hold_bank[h] = hold_i[h].seg[kind_seg(kind_q)].tdo.bank;
        end
        default: begin
          hold_used[h] = hold_i[h].seg[kind_seg(kind_q)].mask.used;
          hold_bank[h] = hold_i[h].seg[kind_seg(kind_q)].mask.bank;
        end
      endcase
      if (hold_i[h].valid && (hold_i[h].ir == kind_ir(
              kind_q
          )) && hold_used[h] && (hold_bank[h] == target_bank) && (cur_q != CurSmask)) begin
        target_held = 1'b1;
      end
    end
  end

  // One STATE step: the TMS level that takes from into to, if any.
  function automatic logic [1:0] step_tms(tap_state_e from, tap_state_e to);
    if (tap_next(from, 1'b0) == to) return 2'b10;  // legal, TMS 0
    if (tap_next(from, 1'b1) == to) return 2'b11;  // legal, TMS 1
    return 2'b00;
  endfunction

  logic [1:0] step_first;  // current state to the first listed state
  logic [1:0] step_next;  // previous listed state to this one
  tap_state_e st_prev;

  assign st_prev = (st_count_q == PathCntW'(1)) ? st_first_q : st_last_q;
  assign step_first = step_tms(cur_state_q, st_first_q);
  assign step_next = step_tms(st_prev, tok_state);

  // Digit step.
  logic [3:0] digit;
  logic skip_digit;
  logic signed [RemW-1:0] rem_next;
  logic [NibW-1:0] nib;
  logic [WordW-1:0] acc_next;

  assign digit = tok_i.digit;
  assign skip_digit = !nz_q && (digit == '0);
  assign rem_next = rem_q - (nz_q ? RemW'(4) : RemW'(digit_bits(digit)));
  assign nib = dcount_q[NibW-1:0];

  always_comb begin
    acc_next = acc_q;
    acc_next[4*nib+:4] = digit;
  end

  // Segment of a kind from its persistent state.
  function automatic svf_segdesc_t kind_segdesc(logic [LenW-1:0] len, svf_field_t tdi,
                                                svf_field_t tdo, svf_field_t mask);
    svf_segdesc_t seg;
    seg.len = len;
    seg.tdi = tdi;
    seg.tdi.used = (len != '0);
    seg.tdo = tdo;
    seg.mask = mask;
    return seg;
  endfunction

  function automatic svf_err_t mk_err(svf_err_e cause, logic [LineW-1:0] line,
                                      logic [CountW-1:0] index);
    svf_err_t err;
    err = '0;
    err.valid = 1'b1;
    err.cause = cause;
    err.line = line;
    err.index = index;
    return err;
  endfunction

  // -------------------------------------------------------------------------------------------
  // Next state
  // -------------------------------------------------------------------------------------------
  logic [CountW-1:0] index;  // this statement's index
  logic len_changed;
  svf_kind_e head_kind;
  svf_kind_e trail_kind;
  svf_segdesc_t body_seg;
  svf_field_t body_tdi;
  svf_field_t body_mask;
  svf_field_t body_tdo;
  tap_state_e scan_end;
  logic [ArithW-1:0] freq_q_val;

  assign index = cmd_count_q + 1'b1;
  assign len_changed = new_len_q != len_q[kind_q];
  assign head_kind = kind_ir(kind_q) ? KindHir : KindHdr;
  assign trail_kind = kind_ir(kind_q) ? KindTir : KindTdr;
  assign scan_end = kind_ir(kind_q) ? endir_q : enddr_q;
  assign freq_q_val = arith_result_i;

  // RUNTEST: a run state given becomes the end state too; ENDSTATE overrides; both persist.
  tap_state_e run_st;
  tap_state_e end_st;
  assign run_st = run_given_q ? run_new_q : run_state_q;
  assign end_st = end_given_q ? end_new_q : (run_given_q ? run_new_q : run_end_q);

  always_comb begin
    body_tdi = given_q[CurTdi] ? fld_q[FieldTdi] : tdi_q[kind_q];
    body_tdi.used = (new_len_q != '0);
    if (given_q[CurMask]) begin
      body_mask = fld_q[FieldMask];
    end else if (len_changed) begin
      body_mask = '0;  // all ones
    end else begin
      body_mask = mask_q[kind_q];
    end
    body_tdo = given_q[CurTdo] ? fld_q[FieldTdo] : '0;
    body_seg.len = new_len_q;
    body_seg.tdi = body_tdi;
    body_seg.tdo = body_tdo;
    body_seg.mask = body_mask;
  end

  always_comb begin
    ps_d = ps_q;
    cmd_d = cmd_q;
    cmd_line_d = cmd_line_q;
    cmd_count_d = cmd_count_q;
    cur_state_d = cur_state_q;
    endir_d = endir_q;
    enddr_d = enddr_q;
    run_state_d = run_state_q;
    run_end_d = run_end_q;
    eot_d = eot_q;
    len_d = len_q;
    tdi_d = tdi_q;
    tdo_d = tdo_q;
    mask_d = mask_q;
    lat_d = lat_q;
    kind_d = kind_q;
    new_len_d = new_len_q;
    given_d = given_q;
    fld_d = fld_q;
    cur_d = cur_q;
    cur_bank_d = cur_bank_q;
    rem_d = rem_q;
    nz_d = nz_q;
    dcount_d = dcount_q;
    acc_d = acc_q;
    wr_d = '0;
    num_mant_d = num_mant_q;
    num_exp_d = num_exp_q;
    num_int_d = num_int_q;
    num_line_d = num_line_q;
    run_given_d = run_given_q;
    run_new_d = run_new_q;
    end_given_d = end_given_q;
    end_new_d = end_new_q;
    has_count_d = has_count_q;
    sck_d = sck_q;
    count_d = count_q;
    cycles_d = cycles_q;
    tck_div_d = tck_div_q;
    clamped_d = clamped_q;
    st_count_d = st_count_q;
    st_first_d = st_first_q;
    st_first_line_d = st_first_line_q;
    st_last_d = st_last_q;
    st_last_line_d = st_last_line_q;
    st_tms_d = st_tms_q;
    desc_d = desc_q;
    desc_valid_d = desc_valid_q && !desc_ready_i;
    err_d = '0;
    arith_req_d = arith_req_q;
    arith_start_d = 1'b0;
    stall = 1'b0;
    close_stmt = 1'b0;

    // Cycles that take no token.
    unique case (ps_q)
      PsCmd: stall = desc_valid_q;
      PsOpen: stall = (tok_i.kind == TokOpen) && target_held;
      // A conversion cut off by an error may still run after CLEAR and START: its answer belongs
      // to the previous text, so this text's conversion starts only once the unit is idle.
      PsRunUnit, PsRunSec, PsFreqHz: stall = arith_busy_i;
      PsRunArith, PsFreqArith: stall = 1'b1;
      PsHalt: stall = 1'b1;
      default: stall = 1'b0;
    endcase
    if (freeze_i) begin
      stall = 1'b1;
    end

    // The arithmetic unit's answer.
    if ((ps_q == PsRunArith) && arith_done_i && !freeze_i) begin
      if (arith_overflow_i || (arith_result_i > CyclesLimit)) begin
        err_d = mk_err(ErrNumOverflow, num_line_q, index);
        ps_d  = PsHalt;
      end else begin
        cycles_d = arith_result_i[CyclesW-1:0];
        ps_d = PsRunAfterTime;
      end
    end
    if ((ps_q == PsFreqArith) && arith_done_i && !freeze_i) begin
      ps_d = PsSemi;
      if (arith_overflow_i || (freq_q_val > ArithW'(TckDivMax))) begin
        tck_div_d = TckDivMax;
        clamped_d = 1'b1;
      end else if (freq_q_val[TckDivW-1:0] < tck_div_i) begin
        tck_div_d = tck_div_i;
        clamped_d = 1'b1;
      end else begin
        tck_div_d = freq_q_val[TckDivW-1:0];
      end
    end

    if (tok_valid_i && !stall) begin
      if (tok_i.kind == TokError) begin
        err_d = mk_err(tok_i.err, tok_i.line, index);
        ps_d  = PsHalt;
      end else if ((tok_i.kind == TokEnd) && (ps_q != PsCmd)) begin
        err_d = mk_err(ErrSyntax, tok_i.line, index);
        ps_d  = PsHalt;
      end else begin
        unique case (ps_q)
          // ---------------------------------------------------------------------------------
          PsCmd: begin
            cmd_d = word;
            cmd_line_d = tok_i.line;
            given_d = '0;
            run_given_d = 1'b0;
            end_given_d = 1'b0;
            has_count_d = 1'b0;
            sck_d = 1'b0;
            count_d = '0;
            cycles_d = '0;
            clamped_d = 1'b0;
            st_count_d = '0;
            st_tms_d = '0;
            if (tok_i.kind == TokEnd) begin
              eot_d = 1'b1;
              ps_d  = PsHalt;
            end else if (!is_word) begin
              err_d = mk_err(ErrSyntax, tok_i.line, index);
              ps_d  = PsHalt;
            end else begin
              unique case (word)
                WordSir: begin
                  kind_d = KindSir;
                  ps_d   = PsLen;
                end
                WordSdr: begin
                  kind_d = KindSdr;
                  ps_d   = PsLen;
                end
                WordHir: begin
                  kind_d = KindHir;
                  ps_d   = PsLen;
                end
                WordHdr: begin
                  kind_d = KindHdr;
                  ps_d   = PsLen;
                end
                WordTir: begin
                  kind_d = KindTir;
                  ps_d   = PsLen;
                end
                WordTdr: begin
                  kind_d = KindTdr;
                  ps_d   = PsLen;
                end
                WordEndir, WordEnddr: ps_d = PsEndState;
                WordRuntest: ps_d = PsRunFirst;
                WordState: ps_d = PsStateList;
                WordFrequency: ps_d = PsFreqFirst;
                WordTrst: ps_d = PsTrst;
                WordPio, WordPiomap: begin
                  err_d = mk_err(ErrUnsupported, tok_i.line, index);
                  ps_d  = PsHalt;
                end
                default: begin
                  err_d = mk_err(ErrSyntax, tok_i.line, index);
                  ps_d  = PsHalt;
                end
              endcase
            end
          end
          // ---------------------------------------------------------------------------------
          PsLen: begin
            if (!is_num || !tok_i.is_int ||
                ((tok_i.mant == '0) && (kind_q inside {KindSir, KindSdr}))) begin
              err_d = mk_err(ErrSyntax, tok_i.line, index);
              ps_d  = PsHalt;
            end else if (tok_i.mant > kind_cap(kind_q)) begin
              err_d = mk_err(ErrTooLong, tok_i.line, index);
              ps_d  = PsHalt;
            end else begin
              new_len_d = tok_i.mant[LenW-1:0];
              ps_d = PsField;
            end
          end
          PsField: begin
            if (is_word && (word inside {WordTdi, WordTdo, WordMask, WordSmask})) begin
              unique case (word)
                WordTdi:  cur_d = CurTdi;
                WordTdo:  cur_d = CurTdo;
                WordMask: cur_d = CurMask;
                default:  cur_d = CurSmask;
              endcase
              if (given_q[cur_d]) begin
                err_d = mk_err(ErrSyntax, tok_i.line, index);
                ps_d  = PsHalt;
              end else begin
                ps_d = PsOpen;
              end
            end else if (is_semi) begin
              // The statement closes: persistence rules, then the descriptor of a scan.
              if (len_changed && (new_len_q != '0) && !given_q[CurTdi]) begin
                err_d = mk_err(ErrMissingTdi, tok_i.line, index);
                ps_d  = PsHalt;
              end else begin
                len_d[kind_q]  = new_len_q;
                tdi_d[kind_q]  = body_tdi;
                tdo_d[kind_q]  = body_tdo;
                mask_d[kind_q] = body_mask;
                for (int unsigned f = 0; f < FieldCount; f++) begin
                  if (given_q[f]) begin
                    lat_d[kind_q][f] = fld_q[f].bank;
                  end
                end
                cmd_count_d = index;
                ps_d = PsCmd;
                if (kind_q inside {KindSir, KindSdr}) begin
                  desc_d = '0;
                  desc_d.act = ActScan;
                  desc_d.pre = shift_path(cur_state_q, kind_ir(kind_q));
                  desc_d.post = exit_path(kind_ir(kind_q), scan_end);
                  desc_d.ir = kind_ir(kind_q);
                  desc_d.seg[SegHeader] = kind_segdesc(len_q[head_kind], tdi_q[head_kind],
                                                       tdo_q[head_kind], mask_q[head_kind]);
                  desc_d.seg[SegBody] = body_seg;
                  desc_d.seg[SegTrailer] = kind_segdesc(len_q[trail_kind], tdi_q[trail_kind],
                                                        tdo_q[trail_kind], mask_q[trail_kind]);
                  desc_d.line = cmd_line_q;
                  desc_d.index = index;
                  desc_valid_d = 1'b1;
                  cur_state_d = scan_end;
                end
              end
            end else begin
              err_d = mk_err(ErrSyntax, tok_i.line, index);
              ps_d  = PsHalt;
            end
          end
          PsOpen: begin
            if (tok_i.kind == TokOpen) begin
              cur_bank_d = target_bank;
              rem_d = RemW'(new_len_q);
              nz_d = 1'b0;
              dcount_d = '0;
              ps_d = PsDigits;
            end else begin
              err_d = mk_err(ErrSyntax, tok_i.line, index);
              ps_d  = PsHalt;
            end
          end
          PsDigits: begin
            if (tok_i.kind == TokDigit) begin
              if (!skip_digit) begin
                if (rem_next < 0) begin
                  err_d = mk_err(ErrBeyondLen, tok_i.line, index);
                  ps_d  = PsHalt;
                end else begin
                  rem_d = rem_next;
                  nz_d = 1'b1;
                  dcount_d = dcount_q + 1'b1;
                  acc_d = acc_next;
                  if ((nib == NibLast) && (cur_q != CurSmask)) begin
                    wr_d.en = 1'b1;
                    wr_d.kind = kind_q;
                    wr_d.field = svf_field_e'(cur_q);
                    wr_d.bank = cur_bank_q;
                    wr_d.addr = VecAddrW'(dcount_q >> NibW);
                    wr_d.data = acc_next;
                  end
                end
              end
            end else if (tok_i.kind == TokClose) begin
              // The partial last word.
              if ((nib != '0) && (cur_q != CurSmask)) begin
                wr_d.en = 1'b1;
                wr_d.kind = kind_q;
                wr_d.field = svf_field_e'(cur_q);
                wr_d.bank = cur_bank_q;
                wr_d.addr = VecAddrW'(dcount_q >> NibW);
                wr_d.data = acc_q;
              end
              given_d[cur_q] = 1'b1;
              if (cur_q != CurSmask) begin
                fld_d[cur_q[1:0]].used   = 1'b1;
                fld_d[cur_q[1:0]].bank   = cur_bank_q;
                fld_d[cur_q[1:0]].digits = dcount_q;
              end
              ps_d = PsField;
            end else begin
              err_d = mk_err(ErrSyntax, tok_i.line, index);
              ps_d  = PsHalt;
            end
          end
          // ---------------------------------------------------------------------------------
          PsEndState: begin
            if (word_stable) begin
              end_new_d = tok_state;
              ps_d = PsSemi;
            end else begin
              err_d = mk_err(ErrSyntax, tok_i.line, index);
              ps_d  = PsHalt;
            end
          end
          PsTrst: begin
            if (is_word && (word inside {WordOff, WordZ, WordAbsent})) begin
              ps_d = PsSemi;
            end else if (is_word && (word == WordOn)) begin
              err_d = mk_err(ErrUnsupported, tok_i.line, index);
              ps_d  = PsHalt;
            end else begin
              err_d = mk_err(ErrSyntax, tok_i.line, index);
              ps_d  = PsHalt;
            end
          end
          // ---------------------------------------------------------------------------------
          PsRunFirst, PsRunNum: begin
            if ((ps_q == PsRunFirst) && word_stable) begin
              run_given_d = 1'b1;
              run_new_d = tok_state;
              ps_d = PsRunNum;
            end else if (is_num) begin
              num_mant_d = tok_i.mant;
              num_exp_d = tok_i.exp;
              num_int_d = tok_i.is_int;
              num_line_d = tok_i.line;
              ps_d = PsRunUnit;
            end else begin
              err_d = mk_err(ErrSyntax, tok_i.line, index);
              ps_d  = PsHalt;
            end
          end
          PsRunUnit, PsRunSec: begin
            if (is_word && (word == WordSec)) begin
              arith_req_d.x = num_mant_q;
              arith_req_d.y = Cfg.pclk_hz;
              arith_req_d.z = 33'd1;
              arith_req_d.up = (num_exp_q < 0) ? '0 : 8'(num_exp_q);
              arith_req_d.down = (num_exp_q < 0) ? 8'(-num_exp_q) : '0;
              arith_start_d = 1'b1;
              ps_d = PsRunArith;
            end else if ((ps_q == PsRunUnit) && is_word && (word inside {WordTck, WordSck}) &&
                         num_int_q) begin
              has_count_d = 1'b1;
              sck_d = (word == WordSck);
              count_d = num_mant_q;
              ps_d = PsRunAfterCnt;
            end else begin
              err_d = mk_err(ErrSyntax, tok_i.line, index);
              ps_d  = PsHalt;
            end
          end
          PsRunAfterCnt, PsRunAfterTime, PsRunAfterMax: begin
            if ((ps_q == PsRunAfterCnt) && is_num) begin
              num_mant_d = tok_i.mant;
              num_exp_d = tok_i.exp;
              num_int_d = tok_i.is_int;
              num_line_d = tok_i.line;
              ps_d = PsRunSec;
            end else if ((ps_q == PsRunAfterTime) && is_word && (word == WordMaximum)) begin
              ps_d = PsRunMaxNum;
            end else if (is_word && (word == WordEndstate)) begin
              ps_d = PsRunEnd;
            end else if (is_semi) begin
              close_stmt = 1'b1;
            end else begin
              err_d = mk_err(ErrSyntax, tok_i.line, index);
              ps_d  = PsHalt;
            end
          end
          PsRunMaxNum: begin
            if (is_num) begin
              ps_d = PsRunMaxSec;
            end else begin
              err_d = mk_err(ErrSyntax, tok_i.line, index);
              ps_d  = PsHalt;
            end
          end
          PsRunMaxSec: begin
            if (is_word && (word == WordSec)) begin
              ps_d = PsRunAfterMax;
            end else begin
              err_d = mk_err(ErrSyntax, tok_i.line, index);
              ps_d  = PsHalt;
            end
          end
          PsRunEnd: begin
            if (word_stable) begin
              end_given_d = 1'b1;
              end_new_d = tok_state;
              ps_d = PsSemi;
            end else begin
              err_d = mk_err(ErrSyntax, tok_i.line, index);
              ps_d  = PsHalt;
            end
          end
          // ---------------------------------------------------------------------------------
          PsStateList: begin
            if (tok_is_state && (st_count_q != PathFull)) begin
              st_count_d = st_count_q + 1'b1;
              st_last_d = tok_state;
              st_last_line_d = tok_i.line;
              if (st_count_q == '0) begin
                st_first_d = tok_state;
                st_first_line_d = tok_i.line;
              end else begin
                if (st_count_q == PathCntW'(1)) begin
                  st_tms_d[0] = step_first[0];
                end
                st_tms_d[st_count_q[PathCntW-2:0]] = step_next[0];
                if ((st_count_q == PathCntW'(1)) && !step_first[1]) begin
                  err_d = mk_err(ErrIllegalPath, st_first_line_q, index);
                  ps_d  = PsHalt;
                end else if (!step_next[1]) begin
                  err_d = mk_err(ErrIllegalPath, tok_i.line, index);
                  ps_d  = PsHalt;
                end
              end
            end else if (is_semi && (st_count_q != '0)) begin
              if (!state_is_stable(st_last_q)) begin
                err_d = mk_err(ErrIllegalPath, st_last_line_q, index);
                ps_d  = PsHalt;
              end else begin
                desc_d = '0;
                desc_d.act = ActPath;
                if (st_count_q == PathCntW'(1)) begin
                  // One state: no edge when already there (the table's pause-to-same-pause
                  // loops belong to RUNTEST's paths only).
                  if (cur_state_q != st_last_q) begin
                    desc_d.pre = default_path(cur_state_q, st_last_q);
                  end
                end else begin
                  desc_d.pre.tms   = st_tms_q;
                  desc_d.pre.count = st_count_q;
                end
                desc_d.line = cmd_line_q;
                desc_d.index = index;
                desc_valid_d = 1'b1;
                cur_state_d = st_last_q;
                cmd_count_d = index;
                ps_d = PsCmd;
              end
            end else begin
              err_d = mk_err(ErrSyntax, tok_i.line, index);
              ps_d  = PsHalt;
            end
          end
          // ---------------------------------------------------------------------------------
          PsFreqFirst: begin
            if (is_semi) begin
              tck_div_d  = tck_div_i;
              close_stmt = 1'b1;
            end else if (is_num) begin
              num_mant_d = tok_i.mant;
              num_exp_d = tok_i.exp;
              num_line_d = tok_i.line;
              ps_d = PsFreqHz;
            end else begin
              err_d = mk_err(ErrSyntax, tok_i.line, index);
              ps_d  = PsHalt;
            end
          end
          PsFreqHz: begin
            if (is_word && (word == WordHz)) begin
              if (num_mant_q == '0) begin
                tck_div_d = TckDivMax;
                clamped_d = 1'b1;
                ps_d = PsSemi;
              end else begin
                // TCK_DIV = ceil(PCLK_HZ / (2 f)), f = mantissa * 10^exp.
                arith_req_d.x = Cfg.pclk_hz;
                arith_req_d.y = 32'd1;
                arith_req_d.z = {num_mant_q, 1'b0};
                arith_req_d.up = (num_exp_q < 0) ? 8'(-num_exp_q) : '0;
                arith_req_d.down = (num_exp_q < 0) ? '0 : 8'(num_exp_q);
                arith_start_d = 1'b1;
                ps_d = PsFreqArith;
              end
            end else begin
              err_d = mk_err(ErrSyntax, tok_i.line, index);
              ps_d  = PsHalt;
            end
          end
          // ---------------------------------------------------------------------------------
          PsSemi: begin
            if (is_semi) begin
              close_stmt = 1'b1;
            end else begin
              err_d = mk_err(ErrSyntax, tok_i.line, index);
              ps_d  = PsHalt;
            end
          end
          default: ;
        endcase
      end
    end

    // ';' of ENDIR, ENDDR, RUNTEST, FREQUENCY or TRST: commit and hand over the descriptor.
    if (close_stmt) begin
      cmd_count_d = index;
      ps_d = PsCmd;
      unique case (cmd_q)
        WordEndir: endir_d = end_new_q;
        WordEnddr: enddr_d = end_new_q;
        WordRuntest: begin
          run_state_d = run_st;
          run_end_d = end_st;
          desc_d = '0;
          desc_d.act = ActRun;
          desc_d.pre = default_path(cur_state_q, run_st);
          desc_d.post = default_path(run_st, end_st);
          desc_d.run_tms = (run_st == TapReset);
          desc_d.run_sck = sck_q;
          desc_d.run_count = has_count_q ? count_q : '0;
          desc_d.min_cycles = cycles_q;
          desc_d.line = cmd_line_q;
          desc_d.index = index;
          desc_valid_d = 1'b1;
          cur_state_d = end_st;
        end
        WordFrequency: begin
          desc_d = '0;
          desc_d.act = ActFreq;
          desc_d.tck_div = tck_div_d;
          desc_d.line = cmd_line_q;
          desc_d.index = index;
          desc_valid_d = 1'b1;
        end
        default:   ;  // TRST: accepted, no pin effect
      endcase
    end

    // A new text, or a clear: every persistent value back to its start.
    if (start_i || clear_i) begin
      ps_d = start_i ? PsCmd : PsHalt;
      cmd_count_d = '0;
      cur_state_d = start_state_i;
      endir_d = TapIdle;
      enddr_d = TapIdle;
      run_state_d = TapIdle;
      run_end_d = TapIdle;
      eot_d = 1'b0;
      clamped_d = 1'b0;  // a clamp of the previous text is not this one's
      len_d = '0;
      tdi_d = '0;
      tdo_d = '0;
      mask_d = '0;
      lat_d = '0;
      desc_valid_d = 1'b0;
      err_d = '0;
      arith_start_d = 1'b0;
      wr_d = '0;
    end
  end

  assign take = tok_valid_i && !stall;
  assign tok_ready_o = !stall;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ps_q <= PsHalt;
      cmd_q <= WordUnknown;
      cmd_line_q <= '0;
      cmd_count_q <= '0;
      cur_state_q <= TapReset;
      endir_q <= TapIdle;
      enddr_q <= TapIdle;
      run_state_q <= TapIdle;
      run_end_q <= TapIdle;
      eot_q <= 1'b0;
      len_q <= '0;
      tdi_q <= '0;
      tdo_q <= '0;
      mask_q <= '0;
      lat_q <= '0;
      kind_q <= KindSdr;
      new_len_q <= '0;
      given_q <= '0;
      fld_q <= '0;
      cur_q <= CurTdi;
      cur_bank_q <= 1'b0;
      rem_q <= '0;
      nz_q <= 1'b0;
      dcount_q <= '0;
      acc_q <= '0;
      wr_q <= '0;
      num_mant_q <= '0;
      num_exp_q <= '0;
      num_int_q <= 1'b0;
      num_line_q <= '0;
      run_given_q <= 1'b0;
      run_new_q <= TapIdle;
      end_given_q <= 1'b0;
      end_new_q <= TapIdle;
      has_count_q <= 1'b0;
      sck_q <= 1'b0;
      count_q <= '0;
      cycles_q <= '0;
      tck_div_q <= '0;
      clamped_q <= 1'b0;
      st_count_q <= '0;
      st_first_q <= TapReset;
      st_first_line_q <= '0;
      st_last_q <= TapReset;
      st_last_line_q <= '0;
      st_tms_q <= '0;
      desc_q <= '0;
      desc_valid_q <= 1'b0;
      err_q <= '0;
      arith_req_q <= '0;
      arith_start_q <= 1'b0;
    end else begin
      ps_q <= ps_d;
      cmd_q <= cmd_d;
      cmd_line_q <= cmd_line_d;
      cmd_count_q <= cmd_count_d;
      cur_state_q <= cur_state_d;
      endir_q <= endir_d;
      enddr_q <= enddr_d;
      run_state_q <= run_state_d;
      run_end_q <= run_end_d;
      eot_q <= eot_d;
      len_q <= len_d;
      tdi_q <= tdi_d;
      tdo_q <= tdo_d;
      mask_q <= mask_d;
      lat_q <= lat_d;
      kind_q <= kind_d;
      new_len_q <= new_len_d;
      given_q <= given_d;
      fld_q <= fld_d;
      cur_q <= cur_d;
      cur_bank_q <= cur_bank_d;
      rem_q <= rem_d;
      nz_q <= nz_d;
      dcount_q <= dcount_d;
      acc_q <= acc_d;
      wr_q <= wr_d;
      num_mant_q <= num_mant_d;
      num_exp_q <= num_exp_d;
      num_int_q <= num_int_d;
      num_line_q <= num_line_d;
      run_given_q <= run_given_d;
      run_new_q <= run_new_d;
      end_given_q <= end_given_d;
      end_new_q <= end_new_d;
      has_count_q <= has_count_d;
      sck_q <= sck_d;
      count_q <= count_d;
      cycles_q <= cycles_d;
      tck_div_q <= tck_div_d;
      clamped_q <= clamped_d;
      st_count_q <= st_count_d;
      st_first_q <= st_first_d;
      st_first_line_q <= st_first_line_d;
      st_last_q <= st_last_d;
      st_last_line_q <= st_last_line_d;
      st_tms_q <= st_tms_d;
      desc_q <= desc_d;
      desc_valid_q <= desc_valid_d;
      err_q <= err_d;
      arith_req_q <= arith_req_d;
      arith_start_q <= arith_start_d;
    end
  end

  assign wr_o = wr_q;
  assign desc_o = desc_q;
  assign desc_valid_o = desc_valid_q;
  assign err_o = err_q;
  assign cmd_count_o = cmd_count_q;
  assign eot_o = eot_q && !desc_valid_q;
  assign clamped_o = clamped_q && (ps_q == PsCmd);
  assign arith_req_o = arith_req_q;
  assign arith_start_o = arith_start_q;

`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !rst_ni;

  // The descriptor register is filled only while empty (the statement start waits for it).
  assert property (@(posedge clk_i) disable iff (in_reset)
      (desc_valid_q && !desc_ready_i && !start_i && !clear_i) |=> (desc_valid_q && $stable(
      desc_q
  )))
  else $error("svf_parser: descriptor changed before it was taken");
  // A token is taken only when offered; the arithmetic unit is started only while idle.
  assert property (@(posedge clk_i) disable iff (in_reset) arith_start_o |-> !arith_busy_i)
  else $error("svf_parser: arithmetic started while busy");
  // A digit is never written to a bank the executor still reads.
  assert property (@(posedge clk_i) disable iff (in_reset)
      (take && (ps_q == PsDigits) && (tok_i.kind == TokDigit) && (cur_q != CurSmask)) |->
      !target_held || (cur_bank_q != target_bank))
  else $error("svf_parser: digit for a held bank");
  // Only one error is ever reported per text.
  assert property (@(posedge clk_i) disable iff (in_reset) err_o.valid |-> (ps_q == PsHalt))
  else $error("svf_parser: error without halting");
  // A new text or a clear starts with no clamp reported.
  assert property (@(posedge clk_i) disable iff (in_reset) (start_i || clear_i) |=> !clamped_o)
  else $error("svf_parser: clamp of a previous text reported");
`endif

endmodule
