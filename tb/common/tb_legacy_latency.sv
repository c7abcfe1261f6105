// tb_legacy_latency: measures, for every accepted legacy write to word 0, the PCLK cycles from the
// edge that completes the access phase to the edge at which the written levels reach the pins.
// Only pins the follower never modifies on that write are measured; min, max and count are kept.
module tb_legacy_latency #(
    parameter type apb_req_t = fulcrum_pkg::apb_req_t,
    parameter type apb_rsp_t = fulcrum_pkg::apb_rsp_t
) (
    input logic     clk_i,
    input logic     rst_ni,
    input apb_req_t apb_req_i,
    input apb_rsp_t apb_rsp_i,
    input logic     tck_i,          // block pins (before the board)
    input logic     tms_i,
    input logic     tdi_i,
    input logic     oe_i,
    input logic     we_n_i,
    input logic     tms_tdi_free_i  // the target is outside the DR body: no overlay, no guard
);

  import fulcrum_pkg::*;

  // A write whose pins have not all moved after this many cycles counts with this latency.
  localparam int unsigned LimitCycles = 64;

  // Bit positions of the pin vector used below.
  localparam int unsigned PinTck = 4;
  localparam int unsigned PinTms = 3;
  localparam int unsigned PinTdi = 2;
  localparam int unsigned PinOe = 1;
  localparam int unsigned PinWe = 0;
  localparam int unsigned DataLane = 0;
  localparam int unsigned ControlLane = 2;

  longint unsigned       edges_seen;
  bit                    pending;
  longint unsigned       start_edge;
  logic            [4:0] expected_pins;
  logic            [4:0] changing;
  int                    first_latency;

  int unsigned           count;  // writes measured
  int unsigned           min_latency;
  int unsigned           max_latency;
  int unsigned           late_writes;  // writes whose pins did not all move within LimitCycles

  logic            [4:0] pins;
  assign pins = {tck_i, tms_i, tdi_i, oe_i, we_n_i};

  initial begin
    edges_seen = 0;
    pending = 1'b0;
    start_edge = 0;
    expected_pins = '0;
    changing = '0;
    first_latency = -1;
    count = 0;
    min_latency = 0;
    max_latency = 0;
    late_writes = 0;
  end

  function automatic void record(input int unsigned first, input int unsigned last);
    if (count == 0 || first < min_latency) min_latency = first;
    if (count == 0 || last > max_latency) max_latency = last;
    count++;
  endfunction

  // Values sampled at the rising edge are those before the edge: the APB access phase that
  // completes at this edge and the pins it starts from.
  always @(posedge clk_i) begin
    logic [4:0] written;
    logic [4:0] measured;
    edges_seen++;
    if (!rst_ni) begin
      pending = 1'b0;
    end else if (apb_req_i.psel && apb_req_i.penable && apb_rsp_i.pready && apb_req_i.pwrite &&
                 !apb_rsp_i.pslverr && apb_req_i.paddr[ApbAddrW-1:2] == '0) begin
      if (pending) begin
        late_writes++;
        record(LimitCycles, LimitCycles);
        pending = 1'b0;
      end
      written = pins;
      if (apb_req_i.pstrb[DataLane]) begin
        written[PinTck] = apb_req_i.pwdata[LegacyTckBit];
        written[PinTms] = apb_req_i.pwdata[LegacyTmsBit];
        written[PinTdi] = apb_req_i.pwdata[LegacyTdiBit];
        written[PinOe]  = apb_req_i.pwdata[LegacyOeBit];
      end
      if (apb_req_i.pstrb[ControlLane]) begin
        written[PinWe] = ~apb_req_i.pwdata[8*ControlLane+LegacyStrobeBit];
      end
      measured = '0;
      measured[PinTck] = 1'b1;
      measured[PinOe] = 1'b1;
      measured[PinWe] = 1'b1;
      measured[PinTms] = tms_tdi_free_i;
      measured[PinTdi] = tms_tdi_free_i;
      changing = (written ^ pins) & measured;
      if (changing != '0) begin
        pending = 1'b1;
        start_edge = edges_seen;
        expected_pins = written;
        first_latency = -1;
      end
    end
  end

  // Values sampled at the falling edge are those after the last rising edge.
  always @(negedge clk_i) begin
    logic [4:0] arrived;
    int unsigned latency;
    if (!rst_ni) begin
      pending = 1'b0;
    end else if (pending) begin
      latency = int'(edges_seen - start_edge);
      arrived = ~(pins ^ expected_pins) & changing;
      if (arrived != '0 && first_latency < 0) first_latency = int'(latency);
      if (arrived == changing) begin
        record(unsigned'(first_latency), latency);
        pending = 1'b0;
      end else if (latency >= LimitCycles) begin
        late_writes++;
        record((first_latency < 0) ? LimitCycles : unsigned'(first_latency), LimitCycles);
        pending = 1'b0;
      end
    end
  end

endmodule
