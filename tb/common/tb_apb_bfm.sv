// tb_apb_bfm: APB4 requester for the tests: write with PSTRB, read, the cable's byte-port outb and
// inb, and checks of the completer's response (PREADY limit, PSLVERR only with PREADY, no unknown
// values). Requests are driven DriveDelay after the rising edge; responses are sampled at the
// falling edge, where they hold the values the next rising edge sees.
module tb_apb_bfm #(
    parameter type apb_req_t = fulcrum_pkg::apb_req_t,
    parameter type apb_rsp_t = fulcrum_pkg::apb_rsp_t
) (
    input  logic     clk_i,
    output apb_req_t req_o,
    input  apb_rsp_t rsp_i
);

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned MaxWaitCycles = 200_000;
  localparam realtime DriveDelay = 0.1;  // ns after the rising edge

  bit bus_owned;  // one transfer at a time, whoever calls
  realtime slot_time;  // the drive slot right after the last completion
  realtime last_rise_time;
  int unsigned transfers;
  int unsigned errors_seen;  // completions with PSLVERR
  int unsigned last_wait_states;  // access-phase cycles with PREADY low, last transfer
  realtime last_complete_time;  // time of the rising edge that completed the last transfer
  logic [31:0] last_rdata;

  initial begin
    req_o = '0;
    bus_owned = 1'b0;
    slot_time = -1.0;
    last_rise_time = -1.0;
    transfers = 0;
    errors_seen = 0;
    last_wait_states = 0;
    last_complete_time = -1.0;
    last_rdata = '0;
  end

  always @(posedge clk_i) last_rise_time = $realtime;

  // Move to the drive slot of the next cycle, unless a transfer just completed in this slot (so
  // back-to-back transfers lose no cycle).
  task automatic align_to_slot();
    if ($realtime == slot_time) return;
    if ($realtime != last_rise_time) @(posedge clk_i);
    #(DriveDelay);
  endtask

  task automatic transfer(input bit is_write, input logic [11:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit slverr);
    apb_rsp_t    sampled;
    int unsigned waits;
    bit          completed;
    // Re-check after waking: another caller released by the same change may have taken the bus.
    while (bus_owned) wait (!bus_owned);
    bus_owned = 1'b1;
    align_to_slot();
    // Setup phase.
    req_o = '0;
    req_o.psel = 1'b1;
    req_o.penable = 1'b0;
    req_o.pwrite = is_write;
    req_o.pprot = 3'b000;
    req_o.paddr = addr;
    req_o.pwdata = is_write ? wdata : '0;
    req_o.pstrb = is_write ? strb : 4'b0000;  // APB4: PSTRB low for reads
    @(posedge clk_i);
    #(DriveDelay);
    // Access phase until PREADY.
    req_o.penable = 1'b1;
    waits = 0;
    completed = 1'b0;
    sampled = '0;
    while (!completed) begin
      @(negedge clk_i);
      sampled = rsp_i;
      tb_util_pkg::check(!$isunknown(sampled.pready), $sformatf("APB 0x%03h: PREADY unknown", addr
                         ));
      tb_util_pkg::check(!(sampled.pslverr === 1'b1 && sampled.pready !== 1'b1), $sformatf(
                         "APB 0x%03h: PSLVERR high without PREADY", addr));
      @(posedge clk_i);
      if (sampled.pready === 1'b1) begin
        completed = 1'b1;
      end else begin
        waits++;
        if (waits >= MaxWaitCycles) begin
          tb_util_pkg::check(1'b0, $sformatf(
                             "APB 0x%03h: no PREADY within %0d cycles", addr, MaxWaitCycles));
          completed = 1'b1;
        end
      end
    end
    tb_util_pkg::check(!$isunknown(sampled.pslverr), $sformatf("APB 0x%03h: PSLVERR unknown", addr
                       ));
    if (!is_write && sampled.pslverr !== 1'b1) begin
      tb_util_pkg::check(!$isunknown(sampled.prdata), $sformatf(
                         "APB read 0x%03h: PRDATA unknown", addr));
    end
    rdata = sampled.prdata;
    slverr = (sampled.pready === 1'b1) && (sampled.pslverr === 1'b1);
    last_wait_states = waits;
    last_complete_time = $realtime;
    last_rdata = rdata;
    transfers++;
    if (slverr) errors_seen++;
    #(DriveDelay);
    req_o.psel = 1'b0;
    req_o.penable = 1'b0;
    slot_time = $realtime;
    bus_owned = 1'b0;
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       output bit slverr);
    logic [31:0] unused_rdata;
    transfer(1'b1, addr, data, strb, unused_rdata, slverr);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output bit slverr);
    transfer(1'b0, addr, '0, 4'b0000, data, slverr);
  endtask

  task automatic write_expect(input logic [11:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, input bit expect_err);
    bit slverr;
    write(addr, data, strb, slverr);
    tb_util_pkg::check(slverr == expect_err, $sformatf(
                       "APB write 0x%03h = 0x%08h strb %04b: PSLVERR %0d, expected %0d",
                       addr,
                       data,
                       strb,
                       slverr,
                       expect_err
                       ));
  endtask

  task automatic read_expect(input logic [11:0] addr, output logic [31:0] data,
                             input bit expect_err);
    bit slverr;
    read(addr, data, slverr);
    tb_util_pkg::check(slverr == expect_err, $sformatf(
                       "APB read 0x%03h: PSLVERR %0d, expected %0d", addr, slverr, expect_err));
  endtask

  // The cable's outb: a byte write to base + port, the byte on its lane.
  task automatic outb(input int unsigned port, input logic [7:0] value);
    int unsigned lane;
    lane = port % 4;
    write_expect(12'(port), 32'(value) << (8 * lane), 4'(1 << lane), 1'b0);
  endtask

  // The cable's inb: a byte read of base + port, the byte of its lane.
  task automatic inb(input int unsigned port, output logic [7:0] value);
    int unsigned lane;
    logic [31:0] data;
    lane = port % 4;
    read_expect(12'(port), data, 1'b0);
    value = data[8*lane+:8];
  endtask

endmodule
