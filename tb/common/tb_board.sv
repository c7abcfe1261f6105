// tb_board: the reference board of the specification between the target's BSR and the flash:
// address, data bus with direction control, CE#, OE#, and the six inverter gate pins with their
// output control. Pins are in system mode (bus idle, CE# and OE# high) unless EXTEST drives them.
module tb_board
  import fulcrum_pkg::*;
#(
    parameter int BsrLen = 201
) (
    input  logic [BsrLen-1:0] update_latch_i,   // the target's BSR update latches
    input  logic              bsr_drive_i,      // the target's pins follow the latches (EXTEST)
    input  logic [      15:0] flash_data_i,     // the flash's data output
    input  logic              flash_data_oe_i,  // the flash drives the data bus
    output logic [      21:0] flash_addr_o,
    output logic [      15:0] flash_data_o,     // data bus level at the flash's inputs
    output logic              flash_ce_n_o,
    output logic              flash_oe_n_o,
    output logic [BsrLen-1:0] capture_pins_o,   // pin levels the BSR captures at Capture-DR
    output logic [       5:0] gate_pins_o,      // inverter gate pin levels
    output logic              gate_drive_o      // the target drives the gate pins
);

  timeunit 1ns; timeprecision 1ps;

  localparam int AddrCellFirst = 0;
  localparam int AddrCells = 22;
  localparam int DataCellFirst = 22;
  localparam int DataCells = 16;
  localparam int DataDriveCell = 38;  // 1: the target drives the data bus
  localparam int CeCell = 39;
  localparam int OeCell = 40;
  localparam int WeCell = 41;  // template only: the flash's WE# comes from the block's STROBE
  localparam int LastBoardCell = GateCtrlCell;
  localparam logic [15:0] BusIdle = 16'hFFFF;  // an undriven data bus reads high

  logic bsr_drives_bus;
  logic [15:0] bsr_data;
  int unsigned bus_contentions;  // times the target and the flash started driving the bus together

  assign bsr_data = update_latch_i[DataCellFirst+:DataCells];
  assign bsr_drives_bus = bsr_drive_i & update_latch_i[DataDriveCell];

  assign flash_addr_o = bsr_drive_i ? update_latch_i[AddrCellFirst+:AddrCells] : '0;
  assign flash_ce_n_o = bsr_drive_i ? update_latch_i[CeCell] : 1'b1;
  assign flash_oe_n_o = bsr_drive_i ? update_latch_i[OeCell] : 1'b1;
  assign flash_data_o = bsr_drives_bus ? bsr_data : (flash_data_oe_i ? flash_data_i : BusIdle);

  assign gate_drive_o = bsr_drive_i & update_latch_i[GateCtrlCell];
  assign gate_pins_o = gate_drive_o ? update_latch_i[GateCellFirst+:GateCellCount] : '0;

  // Data cells capture the bus (the flash's data when it drives); every other cell its latch.
  always_comb begin
    capture_pins_o = update_latch_i;
    if (flash_data_oe_i) capture_pins_o[DataCellFirst+:DataCells] = flash_data_i;
  end

  always @(posedge bsr_drives_bus or posedge flash_data_oe_i) begin
    if (bsr_drives_bus && flash_data_oe_i) begin
      bus_contentions++;
      $display("tb_board: data bus driven by the target and the flash at %0t", $time);
    end
  end

  initial begin
    bus_contentions = 0;
    if (BsrLen <= LastBoardCell) begin
      $fatal(1, "tb_board: BsrLen %0d has no cell %0d", BsrLen, LastBoardCell);
    end
  end

  // The WE# template cell is not wired to the flash on this board.
  logic unused_we_cell;
  assign unused_we_cell = update_latch_i[WeCell];

endmodule
