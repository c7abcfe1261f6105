// fulcrum_fifo: first-word-fall-through FIFO with valid/ready on both sides and a flush. Storage is
// in fulcrum_ram_1r1w; the RAM's read register holds the head, and a one-word bypass register
// holds a word pushed straight into the head position until the RAM can read it back.
module fulcrum_fifo #(
    parameter int unsigned Width = 16,
    parameter int unsigned Depth = 16
) (
    input  logic             clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions' disable iff reads the reset as a plain condition.
    input  logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic             push_valid_i,
    input  logic [Width-1:0] push_data_i,
    output logic             push_ready_o,
    output logic             pop_valid_o,
    output logic [Width-1:0] pop_data_o,
    input  logic             pop_ready_i,
    input  logic             flush_i,
    output logic [      7:0] level_o
);

  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam logic [AddrW-1:0] LastAddr = AddrW'(Depth - 1);
  localparam logic [CountW-1:0] FullCount = CountW'(Depth);
  localparam logic [CountW-1:0] OneCount = CountW'(1);

  logic [ AddrW-1:0] wr_ptr_q;
  logic [ AddrW-1:0] wr_ptr_d;
  logic [ AddrW-1:0] rd_ptr_q;
  logic [ AddrW-1:0] rd_ptr_d;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_d;
  logic [ Width-1:0] bypass_q;
  logic              use_bypass_q;
  logic              push;
  logic              pop;
  logic              head_is_pushed;
  logic              ram_re;
  logic [ Width-1:0] ram_rdata;

  assign push_ready_o = (count_q != FullCount);
  assign pop_valid_o = (count_q != '0);
  assign push = push_valid_i && push_ready_o && !flush_i;
  assign pop = pop_valid_o && pop_ready_i && !flush_i;

  // The pushed word is the head of the next cycle: the RAM cannot return it yet (it is written
  // at this edge), so it is kept in the bypass register and the RAM read is skipped.
  assign head_is_pushed = push && ((count_q == '0) || ((count_q == OneCount) && pop));
  assign ram_re = !head_is_pushed;

  always_comb begin
    wr_ptr_d = wr_ptr_q;
    rd_ptr_d = rd_ptr_q;
    count_d  = count_q;
    if (flush_i) begin
      wr_ptr_d = '0;
      rd_ptr_d = '0;
      count_d  = '0;
    end else begin
      if (push) begin
        wr_ptr_d = (wr_ptr_q == LastAddr) ? '0 : wr_ptr_q + AddrW'(1);
      end
      if (pop) begin
        rd_ptr_d = (rd_ptr_q == LastAddr) ? '0 : rd_ptr_q + AddrW'(1);
      end
      if (push && !pop) begin
        count_d = count_q + OneCount;
      end else if (pop && !push) begin
        count_d = count_q - OneCount;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      count_q      <= '0;
      use_bypass_q <= 1'b0;
      bypass_q     <= '0;
    end else begin
      wr_ptr_q     <= wr_ptr_d;
      rd_ptr_q     <= rd_ptr_d;
      count_q      <= count_d;
      use_bypass_q <= head_is_pushed;
      if (head_is_pushed) begin
        bypass_q <= push_data_i;
      end
    end
  end

  // The read address is the next cycle's head, so the read register always holds the head.
  fulcrum_ram_1r1w #(
      .Width(Width),
      .Depth(Depth)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (push),
      .waddr_i(wr_ptr_q),
      .wdata_i(push_data_i),
      .re_i   (ram_re),
      .raddr_i(rd_ptr_d),
      .rdata_o(ram_rdata)
  );

  assign pop_data_o = use_bypass_q ? bypass_q : ram_rdata;
  assign level_o = 8'(count_q);

`ifndef SYNTHESIS
  // The FIFO never reads an address in the cycle it writes it (the RAM's same-address behaviour
  // is not relied on).
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(push && ram_re && (rd_ptr_d == wr_ptr_q)))
  else $error("fulcrum_fifo: same-address read and write");
  // A push when full is never accepted; the level never exceeds Depth.
  assert property (@(posedge clk_i) disable iff (!rst_ni) (count_q == FullCount) |-> !push_ready_o)
  else $error("fulcrum_fifo: ready while full");
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= FullCount)
  else $error("fulcrum_fifo: level above depth");
  // A pop when empty never returns data.
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid_o |-> (count_q != '0))
  else $error("fulcrum_fifo: valid while empty");
  // The level moves by one push and one pop at most, and flush empties it.
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |=> (count_q == '0))
  else $error("fulcrum_fifo: flush left entries");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !flush_i |=> (count_q == $past(
      count_q
  ) + CountW'($past(
      push
  )) - CountW'($past(
      pop
  ))))
  else $error("fulcrum_fifo: level out of step with the handshakes");
  // The bypass register is the head only while there is a head.
  assert property (@(posedge clk_i) disable iff (!rst_ni) use_bypass_q |-> pop_valid_o)
  else $error("fulcrum_fifo: bypass without a head");
`endif

endmodule
