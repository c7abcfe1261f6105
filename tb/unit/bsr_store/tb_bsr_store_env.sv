// tb_bsr_store_env: one fulcrum_bsr_store against a per-cell model written from the specification:
// the six windows (32 cells a word, the map four cells a word) with byte strobes, reset values
// from the configuration, cells at or above BSR_LEN reading 0, the single-cell read ports, the
// capture port, and CAPTURE ignoring window writes.
module tb_bsr_store_env
  import fulcrum_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault,
    parameter int unsigned EnvId = 0,
    parameter int unsigned RandomCycles = 4000
) (
    input  logic clk_i,
    input  string test_i,
    input  bit    start_i,
    output bit    finished_o
);
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned BsrLen = int'(Cfg.bsr_len);
  localparam int unsigned CellsPerWord = ApbDataW;
  localparam int unsigned CellsPerMapWord = ApbDataW / MapW;
  localparam int unsigned LaneW = 8;
  localparam int unsigned Lanes = ApbDataW / LaneW;
  localparam int unsigned BitWinWords = BsrLenMax / CellsPerWord;  // address range of a bit window
  localparam int unsigned MapWinWords = BsrLenMax / CellsPerMapWord;
  localparam int unsigned BitWordsUsed = (BsrLen + CellsPerWord - 1) / CellsPerWord;
  localparam int unsigned MapWordsUsed = (BsrLen + CellsPerMapWord - 1) / CellsPerMapWord;
  localparam int unsigned WordIndexRange = 256;  // win_req_t.word is 8 bits
  localparam realtime SettleDelay = 0.3;  // ns after the falling edge: comb outputs are checked

  logic rst_n;
  win_req_t win_req;
  logic [ApbDataW-1:0] win_rdata;
  logic [CellW-1:0] fol_cell;
  logic fol_mask;
  logic fol_safe;
  logic [CellW-1:0] land_cell;
  logic land_safe;
  logic [CellW-1:0] dp_cell;
  logic dp_wimg;
  logic dp_rimg;
  logic [MapW-1:0] dp_map;
  logic cap_we;
  logic [CellW-1:0] cap_cell;
  logic cap_bit;

  fulcrum_bsr_store #(
      .Cfg(Cfg)
  ) dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .win_req_i  (win_req),
      .win_rdata_o(win_rdata),
      .fol_cell_i (fol_cell),
      .fol_mask_o (fol_mask),
      .fol_safe_o (fol_safe),
      .land_cell_i(land_cell),
      .land_safe_o(land_safe),
      .dp_cell_i  (dp_cell),
      .dp_wimg_o  (dp_wimg),
      .dp_rimg_o  (dp_rimg),
      .dp_map_o   (dp_map),
      .cap_we_i   (cap_we),
      .cap_cell_i (cap_cell),
      .cap_bit_i  (cap_bit)
  );

  // ---------------------------------------------------------------------------------------------
  // Reference model: one entry per cell over the whole index range; cells at or above BSR_LEN
  // never hold anything.
  // ---------------------------------------------------------------------------------------------
  bit m_wimg[BsrLenMax];
  bit m_rimg[BsrLenMax];
  bit m_mask[BsrLenMax];
  bit m_safe[BsrLenMax];
  bit m_capture[BsrLenMax];
  logic [MapW-1:0] m_map[BsrLenMax];

  int unsigned window_writes;
  int unsigned capture_writes;
  int unsigned collisions;  // window write to CAPTURE in the same cycle as a capture write
  int unsigned resets_in_operation;

  function automatic void model_reset();
    for (int unsigned cell_index = 0; cell_index < BsrLenMax; cell_index++) begin
      m_wimg[cell_index] = 1'b0;
      m_rimg[cell_index] = 1'b0;
      m_mask[cell_index] = (cell_index < BsrLen) ? Cfg.mask_rst[cell_index] : 1'b0;
      m_safe[cell_index] = (cell_index < BsrLen) ? Cfg.safe_rst[cell_index] : 1'b0;
      m_capture[cell_index] = 1'b0;
      m_map[cell_index] = '0;
    end
  endfunction

  function automatic bit model_bit(win_sel_e sel, int unsigned cell_index);
    if (cell_index >= BsrLen) return 1'b0;
    unique case (sel)
      WinSelWimg: return m_wimg[cell_index];
      WinSelRimg: return m_rimg[cell_index];
      WinSelMask: return m_mask[cell_index];
      WinSelSafe: return m_safe[cell_index];
      WinSelCapture: return m_capture[cell_index];
      default: return 1'b0;
    endcase
  endfunction

  // Expected window word; known is cleared where the specification gives no value (no window).
  function automatic logic [ApbDataW-1:0] model_word(win_sel_e sel, int unsigned word,
                                                     output bit known);
    logic [ApbDataW-1:0] value;
    int unsigned cell_index;
    value = '0;
    known = 1'b1;
    if (sel == WinSelMap) begin
      for (int unsigned lane = 0; lane < CellsPerMapWord; lane++) begin
        cell_index = word * CellsPerMapWord + lane;
        if (cell_index < BsrLen) value[lane*MapW+:MapW] = m_map[cell_index];
      end
    end else if (sel inside {WinSelWimg, WinSelRimg, WinSelMask, WinSelSafe, WinSelCapture}) begin
      for (int unsigned b = 0; b < CellsPerWord; b++) begin
        cell_index = word * CellsPerWord + b;
        value[b]   = model_bit(sel, cell_index);
      end
    end else begin
      known = 1'b0;
    end
    return value;
  endfunction

  function automatic void model_window_write(win_req_t req);
    int unsigned cell_index;
    if (req.sel == WinSelMap) begin
      for (int unsigned lane = 0; lane < CellsPerMapWord; lane++) begin
        cell_index = int'(req.word) * CellsPerMapWord + lane;
        if (req.wstrb[lane] && cell_index < BsrLen) m_map[cell_index] = req.wdata[lane*MapW+:MapW];
      end
    end else if (req.sel inside {WinSelWimg, WinSelRimg, WinSelMask, WinSelSafe}) begin
      for (int unsigned b = 0; b < CellsPerWord; b++) begin
        cell_index = int'(req.word) * CellsPerWord + b;
        if (req.wstrb[b/LaneW] && cell_index < BsrLen) begin
          unique case (req.sel)
            WinSelWimg: m_wimg[cell_index] = req.wdata[b];
            WinSelRimg: m_rimg[cell_index] = req.wdata[b];
            WinSelMask: m_mask[cell_index] = req.wdata[b];
            default: m_safe[cell_index] = req.wdata[b];
          endcase
        end
      end
    end
    // CAPTURE stores nothing from the window.
  endfunction

  // The model follows the rising edge with the inputs the design sees there.
  always @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
    end else begin
      if (win_req.write) begin
        model_window_write(win_req);
        window_writes++;
        if (cap_we && win_req.sel == WinSelCapture) collisions++;
      end
      if (cap_we) begin
        if (int'(cap_cell) < BsrLen) m_capture[cap_cell] = cap_bit;
        capture_writes++;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Checks of every combinational output against the model.
  // ---------------------------------------------------------------------------------------------
  task automatic check_outputs(string where);
    logic [ApbDataW-1:0] expected;
    bit known;
    int unsigned cell_index;
    expected = model_word(win_req.sel, int'(win_req.word), known);
    if (known) begin
      tb_util_pkg::check(win_rdata === expected, $sformatf(
                         "bsr env %0d %s: window %s word %0d reads %08h, expected %08h",
                         EnvId,
                         where,
                         win_req.sel.name(),
                         win_req.word,
                         win_rdata,
                         expected
                         ));
    end
    cell_index = int'(fol_cell);
    tb_util_pkg::check({fol_mask, fol_safe} === {model_bit(WinSelMask, cell_index), model_bit(
                       WinSelSafe, cell_index)}, $sformatf(
                       "bsr env %0d %s: follower cell_index %0d mask/safe %b%b, expected %b%b",
                       EnvId,
                       where,
                       cell_index,
                       fol_mask,
                       fol_safe,
                       model_bit(
                           WinSelMask, cell_index
                       ),
                       model_bit(
                           WinSelSafe, cell_index
                       )
                       ));
    cell_index = int'(land_cell);
    tb_util_pkg::check(land_safe === model_bit(WinSelSafe, cell_index), $sformatf(
                       "bsr env %0d %s: landing cell_index %0d safe %b, expected %b",
                       EnvId,
                       where,
                       cell_index,
                       land_safe,
                       model_bit(
                           WinSelSafe, cell_index
                       )
                       ));
    cell_index = int'(dp_cell);
    tb_util_pkg::check({dp_wimg, dp_rimg} === {model_bit(WinSelWimg, cell_index), model_bit(
                       WinSelRimg, cell_index)}, $sformatf(
                       "bsr env %0d %s: datapath cell_index %0d wimg/rimg %b%b, expected %b%b",
                       EnvId,
                       where,
                       cell_index,
                       dp_wimg,
                       dp_rimg,
                       model_bit(
                           WinSelWimg, cell_index
                       ),
                       model_bit(
                           WinSelRimg, cell_index
                       )
                       ));
    tb_util_pkg::check(dp_map === ((cell_index < BsrLen) ? m_map[cell_index] : 8'h00), $sformatf(
                       "bsr env %0d %s: datapath cell_index %0d map %02h, expected %02h",
                       EnvId,
                       where,
                       cell_index,
                       dp_map,
                       (cell_index < BsrLen) ? m_map[cell_index] : 8'h00
                       ));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Stimulus helpers. Inputs change on the falling edge; outputs are checked SettleDelay later.
  // ---------------------------------------------------------------------------------------------
  function automatic logic [CellW-1:0] random_cell();
    int unsigned pick;
    pick = $urandom_range(0, 9);
    if (pick < 6) return CellW'($urandom_range(0, BsrLen - 1));
    if (pick < 8) begin
      // Around the end of the register.
      return CellW'((BsrLen >= 2 ? BsrLen - 2 : 0) + $urandom_range(0, 3));
    end
    return CellW'($urandom_range(0, BsrLenMax - 1));
  endfunction

  function automatic win_sel_e random_sel();
    return win_sel_e'($urandom_range(int'(WinSelWimg), int'(WinSelMap)));
  endfunction

  function automatic logic [7:0] random_word(win_sel_e sel);
    int unsigned used;
    int unsigned word_range;
    used = (sel == WinSelMap) ? MapWordsUsed : BitWordsUsed;
    word_range = (sel == WinSelMap) ? MapWinWords : BitWinWords;
    if ($urandom_range(0, 9) < 8) return 8'($urandom_range(0, used - 1));
    return 8'($urandom_range(0, word_range - 1));
  endfunction

  task automatic idle_inputs();
    win_req = '0;
    win_req.sel = WinSelWimg;
    fol_cell = '0;
    land_cell = '0;
    dp_cell = '0;
    cap_we = 1'b0;
    cap_cell = '0;
    cap_bit = 1'b0;
  endtask

  // One cycle of random traffic: drive at the falling edge, check, let the rising edge act.
  task automatic random_cycle(int unsigned write_pct, int unsigned cap_pct);
    @(negedge clk_i);
    win_req.sel = random_sel();
    win_req.word = random_word(win_req.sel);
    win_req.wdata = $urandom();
    win_req.wstrb = 4'($urandom());
    win_req.write = ($urandom_range(0, 99) < write_pct);
    fol_cell = random_cell();
    land_cell = random_cell();
    dp_cell = random_cell();
    cap_we = ($urandom_range(0, 99) < cap_pct);
    cap_cell = random_cell();
    cap_bit = 1'($urandom());
    #(SettleDelay);
    check_outputs("random");
  endtask

  // Read every word of every window (all 32 / 256 words of the address range) and every cell on
  // the single-cell ports, against the model.
  task automatic sweep(string where);
    @(negedge clk_i);
    win_req.write = 1'b0;
    cap_we = 1'b0;
    for (int sel_code = int'(WinSelWimg); sel_code <= int'(WinSelMap); sel_code++) begin
      win_sel_e sel;
      sel = win_sel_e'(sel_code);
      for (
          int unsigned word = 0; word < ((sel == WinSelMap) ? MapWinWords : BitWinWords); word++
      ) begin
        win_req.sel  = sel;
        win_req.word = 8'(word);
        #(0.01);
        check_outputs(where);
      end
    end
    for (int unsigned cell_index = 0; cell_index < BsrLenMax; cell_index++) begin
      fol_cell  = CellW'(cell_index);
      land_cell = CellW'(BsrLenMax - 1 - cell_index);
      dp_cell   = CellW'(cell_index);
      #(0.01);
      check_outputs(where);
    end
  endtask

  task automatic window_write(win_sel_e sel, int unsigned word, logic [31:0] data,
                              logic [3:0] strb);
    @(negedge clk_i);
    win_req.sel = sel;
    win_req.word = 8'(word);
    win_req.wdata = data;
    win_req.wstrb = strb;
    win_req.write = 1'b1;
    cap_we = 1'b0;
    #(SettleDelay);
    check_outputs("before write");
    @(negedge clk_i);
    win_req.write = 1'b0;
    #(SettleDelay);
    check_outputs("after write");
  endtask

  // ---------------------------------------------------------------------------------------------
  // Directed cases.
  // ---------------------------------------------------------------------------------------------
  task automatic directed();
    // Every window, every word in use, all ones with all lanes, then zeros lane by lane.
    for (int sel_code = int'(WinSelWimg); sel_code <= int'(WinSelMap); sel_code++) begin
      win_sel_e sel;
      sel = win_sel_e'(sel_code);
      for (
          int unsigned word = 0; word < ((sel == WinSelMap) ? MapWordsUsed : BitWordsUsed); word++
      ) begin
        window_write(sel, word, 32'hFFFF_FFFF, 4'b1111);
      end
    end
    sweep("all ones");
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      for (int sel_code = int'(WinSelWimg); sel_code <= int'(WinSelMap); sel_code++) begin
        win_sel_e sel;
        sel = win_sel_e'(sel_code);
        window_write(sel, 0, 32'h0000_0000, 4'(1 << lane));
        window_write(sel, ((sel == WinSelMap) ? MapWordsUsed : BitWordsUsed) - 1, 32'h5AA5_C33C,
                     4'(1 << lane));
      end
      sweep($sformatf("lane %0d", lane));
    end
    // A write with no strobe changes nothing.
    window_write(WinSelWimg, 0, 32'h1234_5678, 4'b0000);
    // Words of bit windows past BSR_LEN (and past the cell range) hold nothing and do not alias.
    for (int unsigned word = BitWordsUsed; word < WordIndexRange; word += 7) begin
      window_write(WinSelSafe, word, 32'h0000_0000, 4'b1111);
      window_write(WinSelWimg, word, 32'hFFFF_FFFF, 4'b1111);
    end
    for (int unsigned word = MapWordsUsed; word < MapWinWords; word += 5) begin
      window_write(WinSelMap, word, 32'h0000_0000, 4'b1111);
    end
    sweep("past BSR_LEN");
    // CAPTURE: window writes are ignored, the capture port writes one cell a cycle.
    window_write(WinSelCapture, 0, 32'h0000_0000, 4'b1111);
    sweep("capture window write");
    for (int unsigned cell_index = 0; cell_index < BsrLenMax; cell_index++) begin
      @(negedge clk_i);
      cap_we = 1'b1;
      cap_cell = CellW'(cell_index);
      cap_bit = 1'(cell_index % 3 != 0);
      // Collide a CAPTURE window write with the capture port.
      win_req.sel = WinSelCapture;
      win_req.word = 8'(cell_index / CellsPerWord);
      win_req.wdata = 32'hFFFF_FFFF;
      win_req.wstrb = 4'b1111;
      win_req.write = (cell_index % 2 == 0);
      #(SettleDelay);
      check_outputs("capture port");
    end
    @(negedge clk_i);
    cap_we = 1'b0;
    win_req.write = 1'b0;
    sweep("capture port");
    // Capture data 0 over a cell of value 1, and writes past BSR_LEN.
    for (int unsigned cell_index = 0; cell_index < BsrLenMax; cell_index += 3) begin
      @(negedge clk_i);
      cap_we   = 1'b1;
      cap_cell = CellW'(cell_index);
      cap_bit  = 1'b0;
      #(SettleDelay);
      check_outputs("capture zero");
    end
    @(negedge clk_i);
    cap_we = 1'b0;
    sweep("capture zero");
  endtask

  // Reset in operation: during random traffic, at a point within the clock period.
  task automatic reset_in_operation();
    repeat ($urandom_range(5, 40)) random_cycle(60, 40);
    @(negedge clk_i);
    #($urandom_range(1, 9) * 0.1);
    rst_n = 1'b0;
    resets_in_operation++;
    #(0.05);
    // The model is back at the reset values; the reset is asynchronous.
    check_outputs("asynchronous reset");
    // Writes during reset have no effect.
    repeat (3) random_cycle(100, 100);
    @(negedge clk_i);
    rst_n = 1'b1;
    sweep("after reset in operation");
  endtask

  initial begin
    rst_n = 1'b1;
    finished_o = 1'b0;
    window_writes = 0;
    capture_writes = 0;
    collisions = 0;
    resets_in_operation = 0;
    model_reset();
    idle_inputs();
    wait (start_i);
    // From the power-up state (random with +verilator+rand+reset): assert the reset.
    repeat (3) @(negedge clk_i);
    rst_n = 1'b0;
    #(0.05);
    sweep("in reset");
    @(negedge clk_i);
    rst_n = 1'b1;
    sweep("reset values");
    if (test_i == "directed" || test_i == "all") begin
      directed();
    end
    if (test_i == "random" || test_i == "all") begin
      repeat (RandomCycles) random_cycle(40, 30);
      sweep("random");
    end
    if (test_i == "reset" || test_i == "random" || test_i == "all") begin
      reset_in_operation();
      repeat (RandomCycles / 4) random_cycle(40, 30);
      sweep("random after reset");
    end
    tb_util_pkg::check(window_writes > 0 && capture_writes > 0, $sformatf(
                       "bsr env %0d: no traffic (%0d window writes, %0d capture writes)",
                       EnvId,
                       window_writes,
                       capture_writes
                       ));
    $display("bsr env %0d (BSR_LEN %0d): %0d window writes, %0d capture writes, %0d collisions",
             EnvId, BsrLen, window_writes, capture_writes, collisions);
    finished_o = 1'b1;
  end

endmodule
