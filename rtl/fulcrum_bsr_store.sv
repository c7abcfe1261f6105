// fulcrum_bsr_store: per-cell storage of the target BSR (write image, read image, mask, safe
// values, last capture, cell map) with one APB word port and single-cell read ports for the
// follower, the landing and the datapath. Flops at the configured sizes, all with reset values.
module fulcrum_bsr_store
  import fulcrum_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  win_req_t                win_req_i,
    output logic     [ApbDataW-1:0] win_rdata_o,
    input  logic     [   CellW-1:0] fol_cell_i,
    output logic                    fol_mask_o,
    output logic                    fol_safe_o,
    input  logic     [   CellW-1:0] land_cell_i,
    output logic                    land_safe_o,
    input  logic     [   CellW-1:0] dp_cell_i,
    output logic                    dp_wimg_o,
    output logic                    dp_rimg_o,
    output logic     [    MapW-1:0] dp_map_o,
    input  logic                    cap_we_i,
    input  logic     [   CellW-1:0] cap_cell_i,
    input  logic                    cap_bit_i
);

  localparam int unsigned BsrLen = int'(Cfg.bsr_len);
  localparam int unsigned LaneW = 8;
  localparam int unsigned CellsPerMapWord = ApbDataW / MapW;
  // Word counts of the address windows (the cell index range), and of the mapped part.
  localparam int unsigned BitWinWords = BsrLenMax / ApbDataW;
  localparam int unsigned MapWinWords = BsrLenMax / CellsPerMapWord;
  localparam int unsigned BitWinWordW = $clog2(BitWinWords);
  localparam int unsigned MapWinWordW = $clog2(MapWinWords);
  localparam int unsigned StoreFlopBitsMax = 4096;  // largest array kept in flops

  logic [BsrLen-1:0] wimg_q;
  logic [BsrLen-1:0] wimg_d;
  logic [BsrLen-1:0] rimg_q;
  logic [BsrLen-1:0] rimg_d;
  logic [BsrLen-1:0] mask_q;
  logic [BsrLen-1:0] mask_d;
  logic [BsrLen-1:0] safe_q;
  logic [BsrLen-1:0] safe_d;
  logic [BsrLen-1:0] capture_q;
  logic [BsrLen-1:0] capture_d;
  logic [BsrLen-1:0][MapW-1:0] map_q;
  logic [BsrLen-1:0][MapW-1:0] map_d;

  // Zero-padded views over the full cell index range: cells at or above BSR_LEN read 0 and
  // every index is in range.
  logic [BsrLenMax-1:0] wimg_pad;
  logic [BsrLenMax-1:0] rimg_pad;
  logic [BsrLenMax-1:0] mask_pad;
  logic [BsrLenMax-1:0] safe_pad;
  logic [BsrLenMax-1:0] capture_pad;
  logic [BsrLenMax-1:0][MapW-1:0] map_pad;

  assign wimg_pad = BsrLenMax'(wimg_q);
  assign rimg_pad = BsrLenMax'(rimg_q);
  assign mask_pad = BsrLenMax'(mask_q);
  assign safe_pad = BsrLenMax'(safe_q);
  assign capture_pad = BsrLenMax'(capture_q);
  assign map_pad = (BsrLenMax * MapW)'(map_q);

  // ---------------------------------------------------------------------------------------------
  // Single-cell combinational reads.
  // ---------------------------------------------------------------------------------------------
  assign fol_mask_o = mask_pad[fol_cell_i];
  assign fol_safe_o = safe_pad[fol_cell_i];
  assign land_safe_o = safe_pad[land_cell_i];
  assign dp_wimg_o = wimg_pad[dp_cell_i];
  assign dp_rimg_o = rimg_pad[dp_cell_i];
  assign dp_map_o = map_pad[dp_cell_i];

  // ---------------------------------------------------------------------------------------------
  // APB window read: bit windows hold 32 cells a word, the map four cells a word.
  // ---------------------------------------------------------------------------------------------
  logic                                 bit_word_in_range;
  logic [BitWinWordW-1:0]               bit_word_idx;
  logic [MapWinWordW-1:0]               map_word_idx;
  logic [  BsrLenMax-1:0]               bit_vector_sel;
  logic [BitWinWords-1:0][ApbDataW-1:0] bit_words;
  logic [MapWinWords-1:0][ApbDataW-1:0] map_words;

  assign bit_word_in_range = (win_req_i.word >> BitWinWordW) == '0;
  assign bit_word_idx = win_req_i.word[BitWinWordW-1:0];
  assign map_word_idx = win_req_i.word[MapWinWordW-1:0];
  assign map_words = map_pad;

  always_comb begin
    bit_vector_sel = '0;
    unique case (win_req_i.sel)
      WinSelWimg: bit_vector_sel = wimg_pad;
      WinSelRimg: bit_vector_sel = rimg_pad;
      WinSelMask: bit_vector_sel = mask_pad;
      WinSelSafe: bit_vector_sel = safe_pad;
      WinSelCapture: bit_vector_sel = capture_pad;
      default: bit_vector_sel = '0;
    endcase
  end

  assign bit_words = bit_vector_sel;

  always_comb begin
    win_rdata_o = '0;
    if (win_req_i.sel == WinSelMap) begin
      win_rdata_o = map_words[map_word_idx];
    end else if (bit_word_in_range) begin
      win_rdata_o = bit_words[bit_word_idx];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // APB window write: PSTRB byte lanes, cells below BSR_LEN only.
  // ---------------------------------------------------------------------------------------------
  logic [BitWinWords-1:0] bit_word_hit;
  logic [MapWinWords-1:0] map_word_hit;
  logic [     BsrLen-1:0] bit_cell_we;
  logic [     BsrLen-1:0] map_cell_we;
  logic                   wimg_we;
  logic                   rimg_we;
  logic                   mask_we;
  logic                   safe_we;
  logic                   map_we;

  assign wimg_we = win_req_i.write && (win_req_i.sel == WinSelWimg);
  assign rimg_we = win_req_i.write && (win_req_i.sel == WinSelRimg);
  assign mask_we = win_req_i.write && (win_req_i.sel == WinSelMask);
  assign safe_we = win_req_i.write && (win_req_i.sel == WinSelSafe);
  assign map_we  = win_req_i.write && (win_req_i.sel == WinSelMap);

  always_comb begin
    bit_word_hit = '0;
    map_word_hit = '0;
    for (int unsigned w = 0; w < BitWinWords; w++) begin
      bit_word_hit[w] = win_req_i.word == 8'(w);
    end
    for (int unsigned w = 0; w < MapWinWords; w++) begin
      map_word_hit[w] = win_req_i.word == 8'(w);
    end
  end

  always_comb begin
    bit_cell_we = '0;
    map_cell_we = '0;
    for (int unsigned c = 0; c < BsrLen; c++) begin
      bit_cell_we[c] = bit_word_hit[c/ApbDataW] && win_req_i.wstrb[(c%ApbDataW)/LaneW];
      map_cell_we[c] = map_word_hit[c/CellsPerMapWord] && win_req_i.wstrb[c%CellsPerMapWord];
    end
  end

  always_comb begin
    wimg_d = wimg_q;
    rimg_d = rimg_q;
    mask_d = mask_q;
    safe_d = safe_q;
    capture_d = capture_q;
    map_d = map_q;
    for (int unsigned c = 0; c < BsrLen; c++) begin
      if (wimg_we && bit_cell_we[c]) wimg_d[c] = win_req_i.wdata[c%ApbDataW];
      if (rimg_we && bit_cell_we[c]) rimg_d[c] = win_req_i.wdata[c%ApbDataW];
      if (mask_we && bit_cell_we[c]) mask_d[c] = win_req_i.wdata[c%ApbDataW];
      if (safe_we && bit_cell_we[c]) safe_d[c] = win_req_i.wdata[c%ApbDataW];
      if (map_we && map_cell_we[c]) map_d[c] = win_req_i.wdata[(c%CellsPerMapWord)*MapW+:MapW];
      // Only the datapath's capture port writes CAPTURE; the window is read-only.
      if (cap_we_i && (cap_cell_i == CellW'(c))) capture_d[c] = cap_bit_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wimg_q <= '0;
      rimg_q <= '0;
      mask_q <= Cfg.mask_rst[BsrLen-1:0];
      safe_q <= Cfg.safe_rst[BsrLen-1:0];
      capture_q <= '0;
      map_q <= '0;
    end else begin
      wimg_q <= wimg_d;
      rimg_q <= rimg_d;
      mask_q <= mask_d;
      safe_q <= safe_d;
      capture_q <= capture_d;
      map_q <= map_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions.
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !rst_ni;

  initial begin
    assert (BsrLen >= 2 && BsrLen <= BsrLenMax)
    else $error("bsr_len out of its legal range");
    // Flops serve the combinational single-cell ports; a map this large belongs in a macro.
    assert (BsrLen * MapW <= StoreFlopBitsMax)
    else $warning("cell map above %0d bits is built from flops", StoreFlopBitsMax);
  end

  // A window write names one of the six windows.
  assert property (@(posedge clk_i) disable iff (in_reset)
    win_req_i.write |-> (win_req_i.sel inside {WinSelWimg, WinSelRimg, WinSelMask, WinSelSafe,
                                                 WinSelCapture, WinSelMap}))
  else $error("window write with an unknown window select");

  // CAPTURE changes only through the capture port, never through the window.
  assert property (@(posedge clk_i) disable iff (in_reset) !cap_we_i |=> $stable(capture_q))
  else $error("CAPTURE changed without a capture write");

  // Each writable vector changes only on a write to its own window.
  assert property (@(posedge clk_i) disable iff (in_reset) !wimg_we |=> $stable(wimg_q))
  else $error("WIMG changed without a WIMG window write");
  assert property (@(posedge clk_i) disable iff (in_reset) !rimg_we |=> $stable(rimg_q))
  else $error("RIMG changed without a RIMG window write");
  assert property (@(posedge clk_i) disable iff (in_reset) !mask_we |=> $stable(mask_q))
  else $error("MASK changed without a MASK window write");
  assert property (@(posedge clk_i) disable iff (in_reset) !safe_we |=> $stable(safe_q))
  else $error("SAFE changed without a SAFE window write");
  assert property (@(posedge clk_i) disable iff (in_reset) !map_we |=> $stable(map_q))
  else $error("MAP changed without a MAP window write");

  // A capture write beyond the BSR changes nothing.
  logic cap_beyond;
  assign cap_beyond = cap_we_i && (32'(cap_cell_i) >= BsrLen);
  assert property (@(posedge clk_i) disable iff (in_reset) cap_beyond |=> $stable(capture_q))
  else $error("capture write beyond BSR_LEN changed CAPTURE");

  // Cells at or above BSR_LEN read 0 on the single-cell ports.
  assert property (@(posedge clk_i) disable iff (in_reset)
    (32'(fol_cell_i) >= BsrLen) |-> (!fol_mask_o && !fol_safe_o))
  else $error("follower read of a cell beyond BSR_LEN is not 0");
  assert property (@(posedge clk_i) disable iff (in_reset)
    (32'(dp_cell_i) >= BsrLen) |-> (!dp_wimg_o && !dp_rimg_o && (dp_map_o == '0)))
  else $error("datapath read of a cell beyond BSR_LEN is not 0");
`endif

endmodule
