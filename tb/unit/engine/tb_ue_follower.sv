// tb_ue_follower: behavioural TAP follower status for the engine unit test, written from the
// specification (section 4): state, synchronization by five TMS-high edges, instruction class
// from an IR shadow, DR count. It watches the pin flops and the value they load.
module tb_ue_follower
  import fulcrum_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  rt_cfg_t          rt_i,
    input  pin_req_t         pins_i,       // the pin flops
    input  pin_req_t         pins_next_i,  // the value the pin flops load at this clock edge
    output follower_status_t status_o
);

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned ShadowW = 64;
  localparam int unsigned SyncEdges = 5;
  // The BSR length of the default configuration, the only one this bench builds.
  localparam int unsigned BsrLen = int'(CfgDefault.bsr_len);

  tap_state_e                state;
  logic                      synced;
  int unsigned               tms_high_run;
  logic        [ShadowW-1:0] ir_shadow;  // newest bit at index 0
  int unsigned               ir_count;
  logic                      bsr_class;
  int unsigned               dr_count;

  function automatic logic eff_tck(pin_req_t p);
    return p.oe & p.tck;
  endfunction

  function automatic logic eff_tms(pin_req_t p);
    return p.oe ? p.tms : 1'b1;
  endfunction

  function automatic logic eff_tdi(pin_req_t p);
    return p.oe ? p.tdi : 1'b1;
  endfunction

  // The target's opcode from the last IR_TOTAL bits shifted; unknown when fewer were shifted.
  function automatic logic decode_class(logic [ShadowW-1:0] shadow, int unsigned count);
    int unsigned total;
    int unsigned first;
    logic [OpcodeW-1:0] opcode;
    logic [OpcodeW-1:0] len_mask;
    total = int'(rt_i.ir_pre) + int'(rt_i.ir_len) + int'(rt_i.ir_post);
    if (count < total || total == 0 || total > ShadowW) return 1'b1;
    first  = total - 1 - int'(rt_i.ir_pre);
    opcode = '0;
    for (int unsigned j = 0; j < int'(rt_i.ir_len) && j < OpcodeW; j++) opcode[j] = shadow[first-j];
    len_mask = '0;
    for (int unsigned j = 0; j < int'(rt_i.ir_len) && j < OpcodeW; j++) len_mask[j] = 1'b1;
    return ((opcode & len_mask) == (rt_i.op_extest & len_mask)) ||
        ((opcode & len_mask) == (rt_i.op_sample & len_mask));
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    tap_state_e next_state;
    logic tms;
    if (!rst_ni) begin
      state <= TapReset;
      synced <= 1'b0;
      tms_high_run <= 0;
      ir_shadow <= '0;
      ir_count <= 0;
      bsr_class <= 1'b0;
      dr_count <= 0;
    end else if (!eff_tck(pins_i) && eff_tck(pins_next_i)) begin
      tms = eff_tms(pins_next_i);
      next_state = tap_next(state, tms);
      tms_high_run <= tms ? ((tms_high_run < SyncEdges) ? tms_high_run + 1 : tms_high_run) : 0;
      if (state == TapShiftIr) begin
        ir_shadow <= {ir_shadow[ShadowW-2:0], eff_tdi(pins_next_i)};
        if (ir_count < 255) ir_count <= ir_count + 1;
      end
      if (state == TapCaptureIr) ir_count <= 0;
      if (state == TapCaptureDr) dr_count <= 0;
      if (state == TapShiftDr && dr_count < 65535) dr_count <= dr_count + 1;
      if (next_state == TapUpdateIr) begin
        bsr_class <= decode_class(
            (state == TapShiftIr) ? {ir_shadow[ShadowW-2:0], eff_tdi(
                pins_next_i
            )} : ir_shadow,
            ir_count
        );
      end
      if (tms && tms_high_run + 1 >= SyncEdges) begin
        synced <= 1'b1;
        state <= TapReset;
        bsr_class <= 1'b0;
      end else begin
        state <= next_state;
        if (next_state == TapReset) bsr_class <= 1'b0;
      end
    end
  end

  always_comb begin
    status_o = '0;
    status_o.synced = synced;
    status_o.state = synced ? state : TapReset;
    status_o.bsr_class = synced & bsr_class;
    status_o.dr_count = PosW'(dr_count);
    status_o.count_is_len = (dr_count == int'(rt_i.dr_pre) + BsrLen + int'(rt_i.dr_post));
  end

endmodule
