// tb_engine_pkg: shared definitions of the scan-engine top-level tests: the bench variants, which
// test runs on which, and the reference board's cell layout (specification section 9).
package tb_engine_pkg;
  import fulcrum_pkg::*;

  // One harness configuration per variant; a test runs on exactly one of them.
  typedef enum int {
    VariantSingle,   // one device, the target
    VariantBypass,   // bypass devices before and after the target
    VariantNoIdcode  // one device without an IDCODE register
  } variant_e;

  function automatic variant_e test_variant(string name);
    if (name == "bypass_chain" || name == "program_block_255") return VariantBypass;
    if (name == "chain_missing_idcode") return VariantNoIdcode;
    return VariantSingle;
  endfunction

  // The two small variants use a shorter BSR (the reference board needs cells up to 54): a second
  // BSR length under test, and less simulation work while they are parked.
  localparam logic [15:0] SmallBsrLen = 16'd64;

  // The bypass-chain variant: two bypass devices between the target and TDO, one between TDI
  // and the target, with the geometry registers' reset values matching the chain.
  localparam int BypassDevices = 4;
  localparam int BypassTarget = 2;
  localparam int BypassIrLen[BypassDevices] = '{3, 5, 4, 6};
  localparam logic [31:0] BypassIdcode[BypassDevices] = '{
      32'h3B42_A0C1,
      32'h1234_5093,
      32'h0ACE_1A5B,
      32'h7F00_0E3D
  };

  localparam bit BypassHasIdcode[BypassDevices] = '{1'b1, 1'b1, 1'b1, 1'b1};
  // The missing-IDCODE variant: one device, BYPASS after reset.
  localparam bit NoIdcode[1] = '{1'b0};

  function automatic cfg_t bypass_cfg();
    cfg_t cfg;
    cfg = CfgDefault;
    cfg.bsr_len = SmallBsrLen;
    cfg.dr_pre_rst = 16'd2;
    cfg.dr_post_rst = 16'd1;
    cfg.ir_pre_rst = 8'd8;
    cfg.ir_len_rst = 8'd4;
    cfg.ir_post_rst = 8'd6;
    return cfg;
  endfunction

  function automatic cfg_t no_idcode_cfg();
    cfg_t cfg;
    cfg = CfgDefault;
    cfg.bsr_len = SmallBsrLen;
    return cfg;
  endfunction

  // Reference board: cells 0..21 address A0..A21, 22..37 data D0..D15, 38 data-bus drive,
  // 39 CE#, 40 OE#, 41 WE# (template high), 48..53 gate pins, 54 gate output control.
  localparam int unsigned AddrCellFirst = 0;
  localparam int unsigned AddrCells = 22;
  localparam int unsigned DataCellFirst = 22;
  localparam int unsigned DataCells = 16;
  localparam int unsigned DataDriveCell = 38;
  localparam int unsigned CeCell = 39;
  localparam int unsigned OeCell = 40;
  localparam int unsigned WeCell = 41;
  // Cells 42..47 are other board pins; their map entries use the spare kind, which the
  // specification treats as template.
  localparam int unsigned SpareMapFirst = 42;
  localparam int unsigned SpareMapCount = 6;

  typedef logic [BsrLenMax-1:0] image_t;

  // Cell-map entry of the reference board for a cell.
  function automatic logic [MapW-1:0] board_map_entry(int unsigned cell_index);
    if (cell_index < AddrCellFirst + AddrCells) begin  // AddrCellFirst is 0
      return {MapAddr, 6'(cell_index - AddrCellFirst)};
    end
    if (cell_index >= DataCellFirst && cell_index < DataCellFirst + DataCells) begin
      return {MapData, 6'(cell_index - DataCellFirst)};
    end
    if (cell_index >= SpareMapFirst && cell_index < SpareMapFirst + SpareMapCount)
      return {MapSpare, 6'd0};
    return {MapTemplate, 6'd0};
  endfunction

  // A bus-cycle template: control cells for a write (data driven, OE# high) or a read (bus
  // released, OE# low), CE# low, WE# cell high; the other cells come from filler.
  function automatic image_t board_template(bit is_write, image_t filler);
    image_t image;
    image = filler;
    for (int unsigned k = 0; k < AddrCells; k++) image[AddrCellFirst+k] = 1'b0;
    for (int unsigned k = 0; k < DataCells; k++) image[DataCellFirst+k] = 1'b0;
    image[DataDriveCell] = is_write;
    image[CeCell] = 1'b0;
    image[OeCell] = is_write;
    image[WeCell] = 1'b1;
    return image;
  endfunction

  // The pin-state image of a bus cycle: template with the address (and for writes the data)
  // placed on the board's cells, as the flash-programming post's i386_Set_Address/Set_Data do.
  function automatic image_t board_bus_image(image_t template_image, logic [31:0] address,
                                             bit with_data, logic [31:0] data);
    image_t image;
    image = template_image;
    for (int unsigned k = 0; k < AddrCells; k++) image[AddrCellFirst+k] = address[k];
    if (with_data) begin
      for (int unsigned k = 0; k < DataCells; k++) image[DataCellFirst+k] = data[k];
    end
    return image;
  endfunction

  // What the target's cells hold after an update of image with the follower's overlay.
  function automatic image_t overlay_image(image_t image, image_t mask, image_t safe);
    return (image & ~mask) | (safe & mask);
  endfunction

endpackage
