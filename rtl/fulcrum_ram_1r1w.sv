// fulcrum_ram_1r1w: one write port and one registered read port (read data valid the cycle after
// re_i, held while re_i is low). Storage is flops, not reset; the read-data register is reset.
// A read and a write of the same address in the same cycle return the old word (read-first);
// users must not rely on this, as a RAM macro behind this wrapper need not behave the same.
module fulcrum_ram_1r1w #(
    parameter  int unsigned Width = 16,
    parameter  int unsigned Depth = 16,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [Width-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

  logic [Width-1:0] mem_q[Depth];
  logic [Width-1:0] rdata_q;

  // Storage holds data only, so it has no reset.
  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q <= '0;
    end else if (re_i) begin
      rdata_q <= mem_q[raddr_i];
    end
  end

  assign rdata_o = rdata_q;

`ifndef SYNTHESIS
  // Addresses beyond Depth do not exist (Depth need not be a power of two).
  assert property (@(posedge clk_i) disable iff (!rst_ni) we_i |-> (32'(waddr_i) < Depth))
  else $error("fulcrum_ram_1r1w: write address out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) re_i |-> (32'(raddr_i) < Depth))
  else $error("fulcrum_ram_1r1w: read address out of range");
`endif

endmodule
