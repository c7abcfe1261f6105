// tb_svf_ref_pkg: reference SVF interpreter for the SVF player's tests, written from the "Serial
// Vector Format Specification" (Revision E) and the SVF player specification: lexer, parser with
// the persistence rules, default and explicit TAP paths, a model of the TAP follower and of the
// safe landing, and the expected pin trace and verdict of a text.
package tb_svf_ref_pkg;

  import fulcrum_pkg::*;

  // Error causes with the codes of the player's ERR_CAUSE register (SVF player specification,
  // "Errors").
  typedef enum int {
    CauseNone = 0,
    CauseSyntax = 1,
    CauseUnsupported = 2,
    CauseMissingTdi = 3,
    CauseBeyondLength = 4,
    CauseTooLong = 5,
    CauseIllegalPath = 6,
    CauseTdoMismatch = 7,
    CauseGuardTrip = 8,
    CauseIllegalChar = 9,
    CauseWordTooLong = 10,
    CauseNumberOverflow = 11,
    CauseAbort = 12
  } svf_cause_e;

  typedef enum int {
    TokWord,
    TokNumber,
    TokHex,
    TokSemi,
    TokEnd,
    TokBad
  } tok_kind_e;

  typedef struct {
    tok_kind_e kind;
    string text;  // word upper-cased, hex digits upper-cased without white space
    longint unsigned mant;  // number: value = mant * 10**exp, mant below 2**32
    int exp;
    bit is_integer;  // a number written without "." and without "E"
    svf_cause_e bad;  // TokBad: the lexer's error
    int line;  // line of the first character (TokBad: of the offending character)
    int start;  // byte offset of the first character
  } token_t;

  // One rising TCK edge of the expected trace, after the follower model's overlay and guard.
  typedef struct {
    bit tms;
    bit tdi;
    bit cmp;  // TDO is compared at this edge
    bit exp_tdo;
    bit trip;  // the guard forced TMS low at this edge
    int cmd;  // command index, 0 first; -1 for landing edges
    int pos;  // bit position in the scan (header, body, trailer), -1 outside a scan
    int tck_div;  // TCK_DIV in effect
    // follower after the edge (for the landing that may start after it)
    tap_state_e fol_state;
    bit fol_synced;
    bit fol_bsr;
  } ref_edge_t;

  // Follower view used to choose a landing.
  typedef struct {
    tap_state_e state;
    bit synced;
    bit bsr;
  } fol_snap_t;

  // RUNTEST timing to be measured by a bench (edge indices into the trace).
  typedef struct {
    int cmd;
    int line;
    int reach_edge;  // the edge that entered the run state, -1 when the bus was already there
    int first_edge;  // the first edge after the path to the run state
    longint unsigned count;  // TCK clocks in the run state
    longint unsigned sck;  // SCK clocks: TCK periods with TCK low
    longint unsigned min_cycles;  // minimum time in PCLK cycles (0: none)
    int tck_div;
  } run_check_t;

  // One SVF stable state or path state name.
  function automatic bit state_by_name(input string name, output tap_state_e state);
    case (name)
      "RESET": state = TapReset;
      "IDLE": state = TapIdle;
      "DRSELECT": state = TapSelectDr;
      "DRCAPTURE": state = TapCaptureDr;
      "DRSHIFT": state = TapShiftDr;
      "DREXIT1": state = TapExit1Dr;
      "DRPAUSE": state = TapPauseDr;
      "DREXIT2": state = TapExit2Dr;
      "DRUPDATE": state = TapUpdateDr;
      "IRSELECT": state = TapSelectIr;
      "IRCAPTURE": state = TapCaptureIr;
      "IRSHIFT": state = TapShiftIr;
      "IREXIT1": state = TapExit1Ir;
      "IRPAUSE": state = TapPauseIr;
      "IREXIT2": state = TapExit2Ir;
      "IRUPDATE": state = TapUpdateIr;
      default: begin
        state = TapReset;
        return 1'b0;
      end
    endcase
    return 1'b1;
  endfunction

  function automatic bit is_stable(input tap_state_e state);
    return state inside {TapReset, TapIdle, TapPauseDr, TapPauseIr};
  endfunction

  function automatic string cause_name(input svf_cause_e cause);
    case (cause)
      CauseNone: return "none";
      CauseSyntax: return "syntax";
      CauseUnsupported: return "unsupported command";
      CauseMissingTdi: return "missing TDI";
      CauseBeyondLength: return "value beyond length";
      CauseTooLong: return "vector too long";
      CauseIllegalPath: return "illegal path";
      CauseTdoMismatch: return "TDO mismatch";
      CauseGuardTrip: return "guard trip";
      CauseIllegalChar: return "illegal character";
      CauseWordTooLong: return "word too long";
      CauseNumberOverflow: return "number overflow";
      CauseAbort: return "abort";
      default: return "?";
    endcase
  endfunction

  // TMS levels of the default path between two stable states (SVF player specification, "Paths":
  // the table of default paths of the Serial Vector Format Specification, "STATE"). RESET and
  // IDLE to themselves make no edge; DRPAUSE and IRPAUSE to themselves pass Update and Capture,
  // unless pause_loop is 0 (STATE with one state when the bus is already there).
  function automatic void stable_path(input tap_state_e from, input tap_state_e to,
                                      input bit pause_loop, ref bit tms_q[$]);
    tms_q.delete();
    if (from == to && (!pause_loop || from inside {TapReset, TapIdle})) return;
    case (from)
      TapReset: begin
        tms_q.push_back(1'b0);  // Run-Test/Idle
        if (to == TapIdle) return;
        tms_q.push_back(1'b1);  // Select-DR
      end
      TapIdle: tms_q.push_back(1'b1);  // Select-DR
      default: begin  // Pause-DR or Pause-IR
        tms_q.push_back(1'b1);  // Exit2
        tms_q.push_back(1'b1);  // Update
        if (to == TapIdle) begin
          tms_q.push_back(1'b0);
          return;
        end
        tms_q.push_back(1'b1);  // Select-DR
      end
    endcase
    case (to)
      TapPauseDr: begin
        tms_q.push_back(1'b0);  // Capture-DR
        tms_q.push_back(1'b1);  // Exit1-DR
        tms_q.push_back(1'b0);  // Pause-DR
      end
      TapPauseIr: begin
        tms_q.push_back(1'b1);  // Select-IR
        tms_q.push_back(1'b0);  // Capture-IR
        tms_q.push_back(1'b1);  // Exit1-IR
        tms_q.push_back(1'b0);  // Pause-IR
      end
      default: begin  // Test-Logic-Reset
        tms_q.push_back(1'b1);  // Select-IR
        tms_q.push_back(1'b1);  // Test-Logic-Reset
      end
    endcase
  endfunction

  // TMS levels from a stable state to Shift-DR or Shift-IR.
  function automatic void to_shift_path(input tap_state_e from, input bit is_ir, ref bit tms_q[$]);
    tms_q.delete();
    case (from)
      TapReset: tms_q.push_back(1'b0);
      TapIdle:  ;
      default: begin  // Pause-DR or Pause-IR: Exit2, Update
        tms_q.push_back(1'b1);
        tms_q.push_back(1'b1);
      end
    endcase
    tms_q.push_back(1'b1);  // Select-DR
    if (is_ir) tms_q.push_back(1'b1);  // Select-IR
    tms_q.push_back(1'b0);  // Capture
    tms_q.push_back(1'b0);  // Shift
  endfunction

  // TMS levels from Exit1 (after the last bit, shifted with TMS high) to the end state.
  function automatic void from_exit1_path(input bit is_ir, input tap_state_e to, ref bit tms_q[$]);
    tms_q.delete();
    if ((to == TapPauseDr && !is_ir) || (to == TapPauseIr && is_ir)) begin
      tms_q.push_back(1'b0);
      return;
    end
    tms_q.push_back(1'b1);  // Update
    case (to)
      TapIdle: tms_q.push_back(1'b0);
      TapReset: begin
        tms_q.push_back(1'b1);  // Select-DR
        tms_q.push_back(1'b1);  // Select-IR
        tms_q.push_back(1'b1);  // Test-Logic-Reset
      end
      TapPauseDr: begin
        tms_q.push_back(1'b1);  // Select-DR
        tms_q.push_back(1'b0);  // Capture-DR
        tms_q.push_back(1'b1);  // Exit1-DR
        tms_q.push_back(1'b0);  // Pause-DR
      end
      default: begin  // Pause-IR from the DR column
        tms_q.push_back(1'b1);
        tms_q.push_back(1'b1);
        tms_q.push_back(1'b0);
        tms_q.push_back(1'b1);
        tms_q.push_back(1'b0);
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Model of the TAP follower (fulcrum-scan specification, "TAP follower"): state, IR shadow and
  // instruction class, DR count, overlay of masked cells and the guard.
  // ---------------------------------------------------------------------------------------------
  class svf_follower_model;
    int dr_pre, bsr_len, dr_post, ir_pre, ir_len, ir_post;
    bit mask[];
    bit safe[];
    logic [15:0] non_bsr_op[4];
    bit non_bsr_en[4];

    tap_state_e state;
    bit synced;
    int high_run;
    bit ir_bits[$];  // bits shifted since Capture-IR (only the last IR_TOTAL kept)
    int ir_count;
    bit bsr;
    int dr_count;

    function new();
      dr_pre = 0;
      bsr_len = 201;
      dr_post = 0;
      ir_pre = 0;
      ir_len = 4;
      ir_post = 0;
      mask = new[bsr_len];
      safe = new[bsr_len];
      foreach (non_bsr_op[n]) begin
        non_bsr_op[n] = '0;
        non_bsr_en[n] = 1'b0;
      end
      power_on();
    endfunction

    function int chain_len();
      return dr_pre + bsr_len + dr_post;
    endfunction

    function int ir_total();
      return ir_pre + ir_len + ir_post;
    endfunction

    function void power_on();
      state = TapReset;
      synced = 1'b0;
      high_run = 0;
      ir_bits.delete();
      ir_count = 0;
      bsr = 1'b0;
      dr_count = 0;
    endfunction

    function fol_snap_t snap();
      fol_snap_t s;
      s.state = synced ? state : TapReset;
      s.synced = synced;
      s.bsr = synced && bsr;
      return s;
    endfunction

    function bit class_of_opcode(input logic [15:0] opcode);
      logic [15:0] ones;
      ones = (16'h1 << ir_len) - 16'h1;
      if ((opcode & ones) == ones) return 1'b0;
      for (int n = 0; n < 4; n++) begin
        if (non_bsr_en[n] && ((non_bsr_op[n] & ones) == (opcode & ones))) return 1'b0;
      end
      return 1'b1;
    endfunction

    // The landing restarts the count at its image's first bit.
    function void image_start();
      dr_count = 0;
    endfunction

    // One rising edge with the requested levels: the levels at the pins, and the guard's trip.
    function void clock(input bit tms_req, input bit tdi_req, output bit tms_pin,
                        output bit tdi_pin, output bit trip);
      int cell_idx;
      tms_pin = tms_req;
      tdi_pin = tdi_req;
      trip = 1'b0;
      if (synced && bsr) begin
        if (state == TapShiftDr) begin
          cell_idx = dr_count - dr_pre;
          if (cell_idx >= 0 && cell_idx < bsr_len && dr_count < 65535) begin
            if (mask[cell_idx]) tdi_pin = safe[cell_idx];
          end
        end
        if ((state == TapExit1Dr || state == TapExit2Dr) && tms_req && dr_count != chain_len()) begin
          tms_pin = 1'b0;
          trip = 1'b1;
        end
      end
      // Actions of the state being left, then the next state.
      if (synced) begin
        case (state)
          TapCaptureDr: dr_count = 0;
          TapShiftDr: if (dr_count < 65535) dr_count++;
          TapCaptureIr: begin
            ir_bits.delete();
            ir_count = 0;
          end
          TapShiftIr: begin
            ir_bits.push_back(tdi_pin);
            if (ir_bits.size() > ir_total()) void'(ir_bits.pop_front());
            if (ir_count < 65535) ir_count++;
          end
          default: ;
        endcase
        if ((state == TapExit1Ir || state == TapExit2Ir) && tms_pin) begin
          if (ir_count >= ir_total()) begin
            logic [15:0] opcode;
            opcode = '0;
            for (int k = 0; k < ir_len; k++) opcode[k] = ir_bits[ir_pre+k];
            bsr = class_of_opcode(opcode);
          end else begin
            bsr = 1'b1;
          end
        end
        state = tap_next(state, tms_pin);
        if (state == TapReset) bsr = 1'b0;
      end
      high_run = tms_pin ? high_run + 1 : 0;
      if (!synced && high_run >= 5) begin
        synced = 1'b1;
        state = TapReset;
        bsr = 1'b0;
        dr_count = 0;
      end
    endfunction
  endclass

  // Scan order: header, body, trailer (indices into the persistent parameter arrays).
  localparam int scan_order[3] = '{3, 1, 5};
  localparam int scan_order_ir[3] = '{2, 0, 4};

  localparam longint unsigned MantissaMax = 64'hFFFF_FFFF;
  localparam longint unsigned RunCyclesMax = 64'h0000_FFFF_FFFF_FFFF;  // 2**48 - 1

  // ---------------------------------------------------------------------------------------------
  // The reference interpreter.
  // ---------------------------------------------------------------------------------------------
  class svf_ref;
    // Configuration (the player's configuration struct and registers).
    int max_vector;  // bits per field (MAX_VECTOR)
    longint unsigned pclk_hz;
    int tck_div_min;
    int tck_div_max;
    int tck_div_reg;  // the TCK_DIV register: the text's default and fastest
    int lex_max_word;  // longest word the lexer accepts
    int max_ir;  // SIR bits
    int max_hdr;  // bits of each header and trailer
    svf_follower_model fol;

    // Results of compile().
    ref_edge_t edges[$];
    int cmd_first_edge[$];  // first edge of each command
    int cmd_line[$];  // line of each command's keyword
    string cmd_word[$];
    int cmd_pos[$];  // byte offset of each command's keyword
    run_check_t runs[$];
    svf_cause_e static_cause;
    int static_line;
    int static_cmd;  // index of the command holding the static error
    int commands;  // commands parsed without error
    int clamps;  // FREQUENCY values clamped to the legal range
    tap_state_e end_state;  // state after the last command
    fol_snap_t start_snap;
    string log;

    // Lexer state.
    protected string src;
    protected int pos;
    protected int line;
    protected token_t look;
    protected bit have_look;
    protected int hex_lines[$];  // line of each digit of the last hex string lexed
    protected int look_hex_lines[$];

    // Executor state (persistent across commands).
    protected tap_state_e cur;
    protected tap_state_e endir, enddr, run_state, run_end;
    protected int tck_div;
    // Persistent scan parameters: 0 SIR, 1 SDR, 2 HIR, 3 HDR, 4 TIR, 5 TDR.
    protected int p_len[6];
    protected bit p_tdi[6][$];
    protected bit p_mask[6][$];
    protected bit p_tdo[6][$];
    protected bit p_has_tdo[6];

    function new();
      max_vector = 8192;
      pclk_hz = 64'd400_000_000;
      tck_div_min = 8;
      tck_div_max = 65535;
      tck_div_reg = 20;
      lex_max_word = 9;
      max_ir = 1024;
      max_hdr = 256;
      fol = new();
    endfunction

    // ---------------------------------------------------------------- lexer
    protected function bit is_space(byte c);
      return c == " " || c == "\t" || c == 8'h0D || c == "\n" || c == 8'h0B || c == 8'h0C;
    endfunction
    protected function bit is_alpha(byte c);
      return (c >= "A" && c <= "Z") || (c >= "a" && c <= "z");
    endfunction
    protected function bit is_digit(byte c);
      return c >= "0" && c <= "9";
    endfunction
    protected function bit is_hex(byte c);
      return is_digit(c) || (c >= "A" && c <= "F") || (c >= "a" && c <= "f");
    endfunction
    protected function byte upper(byte c);
      return (c >= "a" && c <= "z") ? c - 8'd32 : c;
    endfunction
    protected function byte at(int i);
      return (i < src.len()) ? src[i] : 8'h00;
    endfunction

    // Skip white space and comments ("!" or "//" to the end of the line).
    protected function void skip_blank();
      forever begin
        if (pos >= src.len()) return;
        if (src[pos] == "\n") begin
          line++;
          pos++;
        end else if (is_space(src[pos])) begin
          pos++;
        end else if (src[pos] == "!" || (src[pos] == "/" && at(pos + 1) == "/")) begin
          while (pos < src.len() && src[pos] != "\n") pos++;
        end else begin
          return;
        end
      end
    endfunction

    protected function token_t bad(svf_cause_e cause, int bad_line);
      token_t t;
      t.kind = TokBad;
      t.text = "";
      t.mant = 0;
      t.exp = 0;
      t.is_integer = 1'b0;
      t.bad = cause;
      t.line = bad_line;
      t.start = pos;
      return t;
    endfunction

    // Does the byte at i, ending a number, start no token of its own and no comment: an illegal
    // character (a sign, a single "/" and any byte outside the lexical table)?
    protected function bit illegal_at(int i);
      byte c;
      if (i >= src.len()) return 1'b0;
      c = src[i];
      if (is_space(c) || is_alpha(c) || is_digit(c)) return 1'b0;
      if (c == "_" || c == "." || c == ";" || c == "(" || c == ")" || c == "!") return 1'b0;
      if (c == "/" && at(i + 1) == "/") return 1'b0;
      return 1'b1;
    endfunction

    // A malformed number ("1.", a lone ".", an E part without a digit) that ends at pos: a
    // syntax error at the number's line, or an illegal character where the byte that ends it is
    // one ("0E#", ".#", and a sign: a sign outside a number is an illegal character).
    protected function token_t malformed(int number_line);
      if (illegal_at(pos)) return bad(CauseIllegalChar, line);
      return bad(CauseSyntax, number_line);
    endfunction

    // One token (SVF player specification, "Lexical rules").
    protected function token_t lex();
      token_t t;
      byte c;
      t.kind = TokEnd;
      t.text = "";
      t.mant = 0;
      t.exp = 0;
      t.is_integer = 1'b0;
      t.bad = CauseNone;
      hex_lines.delete();
      skip_blank();
      t.line  = line;
      t.start = pos;
      if (pos >= src.len()) return t;
      c = src[pos];
      if (c == ";") begin
        t.kind = TokSemi;
        pos++;
      end else if (is_alpha(c)) begin
        t.kind = TokWord;
        while (pos < src.len() && (is_alpha(
            src[pos]
        ) || is_digit(
            src[pos]
        ) || src[pos] == "_")) begin
          t.text = {t.text, string'(upper(src[pos]))};
          pos++;
        end
        if (t.text.len() > lex_max_word) return bad(CauseWordTooLong, t.line);
      end else if (is_digit(c) || c == ".") begin
        int frac;
        int e_val;
        bit e_neg;
        bit overflow;
        bit has_dot;
        bit has_e;
        frac = 0;
        overflow = 1'b0;
        has_dot = 1'b0;
        has_e = 1'b0;
        t.kind = TokNumber;
        while (is_digit(
            at(pos)
        )) begin
          if (t.mant * 10 + longint'(at(pos) - "0") > MantissaMax) overflow = 1'b1;
          else t.mant = t.mant * 10 + longint'(at(pos) - "0");
          pos++;
        end
        if (at(pos) == ".") begin
          bit frac_digit;
          has_dot = 1'b1;
          frac_digit = 1'b0;
          pos++;
          while (is_digit(
              at(pos)
          )) begin
            frac_digit = 1'b1;
            if (t.mant * 10 + longint'(at(pos) - "0") > MantissaMax) begin
              // A fraction digit 0 that would overflow is dropped: the value stays exact.
              if (at(pos) != "0") overflow = 1'b1;
            end else begin
              t.mant = t.mant * 10 + longint'(at(pos) - "0");
              frac++;
            end
            pos++;
          end
          // "digits [. digits]": a "." needs a digit after it (a dropped 0 is one), so "1.",
          // "1.E3" and a lone "." are malformed numbers.
          if (!frac_digit) return malformed(t.line);
        end
        if (upper(at(pos)) == "E") begin
          has_e = 1'b1;
          pos++;
          e_neg = 1'b0;
          if (at(pos) == "+" || at(pos) == "-") begin
            e_neg = (at(pos) == "-");
            pos++;
            // Right after the E part's sign a second sign is still inside the malformed number.
            if (at(pos) == "+" || at(pos) == "-") return bad(CauseSyntax, t.line);
          end
          if (!is_digit(at(pos))) return malformed(t.line);
          e_val = 0;
          while (is_digit(
              at(pos)
          )) begin
            if (e_val <= 99) e_val = e_val * 10 + int'(at(pos) - "0");
            pos++;
          end
          if (e_val > 99) overflow = 1'b1;
          t.exp = e_neg ? -e_val : e_val;
        end
        if (is_alpha(at(pos)) || is_digit(at(pos)) || at(pos) == "_" || at(pos) == ".") begin
          return bad(CauseSyntax, t.line);
        end
        if (frac > 99) overflow = 1'b1;
        if (overflow) return bad(CauseNumberOverflow, t.line);
        t.exp = t.exp - frac;
        t.is_integer = !has_dot && !has_e;
      end else if (c == "(") begin
        t.kind = TokHex;
        pos++;
        forever begin
          skip_blank();
          if (pos >= src.len()) return bad(CauseSyntax, line);
          c = src[pos];
          if (c == ")") begin
            pos++;
            break;
          end else if (is_hex(c)) begin
            t.text = {t.text, string'(upper(c))};
            hex_lines.push_back(line);
            pos++;
          end else begin
            return bad(CauseIllegalChar, line);
          end
        end
      end else if (c == ")") begin
        return bad(CauseSyntax, t.line);
      end else begin
        return bad(CauseIllegalChar, t.line);
      end
      return t;
    endfunction

    protected function token_t peek();
      if (!have_look) begin
        look = lex();
        look_hex_lines = hex_lines;
        have_look = 1'b1;
      end
      return look;
    endfunction

    protected function token_t take();
      token_t t;
      t = peek();
      have_look = 1'b0;
      return t;
    endfunction

    // ---------------------------------------------------------------- helpers
    // ceil(mant * 10**exp * mul / div) with 128-bit intermediates, saturated to 64 bits.
    protected function longint unsigned scaled_ceil(longint unsigned mant, int exp,
                                                    longint unsigned mul, longint unsigned div);
      logic [255:0] num;
      logic [255:0] den;
      logic [255:0] q;
      num = 256'(mant) * 256'(mul);
      den = 256'(div);
      for (int k = 0; k < exp; k++) num = num * 10;
      for (int k = 0; k < -exp; k++) den = den * 10;
      if (den == 0) return 64'hFFFF_FFFF_FFFF_FFFF;
      q = (num + den - 1) / den;
      if (q > 256'h0000_0000_0000_0000_FFFF_FFFF_FFFF_FFFF) return 64'hFFFF_FFFF_FFFF_FFFF;
      return q[63:0];
    endfunction

    protected function int hex_value(byte c);
      return is_digit(c) ? int'(c - "0") : int'(c - "A") + 10;
    endfunction

    // Hex digits to length bits (bit i in digit D-1-i/4). A one at or above the length is an
    // error at the digit that puts it there (each new digit moves the earlier ones up by four).
    protected function bit hex_to_bits(token_t t, int length, ref bit bits[$], output int err_line);
      int d;
      int reach;  // the highest set bit of the digits so far, minus 4 per digit before it
      bits.delete();
      err_line = 0;
      d = t.text.len();
      reach = -1000000;
      for (int k = 0; k < d; k++) begin
        int v;
        int top;
        v   = hex_value(t.text[k]);
        top = v[3] ? 3 : v[2] ? 2 : v[1] ? 1 : v[0] ? 0 : -1;
        if (top >= 0 && top - 4 * k > reach) reach = top - 4 * k;
        if (reach + 4 * k >= length) begin
          err_line = look_hex_lines[k];
          return 1'b1;
        end
      end
      for (int i = 0; i < length; i++) begin
        int v;
        if (i / 4 < d) begin
          v = hex_value(t.text[d-1-i/4]);
          bits.push_back(v[i%4]);
        end else begin
          bits.push_back(1'b0);
        end
      end
      return 1'b0;
    endfunction

    protected function void fill(ref bit bits[$], input int length, input bit value);
      bits.delete();
      for (int i = 0; i < length; i++) bits.push_back(value);
    endfunction

    // One edge through the follower model.
    protected function void push_edge(bit tms, bit tdi, bit cmp, bit exp_tdo, int cmd, int bit_pos);
      ref_edge_t e;
      fol_snap_t s;
      fol.clock(tms, tdi, e.tms, e.tdi, e.trip);
      s = fol.snap();
      e.cmp = cmp;
      e.exp_tdo = exp_tdo;
      e.cmd = cmd;
      e.pos = bit_pos;
      e.tck_div = tck_div;
      e.fol_state = s.state;
      e.fol_synced = s.synced;
      e.fol_bsr = s.bsr;
      edges.push_back(e);
    endfunction

    // Edges that shift no scan bit carry TDI 1.
    protected function void push_tms(ref bit tms_q[$], input int cmd);
      foreach (tms_q[k]) push_edge(tms_q[k], 1'b1, 1'b0, 1'b0, cmd, -1);
    endfunction

    protected function void set_static(svf_cause_e cause, int err_line, int cmd);
      if (static_cause == CauseNone) begin
        static_cause = cause;
        static_line  = err_line;
        static_cmd   = cmd;
      end
    endfunction

    // The token does not fit: a lexer error it carries, or a syntax error at it.
    protected function bit fail(token_t t);
      set_static((t.kind == TokBad) ? t.bad : CauseSyntax, t.line, commands);
      return 1'b0;
    endfunction

    // ---------------------------------------------------------------- parser and executor
    // Reads a whole text and builds the expected trace of every statement before the first
    // static error. Run-time errors (TDO mismatch, guard trip) are found by evaluate().
    function void compile(string text, fol_snap_t start);
      src = text;
      pos = 0;
      line = 1;
      have_look = 1'b0;
      edges.delete();
      cmd_first_edge.delete();
      cmd_line.delete();
      cmd_word.delete();
      cmd_pos.delete();
      runs.delete();
      static_cause = CauseNone;
      static_line = 0;
      static_cmd = -1;
      commands = 0;
      clamps = 0;
      start_snap = start;
      cur = start.state;
      endir = TapIdle;
      enddr = TapIdle;
      run_state = TapIdle;
      run_end = TapIdle;
      tck_div = tck_div_reg;
      for (int k = 0; k < 6; k++) begin
        p_len[k] = 0;
        p_tdi[k].delete();
        p_mask[k].delete();
        p_tdo[k].delete();
        p_has_tdo[k] = 1'b0;
      end
      forever begin
        token_t t;
        t = take();
        if (t.kind == TokEnd) break;
        cmd_first_edge.push_back(edges.size());
        cmd_line.push_back(t.line);
        cmd_word.push_back(t.text);
        cmd_pos.push_back(t.start);
        if (t.kind != TokWord) begin
          void'(fail(t));
          break;
        end
        if (!statement(t)) break;
        commands++;
      end
      end_state = cur;
    endfunction

    // Parse and execute one statement; 0 on a static error.
    protected function bit statement(token_t kw);
      case (kw.text)
        "SIR": return scan_stmt(0);
        "SDR": return scan_stmt(1);
        "HIR": return scan_stmt(2);
        "HDR": return scan_stmt(3);
        "TIR": return scan_stmt(4);
        "TDR": return scan_stmt(5);
        "ENDIR", "ENDDR": return end_stmt(kw);
        "RUNTEST": return runtest_stmt(kw);
        "STATE": return state_stmt();
        "FREQUENCY": return frequency_stmt();
        "TRST": return trst_stmt();
        "PIO", "PIOMAP": begin
          set_static(CauseUnsupported, kw.line, commands);
          return 1'b0;
        end
        default: return fail(kw);
      endcase
    endfunction

    protected function bit expect_semi();
      token_t t;
      t = take();
      if (t.kind != TokSemi) return fail(t);
      return 1'b1;
    endfunction

    protected function bit scan_stmt(int kind);
      token_t t;
      int length;
      int cap;
      bit has[4];  // TDI, TDO, MASK, SMASK
      bit val[4][$];
      bit is_ir;
      bit len_changed;
      bit full_tdi[$];
      bit full_tdo[$];
      bit full_mask[$];
      bit tms_q[$];
      int total;
      int err_line;
      t = take();
      if (t.kind != TokNumber || !t.is_integer) return fail(t);
      if (kind < 2 && t.mant == 0) return fail(t);
      cap = (kind == 1) ? max_vector : (kind == 0) ? max_ir : max_hdr;
      if (t.mant > 64'(cap)) begin
        set_static(CauseTooLong, t.line, commands);
        return 1'b0;
      end
      length = int'(t.mant);
      foreach (has[k]) has[k] = 1'b0;
      forever begin
        int field;
        t = take();
        if (t.kind == TokSemi) break;
        if (t.kind != TokWord) return fail(t);
        case (t.text)
          "TDI":   field = 0;
          "TDO":   field = 1;
          "MASK":  field = 2;
          "SMASK": field = 3;
          default: field = -1;
        endcase
        if (field < 0 || has[field]) return fail(t);
        t = take();
        if (t.kind != TokHex) return fail(t);
        if (hex_to_bits(t, length, val[field], err_line)) begin
          set_static(CauseBeyondLength, err_line, commands);
          return 1'b0;
        end
        has[field] = 1'b1;
      end
      // Persistence (SVF player specification, "Commands"; Serial Vector Format Specification,
      // "SDR, SIR"): TDI and MASK default to the kind's previous value while the length is
      // unchanged; MASK becomes all ones when it changes and TDI must then be given; TDO is
      // compared only where given (a header's or trailer's until the next command of its kind);
      // SMASK has no effect on the pins.
      len_changed = (p_len[kind] != length);
      if (!has[0] && len_changed && length != 0) begin
        set_static(CauseMissingTdi, t.line, commands);
        return 1'b0;
      end
      if (has[0]) p_tdi[kind] = val[0];
      if (has[2]) p_mask[kind] = val[2];
      else if (len_changed) fill(p_mask[kind], length, 1'b1);
      p_has_tdo[kind] = has[1];
      if (has[1]) p_tdo[kind] = val[1];
      else fill(p_tdo[kind], length, 1'b0);
      p_len[kind] = length;
      if (kind >= 2) return 1'b1;  // header and trailer: parameters only
      // The scan: header, body, trailer as one stream, LSB first (header bits first).
      is_ir = (kind == 0);
      full_tdi.delete();
      full_tdo.delete();
      full_mask.delete();
      foreach (scan_order[k]) begin
        int part;
        part = is_ir ? scan_order_ir[k] : scan_order[k];
        for (int i = 0; i < p_len[part]; i++) begin
          full_tdi.push_back(p_tdi[part][i]);
          full_tdo.push_back(p_tdo[part][i]);
          full_mask.push_back(p_has_tdo[part] ? p_mask[part][i] : 1'b0);
        end
      end
      total = full_tdi.size();
      to_shift_path(cur, is_ir, tms_q);
      push_tms(tms_q, commands);
      for (int i = 0; i < total; i++) begin
        push_edge(i == total - 1, full_tdi[i], full_mask[i], full_tdo[i], commands, i);
      end
      from_exit1_path(is_ir, is_ir ? endir : enddr, tms_q);
      push_tms(tms_q, commands);
      cur = is_ir ? endir : enddr;
      return 1'b1;
    endfunction

    protected function bit end_stmt(token_t kw);
      token_t t;
      tap_state_e s;
      t = take();
      if (t.kind != TokWord || !state_by_name(t.text, s) || !is_stable(s)) return fail(t);
      if (!expect_semi()) return 1'b0;
      if (kw.text == "ENDIR") endir = s;
      else enddr = s;
      return 1'b1;
    endfunction

    // STATE: one stable state by the default path (no edge when already there), or an explicit
    // path of up to sixteen states, each one edge from the one before.
    protected function bit state_stmt();
      token_t t;
      tap_state_e path[$];
      int path_line[$];
      tap_state_e s;
      tap_state_e walk;
      bit tms_q[$];
      walk = cur;
      tms_q.delete();
      forever begin
        t = take();
        if (t.kind == TokSemi) break;
        if (t.kind != TokWord || !state_by_name(t.text, s) || path.size() >= 16) return fail(t);
        path.push_back(s);
        path_line.push_back(t.line);
        // A second state makes the list an explicit path: check each step as it arrives.
        if (path.size() >= 2) begin
          int first;
          first = (path.size() == 2) ? 0 : path.size() - 1;
          for (int k = first; k < path.size(); k++) begin
            if (tap_next(walk, 1'b0) == path[k]) tms_q.push_back(1'b0);
            else if (tap_next(walk, 1'b1) == path[k]) tms_q.push_back(1'b1);
            else begin
              set_static(CauseIllegalPath, path_line[k], commands);
              return 1'b0;
            end
            walk = path[k];
          end
        end
      end
      if (path.size() == 0) return fail(t);
      if (!is_stable(path[path.size()-1])) begin
        set_static(CauseIllegalPath, path_line[path.size()-1], commands);
        return 1'b0;
      end
      if (path.size() == 1) begin
        stable_path(cur, path[0], 1'b0, tms_q);
      end
      push_tms(tms_q, commands);
      cur = path[path.size()-1];
      return 1'b1;
    endfunction

    protected function bit runtest_stmt(token_t kw);
      token_t t;
      token_t unit;
      tap_state_e s;
      tap_state_e e;
      bit has_state;
      bit has_end;
      bit has_min;
      bit is_sck;
      longint unsigned count;
      longint unsigned min_cycles;
      bit tms_q[$];
      run_check_t rc;
      has_state = 1'b0;
      has_end = 1'b0;
      has_min = 1'b0;
      is_sck = 1'b0;
      count = 0;
      min_cycles = 0;
      t = take();
      if (t.kind == TokWord && state_by_name(t.text, s)) begin
        if (!is_stable(s)) return fail(t);
        has_state = 1'b1;
        t = take();
      end
      if (t.kind != TokNumber) return fail(t);
      unit = take();
      if (unit.kind != TokWord) return fail(unit);
      if (unit.text == "TCK" || unit.text == "SCK") begin
        if (!t.is_integer) return fail(t);
        count = t.mant;
        is_sck = (unit.text == "SCK");
        t = take();
        if (t.kind == TokNumber) begin
          unit = take();
          if (unit.kind != TokWord || unit.text != "SEC") return fail(unit);
          has_min = 1'b1;
          min_cycles = scaled_ceil(t.mant, t.exp, pclk_hz, 1);
          if (min_cycles > RunCyclesMax) begin
            set_static(CauseNumberOverflow, t.line, commands);
            return 1'b0;
          end
          t = take();
        end
      end else if (unit.text == "SEC") begin
        has_min = 1'b1;
        min_cycles = scaled_ceil(t.mant, t.exp, pclk_hz, 1);
        if (min_cycles > RunCyclesMax) begin
          set_static(CauseNumberOverflow, t.line, commands);
          return 1'b0;
        end
        t = take();
      end else begin
        return fail(unit);
      end
      if (has_min && t.kind == TokWord && t.text == "MAXIMUM") begin
        t = take();
        if (t.kind != TokNumber) return fail(t);
        unit = take();
        if (unit.kind != TokWord || unit.text != "SEC") return fail(unit);
        t = take();
      end
      if (t.kind == TokWord && t.text == "ENDSTATE") begin
        t = take();
        if (t.kind != TokWord || !state_by_name(t.text, e) || !is_stable(e)) return fail(t);
        has_end = 1'b1;
        t = take();
      end
      if (t.kind != TokSemi) return fail(t);
      // Giving a run state also makes it the end state; ENDSTATE sets the end state.
      if (has_state) begin
        run_state = s;
        run_end   = s;
      end
      if (has_end) run_end = e;
      // The default path to the run state, the clocks, the minimum time, the path to the end.
      stable_path(cur, run_state, 1'b1, tms_q);
      push_tms(tms_q, commands);
      cur = run_state;
      rc.cmd = commands;
      rc.line = kw.line;
      rc.reach_edge = (tms_q.size() > 0) ? edges.size() - 1 : -1;
      rc.first_edge = edges.size();
      rc.count = is_sck ? 0 : count;
      rc.sck = is_sck ? count : 0;
      rc.min_cycles = has_min ? min_cycles : 0;
      rc.tck_div = tck_div;
      runs.push_back(rc);
      for (longint unsigned k = 0; k < rc.count; k++) begin
        push_edge(run_state == TapReset, 1'b1, 1'b0, 1'b0, commands, -1);
      end
      stable_path(cur, run_end, 1'b1, tms_q);
      push_tms(tms_q, commands);
      cur = run_end;
      return 1'b1;
    endfunction

    // FREQUENCY x HZ: TCK_DIV = ceil(PCLK_HZ / 2x), clamped to [TCK_DIV register, 65535];
    // FREQUENCY alone returns to the register's value.
    protected function bit frequency_stmt();
      token_t t;
      token_t unit;
      longint unsigned div;
      t = take();
      if (t.kind == TokSemi) begin
        tck_div = tck_div_reg;
        return 1'b1;
      end
      if (t.kind != TokNumber) return fail(t);
      unit = take();
      if (unit.kind != TokWord || unit.text != "HZ") return fail(unit);
      if (!expect_semi()) return 1'b0;
      if (t.mant == 0) div = 64'hFFFF_FFFF_FFFF_FFFF;
      else div = scaled_ceil(1, -t.exp, pclk_hz, 2 * t.mant);
      if (div < 64'(tck_div_reg)) begin
        div = tck_div_reg;
        clamps++;
      end else if (div > 64'(tck_div_max)) begin
        div = tck_div_max;
        clamps++;
      end
      tck_div = int'(div);
      return 1'b1;
    endfunction

    protected function bit trst_stmt();
      token_t t;
      t = take();
      if (t.kind != TokWord || !(t.text inside {"ON", "OFF", "Z", "ABSENT"})) return fail(t);
      if (t.text == "ON") begin
        set_static(CauseUnsupported, t.line, commands);
        return 1'b0;
      end
      return expect_semi();
    endfunction

    // ---------------------------------------------------------------- landing model
    // The safe landing's edges from a follower view (fulcrum-scan specification, "Safe landing").
    function void landing(input fol_snap_t s, ref bit tms_q[$], ref bit tdi_q[$],
                          ref int image_at[$]);
      int chain;
      tms_q.delete();
      tdi_q.delete();
      image_at.delete();
      chain = fol.chain_len();
      if (!s.synced) begin
        for (int k = 0; k < 2; k++) begin
          tms_q.push_back(1'b0);
          tdi_q.push_back(1'b1);
        end
        tms_q.push_back(1'b1);
        tdi_q.push_back(1'b1);
        tms_q.push_back(1'b0);
        tdi_q.push_back(1'b1);
        tms_q.push_back(1'b0);
        tdi_q.push_back(1'b1);
        for (int pass = 0; pass < 2; pass++) begin
          for (int i = 0; i < chain; i++) begin
            int cell_idx;
            cell_idx = i - fol.dr_pre;
            tms_q.push_back(i == chain - 1);
            tdi_q.push_back((cell_idx >= 0 && cell_idx < fol.bsr_len) ? fol.safe[cell_idx] : 1'b1);
          end
          for (int k = 0; k < ((pass == 0) ? 1 : 5); k++) begin
            tms_q.push_back(pass != 0);
            tdi_q.push_back(1'b1);
          end
        end
      end else if (tap_in_dr_body(s.state) && s.bsr) begin
        bit nav[$];
        case (s.state)
          TapCaptureDr: nav = '{1'b0};
          TapExit1Dr: nav = '{1'b0, 1'b1, 1'b0};
          TapPauseDr: nav = '{1'b1, 1'b0};
          TapExit2Dr: nav = '{1'b0};
          default: nav = '{};
        endcase
        foreach (nav[k]) begin
          tms_q.push_back(nav[k]);
          tdi_q.push_back(1'b1);
        end
        image_at.push_back(tms_q.size());
        for (int i = 0; i < chain; i++) begin
          int cell_idx;
          cell_idx = i - fol.dr_pre;
          tms_q.push_back(i == chain - 1);
          tdi_q.push_back((cell_idx >= 0 && cell_idx < fol.bsr_len) ? fol.safe[cell_idx] : 1'b0);
        end
        for (int k = 0; k < 5; k++) begin
          tms_q.push_back(1'b1);
          tdi_q.push_back(1'b1);
        end
      end else if (tap_in_ir_body(s.state)) begin
        bit nav[$];
        case (s.state)
          TapCaptureIr: nav = '{1'b0};
          TapExit1Ir: nav = '{1'b0, 1'b1, 1'b0};
          TapPauseIr: nav = '{1'b1, 1'b0};
          TapExit2Ir: nav = '{1'b0};
          default: nav = '{};
        endcase
        foreach (nav[k]) begin
          tms_q.push_back(nav[k]);
          tdi_q.push_back(1'b1);
        end
        for (int i = 0; i < fol.ir_total(); i++) begin
          tms_q.push_back(i == fol.ir_total() - 1);
          tdi_q.push_back(1'b1);
        end
        for (int k = 0; k < 5; k++) begin
          tms_q.push_back(1'b1);
          tdi_q.push_back(1'b1);
        end
      end else begin
        for (int k = 0; k < 5; k++) begin
          tms_q.push_back(1'b1);
          tdi_q.push_back(1'b1);
        end
      end
    endfunction

    // ---------------------------------------------------------------- evaluation
    // Given the TDO seen at each edge (tdo_q; edges past its end count as unknown), the first
    // run-time error and the verdict. Returns the edge index of a run-time error, or -1.
    function int first_runtime_error(ref bit tdo_q[$], output svf_cause_e cause,
                                     output int err_line, output int err_cmd, output int err_pos);
      cause = CauseNone;
      err_line = 0;
      err_cmd = -1;
      err_pos = -1;
      foreach (edges[k]) begin
        if (edges[k].cmp && k < tdo_q.size() && tdo_q[k] !== edges[k].exp_tdo) begin
          cause = CauseTdoMismatch;
        end
        if (edges[k].trip) cause = CauseGuardTrip;
        // Past the TDO seen (the player's pins left the text there) nothing more is known.
        if (cause == CauseNone && k >= tdo_q.size()) return -1;
        if (cause != CauseNone) begin
          err_cmd  = edges[k].cmd;
          err_line = cmd_line[err_cmd];
          err_pos  = edges[k].pos;
          return k;
        end
      end
      return -1;
    endfunction

    // The verdict in text order: a run-time error in a command before the static error wins.
    // err_edge is the edge of a run-time error, or the number of edges for a static one.
    function svf_cause_e verdict(ref bit tdo_q[$], output int err_line, output int err_cmd,
                                 output int err_pos, output int err_edge);
      svf_cause_e cause;
      err_edge = first_runtime_error(tdo_q, cause, err_line, err_cmd, err_pos);
      if (cause != CauseNone) return cause;
      err_edge = edges.size();
      err_line = static_line;
      err_cmd  = static_cmd;
      err_pos  = -1;
      return static_cause;
    endfunction

    // The TCK_DIV after the last statement.
    function int final_tck_div();
      return tck_div;
    endfunction

    // The follower view after edge p (p = 0: the start).
    function fol_snap_t snap_before(int p);
      fol_snap_t s;
      if (p <= 0) return start_snap;
      s.state = edges[p-1].fol_state;
      s.synced = edges[p-1].fol_synced;
      s.bsr = edges[p-1].fol_bsr;
      return s;
    endfunction
  endclass

  // ---------------------------------------------------------------------------------------------
  // The hand-written texts (tests/cases/svf) and their expected verdicts, which each file states
  // on its first line: "! expect pass" or "! expect <cause> <line>".
  // ---------------------------------------------------------------------------------------------
  localparam int CaseCount = 20;
  localparam string CaseNames[CaseCount] = '{
      "legal_commands",
      "header_trailer",
      "runtest_forms",
      "state_paths",
      "persistence",
      "lexing",
      "extest_gate_pins",
      "err_syntax",
      "err_illegal_char",
      "err_word_too_long",
      "err_number_overflow",
      "err_unsupported",
      "err_unsupported_trst",
      "err_missing_tdi",
      "err_beyond_length",
      "err_too_long",
      "err_illegal_path",
      "err_tdo_mismatch",
      "err_guard_trip",
      "err_guard_state"
  };

  // Cases of the lexer's number rules (a "." right after a word, a sign after an exponent's
  // digits, a "." without a digit after it), each played on its own by the top bench.
  localparam int NumberCaseCount = 9;
  localparam string NumberCaseNames[NumberCaseCount] = '{
      "lex_dot_after_word",
      "err_dot_after_word",
      "err_sign_after_exponent",
      "err_sign_after_exponent_unsigned",
      "err_sign_after_exponent_freq",
      "err_sign_after_exponent_plus",
      "err_dot_without_digit",
      "err_dot_before_exponent",
      "err_dot_line"
  };

  function automatic string case_path(string name);
    return {"tests/cases/svf/", name, ".svf"};
  endfunction

  // The whole file as one string; an empty string and ok = 0 when it cannot be read.
  function automatic string read_text(string path, output bit ok);
    int fd;
    int c;
    string text;
    text = "";
    fd   = $fopen(path, "r");
    ok   = (fd != 0);
    if (fd == 0) return "";
    forever begin
      c = $fgetc(fd);
      if (c < 0) break;
      text = {text, string'(byte'(c))};
    end
    $fclose(fd);
    return text;
  endfunction

  function automatic svf_cause_e cause_by_word(string word, output bit ok);
    ok = 1'b1;
    case (word)
      "pass": return CauseNone;
      "syntax": return CauseSyntax;
      "unsupported": return CauseUnsupported;
      "missing_tdi": return CauseMissingTdi;
      "beyond_length": return CauseBeyondLength;
      "too_long": return CauseTooLong;
      "illegal_path": return CauseIllegalPath;
      "tdo_mismatch": return CauseTdoMismatch;
      "guard_trip": return CauseGuardTrip;
      "illegal_char": return CauseIllegalChar;
      "word_too_long": return CauseWordTooLong;
      "number_overflow": return CauseNumberOverflow;
      default: begin
        ok = 1'b0;
        return CauseNone;
      end
    endcase
  endfunction

  // The expectation on the first line of a case file.
  function automatic bit case_expectation(string text, output svf_cause_e cause, output int line);
    string first;
    string word;
    int code;
    bit ok;
    first = "";
    cause = CauseNone;
    line  = 0;
    for (int i = 0; i < text.len() && text[i] != "\n"; i++) first = {first, string'(text[i])};
    if (first.len() < 10 || first.substr(0, 8) != "! expect ") return 1'b0;
    word = "";
    for (int i = 9; i < first.len() && first[i] != " "; i++) word = {word, string'(first[i])};
    cause = cause_by_word(word, ok);
    if (!ok) return 1'b0;
    if (cause != CauseNone) begin
      code = $sscanf(first.substr(9 + word.len(), first.len() - 1), "%d", line);
      if (code != 1) return 1'b0;
    end
    return 1'b1;
  endfunction

endpackage
