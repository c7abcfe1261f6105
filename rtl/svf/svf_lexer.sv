// svf_lexer: turns SVF text into tokens at one byte per PCLK cycle: input register, classify,
// scan (words, numbers, hex digits, comments, lines), word match, and a four-token queue that takes
// the two tokens of a byte that both ends a word or number and is a token itself.
module svf_lexer
  import svf_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    clear_i,
    input  logic                    enable_i,
    input  logic                    byte_valid_i,
    input  logic       [       7:0] byte_data_i,
    input  logic                    byte_last_i,
    output logic                    byte_ready_o,
    output svf_token_t              tok_o,
    output logic                    tok_valid_o,
    input  logic                    tok_ready_i,
    output logic       [CountW-1:0] byte_count_o
);

  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueuePtrW = $clog2(QueueDepth);
  localparam int unsigned QueueCntW = $clog2(QueueDepth + 1);
  localparam logic [QueueCntW-1:0] QueueRoomForTwo = QueueCntW'(QueueDepth - 2);
  localparam int unsigned WordLenW = $clog2(WordChars + 1);
  localparam logic [WordLenW-1:0] WordLenMax = WordLenW'(WordChars);
  localparam int unsigned SmallW = 7;  // E part and fraction-digit counts, 0 .. 99
  localparam logic [SmallW-1:0] SmallMax = SmallW'(ExpPartMax);
  localparam logic [LineW-1:0] LineFirst = LineW'(1);
  localparam logic [7:0] AsciiLf = 8'h0A;
  // 2^32 - 1 = 4294967295: ten times 429496729, plus 5.
  localparam logic [MantW-1:0] MantTenth = MantW'(429_496_729);
  localparam logic [3:0] MantLastDigit = 4'd5;

  // Byte classes.
  typedef enum logic [3:0] {
    ClsSpace   = 4'd0,
    ClsNewline = 4'd1,
    ClsLetter  = 4'd2,
    ClsDigit   = 4'd3,
    ClsUnder   = 4'd4,
    ClsDot     = 4'd5,
    ClsSign    = 4'd6,
    ClsSemi    = 4'd7,
    ClsOpen    = 4'd8,
    ClsClose   = 4'd9,
    ClsBang    = 4'd10,
    ClsSlash   = 4'd11,
    ClsOther   = 4'd12
  } cls_e;

  typedef enum logic [3:0] {
    ModeIdle     = 4'd0,
    ModeWord     = 4'd1,
    ModeInt      = 4'd2,   // integer digits
    ModeFrac     = 4'd3,   // fraction digits, at least one
    ModeExpStart = 4'd4,   // after 'E'
    ModeExpSign  = 4'd5,   // after the E part's sign
    ModeExp      = 4'd6,   // E digits
    ModeComment  = 4'd7,
    ModeSlash    = 4'd8,   // one '/' seen
    ModeStop     = 4'd9,   // end of text or error emitted
    ModeDot      = 4'd10,  // after '.', no fraction digit yet
    ModeBadSlash = 4'd11   // one '/' right after a malformed number
  } mode_e;

  // Token slot A: a word or number ended by this byte (or an error in its place).
  typedef struct packed {
    logic                valid;
    logic                is_word;
    logic [WordBufW-1:0] wbuf;
    logic [MantW-1:0]    mant;
    logic [SmallW-1:0]   frac;
    logic [SmallW-1:0]   expv;
    logic                exp_neg;
    logic                is_int;
    logic [LineW-1:0]    line;
  } slot_a_t;

  // Token slot B: a delimiter, digit, end of text or error.
  typedef struct packed {
    logic             valid;
    svf_tok_kind_e    kind;
    logic [3:0]       digit;
    svf_err_e         err;
    logic [LineW-1:0] line;
  } slot_b_t;

  // -------------------------------------------------------------------------------------------
  // Pipeline control: every stage moves together, while the queue has room for two tokens.
  // -------------------------------------------------------------------------------------------
  logic                 advance;
  logic [QueueCntW-1:0] q_count_q;
  logic                 stop_in_q;  // the end-of-text byte has been taken, or an error emitted

  assign advance = enable_i && (q_count_q <= QueueRoomForTwo);
  assign byte_ready_o = advance && !stop_in_q;

  // Stage 1: input register.
  logic              s1_valid_q;
  logic [       7:0] s1_byte_q;
  logic              s1_last_q;
  logic [CountW-1:0] byte_count_q;
  logic              take_byte;

  assign take_byte = byte_ready_o && byte_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_byte_q <= '0;
      s1_last_q <= 1'b0;
      byte_count_q <= '0;
    end else if (clear_i) begin
      s1_valid_q <= 1'b0;
      s1_byte_q <= '0;
      s1_last_q <= 1'b0;
      byte_count_q <= '0;
    end else if (advance) begin
      s1_valid_q <= take_byte;
      s1_byte_q  <= byte_data_i;
      s1_last_q  <= byte_last_i;
      if (take_byte) begin
        byte_count_q <= byte_count_q + 1'b1;
      end
    end
  end

  assign byte_count_o = byte_count_q;

  // -------------------------------------------------------------------------------------------
  // Stage 2: classify (case folded).
  // -------------------------------------------------------------------------------------------
  logic       s2_valid_q;
  logic       s2_last_q;
  cls_e       s2_cls_q;
  logic [7:0] s2_char_q;  // upper case
  logic       s2_is_hex_q;
  logic [3:0] s2_hex_q;  // hex value (decimal digits: their value)
  logic       s2_is_e_q;

  cls_e       cls;
  logic [7:0] char_up;
  logic       is_hex;
  logic [3:0] hex_val;

  always_comb begin
    char_up = s1_byte_q;
    if ((s1_byte_q >= "a") && (s1_byte_q <= "z")) begin
      char_up = s1_byte_q - 8'h20;
    end
  end

  always_comb begin
    cls = ClsOther;
    if ((char_up >= "A") && (char_up <= "Z")) begin
      cls = ClsLetter;
    end else if ((char_up >= "0") && (char_up <= "9")) begin
      cls = ClsDigit;
    end else begin
      unique case (char_up)
        8'h20, 8'h09, 8'h0D, 8'h0B, 8'h0C: cls = ClsSpace;
        AsciiLf: cls = ClsNewline;
        "_": cls = ClsUnder;
        ".": cls = ClsDot;
        "+", "-": cls = ClsSign;
        ";": cls = ClsSemi;
        "(": cls = ClsOpen;
        ")": cls = ClsClose;
        "!": cls = ClsBang;
        "/": cls = ClsSlash;
        default: cls = ClsOther;
      endcase
    end
  end

  always_comb begin
    is_hex  = 1'b0;
    hex_val = '0;
    if ((char_up >= "0") && (char_up <= "9")) begin
      is_hex  = 1'b1;
      hex_val = 4'(char_up - "0");
    end else if ((char_up >= "A") && (char_up <= "F")) begin
      is_hex  = 1'b1;
      hex_val = 4'(char_up - "A" + 8'd10);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_last_q <= 1'b0;
      s2_cls_q <= ClsSpace;
      s2_char_q <= '0;
      s2_is_hex_q <= 1'b0;
      s2_hex_q <= '0;
      s2_is_e_q <= 1'b0;
    end else if (clear_i) begin
      s2_valid_q <= 1'b0;
      s2_last_q  <= 1'b0;
    end else if (advance) begin
      s2_valid_q <= s1_valid_q;
      s2_last_q <= s1_last_q;
      s2_cls_q <= cls;
      s2_char_q <= char_up;
      s2_is_hex_q <= is_hex;
      s2_hex_q <= hex_val;
      s2_is_e_q <= (char_up == "E");
    end
  end

  // -------------------------------------------------------------------------------------------
  // Stage 3: scan.
  // -------------------------------------------------------------------------------------------
  mode_e                  mode_q;
  mode_e                  mode_d;
  logic                   in_paren_q;
  logic                   in_paren_d;
  logic                   end_pending_q;
  logic                   end_pending_d;
  logic                   stop_in_d;
  logic    [   LineW-1:0] line_q;
  logic    [   LineW-1:0] line_d;
  logic    [   LineW-1:0] tok_line_q;
  logic    [   LineW-1:0] tok_line_d;
  logic    [WordBufW-1:0] wbuf_q;
  logic    [WordBufW-1:0] wbuf_d;
  logic    [WordLenW-1:0] wlen_q;
  logic    [WordLenW-1:0] wlen_d;
  logic    [   MantW-1:0] mant_q;
  logic    [   MantW-1:0] mant_d;
  logic                   is_int_q;
  logic                   is_int_d;
  logic    [  SmallW-1:0] frac_q;
  logic    [  SmallW-1:0] frac_d;
  logic    [  SmallW-1:0] expv_q;
  logic    [  SmallW-1:0] expv_d;
  logic                   exp_neg_q;
  logic                   exp_neg_d;
  slot_a_t                a_q;
  slot_a_t                a_d;
  slot_b_t                b_q;
  slot_b_t                b_d;

  // Mantissa and E-part steps, one digit a cycle.
  logic    [   MantW-1:0] mant_times10;  // ten times the mantissa plus the digit, when no overflow
  logic                   mant_overflow;
  logic    [  SmallW+3:0] expv_times10;
  logic                   expv_overflow;
  logic                   frac_full;
  logic                   frac_mode;  // the digit is a fraction digit
  logic                   word_char;
  logic                   as_idle;  // the byte is handled as between tokens
  logic                   num_bad;  // the byte ends a malformed number

  // Overflow is decided from the held mantissa and the digit, not from the sum, so the adder's
  // carry chain stays off the error and mode logic.
  assign mant_times10 = {mant_q[MantW-4:0], 3'b000} + {mant_q[MantW-2:0], 1'b0} + MantW'(s2_hex_q);
  assign mant_overflow = (mant_q > MantTenth) || ((mant_q == MantTenth) && (s2_hex_q > MantLastDigit));
  assign expv_times10 = {expv_q, 3'b000} + {2'b00, expv_q, 1'b0} + (SmallW + 4)'(s2_hex_q);
  assign expv_overflow = expv_times10 > (SmallW + 4)'(ExpPartMax);
  assign frac_full = (frac_q == SmallMax);
  assign frac_mode = mode_q inside {ModeDot, ModeFrac};
  assign word_char = s2_cls_q inside {ClsLetter, ClsDigit, ClsUnder};

  // The current word or number as slot A.
  function automatic slot_a_t slot_a(
      logic is_word, logic [WordBufW-1:0] wbuf, logic [MantW-1:0] mant, logic [SmallW-1:0] frac,
      logic [SmallW-1:0] expv, logic exp_neg, logic is_int, logic [LineW-1:0] line);
    slot_a_t slot;
    slot.valid = 1'b1;
    slot.is_word = is_word;
    slot.wbuf = wbuf;
    slot.mant = mant;
    slot.frac = frac;
    slot.expv = expv;
    slot.exp_neg = exp_neg;
    slot.is_int = is_int;
    slot.line = line;
    return slot;
  endfunction

  function automatic slot_b_t slot_b(svf_tok_kind_e kind, logic [3:0] digit, svf_err_e err,
                                     logic [LineW-1:0] line);
    slot_b_t slot;
    slot.valid = 1'b1;
    slot.kind  = kind;
    slot.digit = digit;
    slot.err   = err;
    slot.line  = line;
    return slot;
  endfunction

  always_comb begin
    mode_d = mode_q;
    in_paren_d = in_paren_q;
    end_pending_d = end_pending_q;
    stop_in_d = stop_in_q;
    line_d = line_q;
    tok_line_d = tok_line_q;
    wbuf_d = wbuf_q;
    wlen_d = wlen_q;
    mant_d = mant_q;
    is_int_d = is_int_q;
    frac_d = frac_q;
    expv_d = expv_q;
    exp_neg_d = exp_neg_q;
    a_d = '0;
    b_d = '0;
    as_idle = 1'b0;
    num_bad = 1'b0;

    if (s2_valid_q && (mode_q != ModeStop)) begin
      // A word or number ends at the first byte that cannot continue it: the word or complete
      // number is emitted and that byte is handled as between tokens, where a sign or a byte
      // outside the lexical table is an illegal character. A letter, digit, '_' or '.' right
      // after a number is a syntax error instead.
      unique case (mode_q)
        ModeWord: begin
          if (word_char) begin
            if (wlen_q == WordLenMax) begin
              b_d = slot_b(TokError, '0, ErrWordLong, tok_line_q);
            end else begin
              wbuf_d = {wbuf_q[WordBufW-9:0], s2_char_q};
              wlen_d = wlen_q + 1'b1;
            end
          end else begin
            a_d = slot_a(1'b1, wbuf_q, '0, '0, '0, 1'b0, 1'b0, tok_line_q);
            as_idle = 1'b1;
          end
        end
        ModeInt, ModeDot, ModeFrac: begin
          if (s2_cls_q == ClsDigit) begin
            if (frac_mode) begin
              mode_d = ModeFrac;
            end
            if (!mant_overflow) begin
              mant_d = mant_times10;
              if (frac_mode) begin
                if (frac_full) begin
                  b_d = slot_b(TokError, '0, ErrNumOverflow, tok_line_q);
                end else begin
                  frac_d = frac_q + 1'b1;
                end
              end
            end else if (!(frac_mode && (s2_hex_q == '0))) begin
              // A fraction zero that no longer fits is dropped: the value stays exact, and the
              // zero still counts as the digit the '.' needs after it.
              b_d = slot_b(TokError, '0, ErrNumOverflow, tok_line_q);
            end
          end else if (mode_q == ModeDot) begin
            // A '.' without a digit after it ("1.", "1.E3", a lone '.').
            num_bad = 1'b1;
          end else if (s2_is_e_q) begin
            mode_d   = ModeExpStart;
            is_int_d = 1'b0;
          end else if ((s2_cls_q == ClsDot) && (mode_q == ModeInt)) begin
            mode_d   = ModeDot;
            is_int_d = 1'b0;
          end else if (s2_cls_q inside {ClsLetter, ClsUnder, ClsDot}) begin
            b_d = slot_b(TokError, '0, ErrSyntax, line_q);
          end else begin
            a_d = slot_a(1'b0, '0, mant_q, frac_q, '0, 1'b0, is_int_q, tok_line_q);
            as_idle = 1'b1;
          end
        end
        ModeExpStart, ModeExpSign, ModeExp: begin
          if (s2_cls_q == ClsDigit) begin
            mode_d = ModeExp;
            if (expv_overflow) begin
              b_d = slot_b(TokError, '0, ErrNumOverflow, tok_line_q);
            end else begin
              expv_d = expv_times10[SmallW-1:0];
            end
          end else if ((mode_q == ModeExpStart) && (s2_cls_q == ClsSign)) begin
            mode_d = ModeExpSign;
            exp_neg_d = (s2_char_q == "-");
          end else if (mode_q != ModeExp) begin
            // An E part without a digit.
            num_bad = 1'b1;
          end else if (s2_cls_q inside {ClsLetter, ClsUnder, ClsDot}) begin
            b_d = slot_b(TokError, '0, ErrSyntax, line_q);
          end else begin
            a_d = slot_a(1'b0, '0, mant_q, frac_q, expv_q, exp_neg_q, 1'b0, tok_line_q);
            as_idle = 1'b1;
          end
        end
        ModeBadSlash: begin
          if (s2_cls_q == ClsSlash) begin
            // A comment follows: the malformed number is the error.
            b_d = slot_b(TokError, '0, ErrSyntax, tok_line_q);
          end else begin
            b_d = slot_b(TokError, '0, ErrIllegalChar, line_q);
          end
        end
        ModeComment: begin
          if (s2_cls_q == ClsNewline) begin
            mode_d = ModeIdle;
          end
        end
        ModeSlash: begin
          if (s2_cls_q == ClsSlash) begin
            mode_d = ModeComment;
          end else begin
            b_d = slot_b(TokError, '0, ErrIllegalChar, line_q);
          end
        end
        default: begin  // ModeIdle
          as_idle = 1'b1;
        end
      endcase

      // A malformed number is a syntax error at its line, unless the byte that ends it is an
      // illegal character itself (a sign outside a number, a single '/', a byte outside the
      // lexical table); a second sign right after the E part's sign stays inside the number.
      if (num_bad) begin
        unique case (s2_cls_q)
          ClsOther: b_d = slot_b(TokError, '0, ErrIllegalChar, line_q);
          ClsSign: begin
            if (mode_q == ModeExpSign) begin
              b_d = slot_b(TokError, '0, ErrSyntax, tok_line_q);
            end else begin
              b_d = slot_b(TokError, '0, ErrIllegalChar, line_q);
            end
          end
          ClsSlash: mode_d = ModeBadSlash;
          default:  b_d = slot_b(TokError, '0, ErrSyntax, tok_line_q);
        endcase
      end

      if (as_idle) begin
        mode_d = ModeIdle;
        unique case (s2_cls_q)
          ClsSpace, ClsNewline: ;
          ClsBang: mode_d = ModeComment;
          ClsSlash: mode_d = ModeSlash;
          ClsSemi: begin
            if (in_paren_q) begin
              b_d = slot_b(TokError, '0, ErrIllegalChar, line_q);
            end else begin
              b_d = slot_b(TokSemi, '0, ErrNone, line_q);
            end
          end
          ClsOpen: begin
            if (in_paren_q) begin
              b_d = slot_b(TokError, '0, ErrIllegalChar, line_q);
            end else begin
              b_d = slot_b(TokOpen, '0, ErrNone, line_q);
              in_paren_d = 1'b1;
            end
          end
          ClsClose: begin
            b_d = slot_b(TokClose, '0, ErrNone, line_q);
            in_paren_d = 1'b0;
          end
          ClsLetter, ClsDigit: begin
            if (in_paren_q) begin
              if (s2_is_hex_q) begin
                b_d = slot_b(TokDigit, s2_hex_q, ErrNone, line_q);
              end else begin
                b_d = slot_b(TokError, '0, ErrIllegalChar, line_q);
              end
            end else if (s2_cls_q == ClsLetter) begin
              mode_d = ModeWord;
              tok_line_d = line_q;
              wbuf_d = WordBufW'(s2_char_q);
              wlen_d = WordLenW'(1);
            end else begin
              mode_d = ModeInt;
              tok_line_d = line_q;
              mant_d = MantW'(s2_hex_q);
              is_int_d = 1'b1;
              frac_d = '0;
              expv_d = '0;
              exp_neg_d = 1'b0;
            end
          end
          ClsDot: begin
            if (in_paren_q) begin
              b_d = slot_b(TokError, '0, ErrIllegalChar, line_q);
            end else begin
              mode_d = ModeDot;
              tok_line_d = line_q;
              mant_d = '0;
              is_int_d = 1'b0;
              frac_d = '0;
              expv_d = '0;
              exp_neg_d = 1'b0;
            end
          end
          default: begin  // ClsUnder, ClsSign, ClsOther
            b_d = slot_b(TokError, '0, ErrIllegalChar, line_q);
          end
        endcase
      end

      if (s2_cls_q == ClsNewline) begin
        line_d = line_q + 1'b1;
      end
      if (s2_last_q) begin
        end_pending_d = 1'b1;
      end
    end else if (end_pending_q && (mode_q != ModeStop)) begin
      // The byte after the last: close the open token, then the end of text.
      end_pending_d = 1'b0;
      mode_d = ModeStop;
      b_d = slot_b(TokEnd, '0, ErrNone, line_q);
      unique case (mode_q)
        ModeWord: a_d = slot_a(1'b1, wbuf_q, '0, '0, '0, 1'b0, 1'b0, tok_line_q);
        ModeInt, ModeFrac: a_d = slot_a(1'b0, '0, mant_q, frac_q, '0, 1'b0, is_int_q, tok_line_q);
        ModeExp: a_d = slot_a(1'b0, '0, mant_q, frac_q, expv_q, exp_neg_q, 1'b0, tok_line_q);
        ModeDot, ModeExpStart, ModeExpSign: b_d = slot_b(TokError, '0, ErrSyntax, tok_line_q);
        ModeSlash, ModeBadSlash: b_d = slot_b(TokError, '0, ErrIllegalChar, line_q);
        default: ;
      endcase
    end

    // Nothing follows an error or the end of text until the next clear.
    if (b_d.valid && (b_d.kind inside {TokError, TokEnd})) begin
      mode_d = ModeStop;
      end_pending_d = 1'b0;
      stop_in_d = 1'b1;
    end
    if (take_byte && byte_last_i) begin
      stop_in_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q <= ModeIdle;
      in_paren_q <= 1'b0;
      end_pending_q <= 1'b0;
      stop_in_q <= 1'b0;
      line_q <= LineFirst;
      tok_line_q <= LineFirst;
      wbuf_q <= '0;
      wlen_q <= '0;
      mant_q <= '0;
      is_int_q <= 1'b0;
      frac_q <= '0;
      expv_q <= '0;
      exp_neg_q <= 1'b0;
      a_q <= '0;
      b_q <= '0;
    end else if (clear_i) begin
      mode_q <= ModeIdle;
      in_paren_q <= 1'b0;
      end_pending_q <= 1'b0;
      stop_in_q <= 1'b0;
      line_q <= LineFirst;
      tok_line_q <= LineFirst;
      a_q <= '0;
      b_q <= '0;
    end else if (advance) begin
      mode_q <= mode_d;
      in_paren_q <= in_paren_d;
      end_pending_q <= end_pending_d;
      stop_in_q <= stop_in_d;
      line_q <= line_d;
      tok_line_q <= tok_line_d;
      wbuf_q <= wbuf_d;
      wlen_q <= wlen_d;
      mant_q <= mant_d;
      is_int_q <= is_int_d;
      frac_q <= frac_d;
      expv_q <= expv_d;
      exp_neg_q <= exp_neg_d;
      a_q <= a_d;
      b_q <= b_d;
    end
  end

  // -------------------------------------------------------------------------------------------
  // Stage 4: word match and exponent, into the queue.
  // -------------------------------------------------------------------------------------------
  function automatic svf_word_e match_word(logic [WordBufW-1:0] wbuf);
    unique case (wbuf)
      WordBufW'("ENDDR"): return WordEnddr;
      WordBufW'("ENDIR"): return WordEndir;
      WordBufW'("FREQUENCY"): return WordFrequency;
      WordBufW'("HDR"): return WordHdr;
      WordBufW'("HIR"): return WordHir;
      WordBufW'("PIO"): return WordPio;
      WordBufW'("PIOMAP"): return WordPiomap;
      WordBufW'("RUNTEST"): return WordRuntest;
      WordBufW'("SDR"): return WordSdr;
      WordBufW'("SIR"): return WordSir;
      WordBufW'("STATE"): return WordState;
      WordBufW'("TDR"): return WordTdr;
      WordBufW'("TIR"): return WordTir;
      WordBufW'("TRST"): return WordTrst;
      WordBufW'("TDI"): return WordTdi;
      WordBufW'("TDO"): return WordTdo;
      WordBufW'("MASK"): return WordMask;
      WordBufW'("SMASK"): return WordSmask;
      WordBufW'("TCK"): return WordTck;
      WordBufW'("SCK"): return WordSck;
      WordBufW'("SEC"): return WordSec;
      WordBufW'("HZ"): return WordHz;
      WordBufW'("MAXIMUM"): return WordMaximum;
      WordBufW'("ENDSTATE"): return WordEndstate;
      WordBufW'("ON"): return WordOn;
      WordBufW'("OFF"): return WordOff;
      WordBufW'("Z"): return WordZ;
      WordBufW'("ABSENT"): return WordAbsent;
      WordBufW'("RESET"): return WordReset;
      WordBufW'("IDLE"): return WordIdle;
      WordBufW'("DRSELECT"): return WordDrSelect;
      WordBufW'("DRCAPTURE"): return WordDrCapture;
      WordBufW'("DRSHIFT"): return WordDrShift;
      WordBufW'("DREXIT1"): return WordDrExit1;
      WordBufW'("DRPAUSE"): return WordDrPause;
      WordBufW'("DREXIT2"): return WordDrExit2;
      WordBufW'("DRUPDATE"): return WordDrUpdate;
      WordBufW'("IRSELECT"): return WordIrSelect;
      WordBufW'("IRCAPTURE"): return WordIrCapture;
      WordBufW'("IRSHIFT"): return WordIrShift;
      WordBufW'("IREXIT1"): return WordIrExit1;
      WordBufW'("IRPAUSE"): return WordIrPause;
      WordBufW'("IREXIT2"): return WordIrExit2;
      WordBufW'("IRUPDATE"): return WordIrUpdate;
      default: return WordUnknown;
    endcase
  endfunction

  svf_token_t tok_a;
  svf_token_t tok_b;

  always_comb begin
    tok_a = '0;
    tok_a.kind = a_q.is_word ? TokWord : TokNumber;
    tok_a.word = a_q.is_word ? match_word(a_q.wbuf) : WordUnknown;
    tok_a.mant = a_q.mant;
    tok_a.exp = (a_q.exp_neg ? -ExpW'(a_q.expv) : ExpW'(a_q.expv)) - ExpW'(a_q.frac);
    tok_a.is_int = a_q.is_int;
    tok_a.err = ErrNone;
    tok_a.line = a_q.line;
    tok_b = '0;
    tok_b.kind = b_q.kind;
    tok_b.word = WordUnknown;
    tok_b.digit = b_q.digit;
    tok_b.err = b_q.err;
    tok_b.line = b_q.line;
  end

  // Queue: up to two pushes (A then B) and one pop per cycle.
  svf_token_t [QueueDepth-1:0] q_mem_q;
  logic [QueuePtrW-1:0] q_head_q;
  logic [QueuePtrW-1:0] q_tail_q;
  logic push_a;
  logic push_b;
  logic pop;
  logic [QueuePtrW-1:0] tail_b;

  assign push_a = advance && a_q.valid;
  assign push_b = advance && b_q.valid;
  assign pop = tok_valid_o && tok_ready_i;
  assign tail_b = push_a ? q_tail_q + 1'b1 : q_tail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q_mem_q   <= '0;
      q_head_q  <= '0;
      q_tail_q  <= '0;
      q_count_q <= '0;
    end else if (clear_i) begin
      q_head_q  <= '0;
      q_tail_q  <= '0;
      q_count_q <= '0;
    end else begin
      if (push_a) begin
        q_mem_q[q_tail_q] <= tok_a;
      end
      if (push_b) begin
        q_mem_q[tail_b] <= tok_b;
      end
      q_tail_q <= q_tail_q + QueuePtrW'(push_a) + QueuePtrW'(push_b);
      if (pop) begin
        q_head_q <= q_head_q + 1'b1;
      end
      q_count_q <= q_count_q + QueueCntW'(push_a) + QueueCntW'(push_b) - QueueCntW'(pop);
    end
  end

  assign tok_o = q_mem_q[q_head_q];
  assign tok_valid_o = (q_count_q != '0);

`ifndef SYNTHESIS
  // A net of its own keeps the reset's asynchronous use in the flops apart from the checks.
  logic in_reset;
  assign in_reset = !rst_ni;

  // The queue never overflows and never pops empty.
  assert property (@(posedge clk_i) disable iff (in_reset)
      32'(q_count_q) + 32'(push_a) + 32'(push_b) <= QueueDepth + 32'(pop))
  else $error("svf_lexer: token queue overflow");
  assert property (@(posedge clk_i) disable iff (in_reset) pop |-> (q_count_q != '0))
  else $error("svf_lexer: pop of an empty queue");
  // Output handshake: a token offered and not taken stays offered and unchanged.
  assert property (@(posedge clk_i) disable iff (in_reset || clear_i)
      (tok_valid_o && !tok_ready_i) |=> (tok_valid_o && $stable(
      tok_o
  )))
  else $error("svf_lexer: token withdrawn before it was taken");
  // Nothing is read after the end of text until the next clear.
  assert property (@(posedge clk_i) disable iff (in_reset || clear_i)
      (take_byte && byte_last_i) |=> !byte_ready_o)
  else $error("svf_lexer: byte taken after the end of text");
`endif

endmodule
