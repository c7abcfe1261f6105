// fulcrum_engine: scan-engine operation sequencer. Expands an accepted command into TAP driver
// primitives (queued one ahead so no TCK period is lost), sets the datapath operands, runs the
// flash command sequences (word program, unlock bypass, sector and chip erase) from one bus-cycle
// table, checks the results, keeps the counters, and turns faults, guard trips, ABORT and
// TAP_RESET into the safe landing.
module fulcrum_engine
  import fulcrum_pkg::*;
#(
    parameter cfg_t Cfg = CfgDefault
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  cmd_t                                     cmd_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The timing, strobe and window fields of the runtime registers belong to other units.
    input  rt_cfg_t                                  rt_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output eng_status_t                              status_o,
    /* verilator lint_off UNUSEDSIGNAL */
    // The class and length flags concern the guard and the landing, not the sequencer.
    input  follower_status_t                         fol_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                     guard_trip_i,
    output prim_t                                    prim_o,
    output logic                                     prim_valid_o,
    input  logic                                     prim_ready_i,
    input  prim_rsp_t                                prim_rsp_i,
    output logic                                     flush_o,
    input  logic                                     driver_idle_i,
    output dp_ctrl_t                                 dp_ctrl_o,
    input  dp_result_t                               dp_result_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only bit 0 of each IDCODE word is checked here; the words themselves go to the registers.
    input  logic             [IdcodeDepthMax*32-1:0] idcodes_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                     land_start_o,
    input  logic                                     land_active_i,
    input  logic                                     land_done_i,
    input  logic                                     fifo_valid_i,
    input  logic             [        FifoDataW-1:0] fifo_data_i,
    output logic                                     fifo_pop_o,
    output logic                                     fifo_flush_o
);

  // ---------------------------------------------------------------------------------------------
  // Constants. TMS runs: bit j is the TMS level of edge j.
  // ---------------------------------------------------------------------------------------------
  localparam logic [PosW-1:0] ParkEdges = PosW'(1);  // Test-Logic-Reset to Run-Test/Idle
  localparam logic [15:0] ParkTms = 16'h0000;
  localparam logic [PosW-1:0] DrHeadEdges = PosW'(3);  // Run-Test/Idle to Shift-DR: 1,0,0
  localparam logic [15:0] DrHeadTms = 16'h0001;
  localparam logic [PosW-1:0] IrHeadEdges = PosW'(4);  // Run-Test/Idle to Shift-IR: 1,1,0,0
  localparam logic [15:0] IrHeadTms = 16'h0003;
  localparam logic [PosW-1:0] TailEdges = PosW'(2);  // Exit1 through Update to Run-Test/Idle: 1,0
  localparam logic [15:0] TailTms = 16'h0001;
  // Chain check (the demo code's routines, adjacent TMS clocks merged into one run each):
  // reset 1,1,1,1,1,0,1 to Select-DR, then 1,0,0 to Shift-IR.
  localparam logic [PosW-1:0] CcEntryEdges = PosW'(10);
  localparam logic [15:0] CcEntryTms = 16'h00DF;
  // Exit 1,1,1 from Shift-IR to Select-DR, then 0,0 to Shift-DR.
  localparam logic [PosW-1:0] CcIrToDrEdges = PosW'(5);
  localparam logic [15:0] CcIrToDrTms = 16'h0007;
  // Exit 1,1,1 to Select-DR, reset 1,1,1,1,1,0,1 to Select-DR, then 0,0 to Shift-DR.
  localparam logic [PosW-1:0] CcDrToIdEdges = PosW'(12);
  localparam logic [15:0] CcDrToIdTms = 16'h02FF;
  // 1,1 to Select-DR (the demo code's exit), then the park 1,1,0 to Run-Test/Idle.
  localparam logic [PosW-1:0] CcParkEdges = PosW'(5);
  localparam logic [15:0] CcParkTms = 16'h000F;

  localparam logic [PosW-1:0] MaxChain = Cfg.max_chain;
  localparam logic [PosW-1:0] BsrLen = Cfg.bsr_len;
  localparam logic [PosW-1:0] OneEdge = PosW'(1);
  // Device-count fill of a correct chain: the target, then the edge that reads the first one.
  localparam logic [PosW-1:0] DevFillExtra = PosW'(2);
  localparam int unsigned IdcodeShift = 5;  // 32 bits per IDCODE word
  localparam int unsigned IdcodeDepth = 32'(Cfg.idcode_depth);
  localparam int unsigned FlashDataW = 32'(Cfg.flash_data_w);
  localparam logic [31:0] FlashDataMask = (FlashDataW >= 32) ? '1 : ((32'd1 << FlashDataW) - 32'd1);
  localparam int unsigned Dq7 = 7;  // data polling: DQ7 shows the complement while busy
  localparam int unsigned Dq5 = 5;  // data polling: DQ5 set when the program time is exceeded
  localparam logic [7:0] OddFill = 8'hFF;  // upper byte of an odd block's last word
  localparam logic [2:0] ResultWait = 3'(DpLatency);
  localparam logic [31:0] PollTailEdges = 32'(TailEdges);

  localparam logic [31:0] ErasedWord = '1;  // erase polling and verify expect all ones
  localparam logic [2:0] CycFirst = 3'd0;

  // Flash command sequences: a run of bus writes, one table row per cycle (section 6.3).
  typedef enum logic [2:0] {
    SeqBusWrite,    // BUS_WRITE: the single cycle (FLASH_ADDR, FLASH_WDATA)
    SeqWord,        // a programmed word: three unlock cycles, then the word
    SeqErase,       // six cycles of SECTOR_ERASE or CHIP_ERASE
    SeqEnter,       // unlock bypass entry
    SeqBypassWord,  // a word programmed in unlock bypass: program command, then the word
    SeqRecover,     // the owed bypass reset at the start of a flash operation
    SeqExit         // the bypass reset at the end of a bypass block
  } seq_e;

  typedef enum logic [2:0] {
    AddrUnlock1,  // FLASH_BASE + UNLOCK_ADDR1
    AddrUnlock2,  // FLASH_BASE + UNLOCK_ADDR2
    AddrUnlock3,  // FLASH_BASE + UNLOCK_ADDR3
    AddrBase,     // FLASH_BASE
    AddrWord      // the word's (or the erased sector's) address
  } addr_sel_e;

  typedef enum logic [3:0] {
    DataCmd1,
    DataCmd2,
    DataCmd3,
    DataEraseSetup,
    DataEraseSector,
    DataEraseChip,
    DataBypassEnter,
    DataBypassReset1,
    DataBypassReset2,
    DataWord
  } data_sel_e;

  typedef struct packed {
    logic      valid;
    addr_sel_e addr;
    data_sel_e data;
    logic      last;        // the sequence's last cycle
    logic      word_bus;    // one of a programmed word's bus writes (word counters)
    logic      word_first;  // the word's first cycle: the PCLK count starts at its first rise
    logic      word_data;   // the word's data cycle: the word's counts end at its strobe
    logic      word_cmd;    // the word's program command (CMD3): the flash takes the next write
  } bus_cycle_t;

  function automatic bus_cycle_t bus_row(addr_sel_e addr, data_sel_e data, logic last);
    bus_cycle_t row;
    row = '0;
    row.valid = 1'b1;
    row.addr = addr;
    row.data = data;
    row.last = last;
    return row;
  endfunction

  // The command table: the cycle of a sequence, and what it writes.
  function automatic bus_cycle_t bus_cycle(seq_e seq, logic [2:0] cyc, logic chip);
    bus_cycle_t row;
    row = '0;
    unique case (seq)
      SeqBusWrite: if (cyc == 3'd0) row = bus_row(AddrWord, DataWord, 1'b1);
      SeqWord: begin
        unique case (cyc)
          3'd0: row = bus_row(AddrUnlock1, DataCmd1, 1'b0);
          3'd1: row = bus_row(AddrUnlock2, DataCmd2, 1'b0);
          3'd2: row = bus_row(AddrUnlock3, DataCmd3, 1'b0);
          3'd3: row = bus_row(AddrWord, DataWord, 1'b1);
          default: row = '0;
        endcase
      end
      SeqErase: begin
        unique case (cyc)
          3'd0, 3'd3: row = bus_row(AddrUnlock1, DataCmd1, 1'b0);
          3'd1, 3'd4: row = bus_row(AddrUnlock2, DataCmd2, 1'b0);
          3'd2: row = bus_row(AddrUnlock3, DataEraseSetup, 1'b0);
          3'd5: begin
            row = chip ? bus_row(AddrUnlock3, DataEraseChip, 1'b1) :
                bus_row(AddrWord, DataEraseSector, 1'b1);
          end
          default: row = '0;
        endcase
      end
      SeqEnter: begin
        unique case (cyc)
          3'd0: row = bus_row(AddrUnlock1, DataCmd1, 1'b0);
          3'd1: row = bus_row(AddrUnlock2, DataCmd2, 1'b0);
          3'd2: row = bus_row(AddrUnlock3, DataBypassEnter, 1'b1);
          default: row = '0;
        endcase
      end
      SeqBypassWord: begin
        unique case (cyc)
          3'd0: row = bus_row(AddrWord, DataCmd3, 1'b0);
          3'd1: row = bus_row(AddrWord, DataWord, 1'b1);
          default: row = '0;
        endcase
      end
      default: begin  // SeqRecover, SeqExit
        unique case (cyc)
          3'd0: row = bus_row(AddrBase, DataBypassReset1, 1'b0);
          3'd1: row = bus_row(AddrBase, DataBypassReset2, 1'b1);
          default: row = '0;
        endcase
      end
    endcase
    // A programmed word's cycles: the first starts the PCLK count, the last (the data) ends it.
    row.word_bus   = row.valid && (seq inside {SeqWord, SeqBypassWord});
    row.word_first = row.word_bus && (cyc == CycFirst);
    row.word_data  = row.word_bus && row.last;
    row.word_cmd   = row.word_bus && (row.data == DataCmd3);
    return row;
  endfunction

  // Where a flash operation's own cycles begin (after the owed bypass reset, if any).
  function automatic seq_e first_seq(op_e op, logic bypass);
    unique case (op)
      OpProgramWord: return SeqWord;
      OpProgramBlock: return bypass ? SeqEnter : SeqWord;
      OpSectorErase, OpChipErase: return SeqErase;
      default: return SeqBusWrite;
    endcase
  endfunction

  typedef enum logic [4:0] {
    StIdle,
    StPreEdge,    // one TMS-low edge out of Test-Logic-Reset
    StScanHead,   // TMS run into Shift-DR or Shift-IR
    StScanShift,  // the scan's shift
    StScanTail,   // TMS run from Exit1 to Run-Test/Idle
    StStrobe,     // WE# strobe of a bus write
    StNext,       // choose the scan after the one just queued
    StWordStart,  // block program: take the next word from the FIFO (stalls while empty)
    StPollWait,   // data or erase polling: wait for the status decision
    StCcEntry,
    StCcIrFlush,
    StCcIrFill,
    StCcIrToDr,
    StCcDrFlush,
    StCcDrFill,
    StCcDrToId,
    StCcIdRead,   // waits for the device count before it queues the IDCODE read
    StCcPark,
    StDrain,      // everything queued: wait for the driver to finish
    StFlush,      // fault or ABORT: driver flushed, wait for it to stop
    StLandStart,  // start the landing once the driver is idle
    StLandWait    // wait for the landing to end
  } state_e;

  // A block in the normal mode begins with its first FIFO word; every other command with a scan.
  function automatic state_e first_state(op_e op, logic bypass);
    return ((op == OpProgramBlock) && !bypass) ? StWordStart : StScanHead;
  endfunction

  typedef enum logic [3:0] {
    RoleIrOperand,   // IR_SCAN
    RoleDrRaw,       // DR_SCAN
    RoleIrSample,    // EXTEST_ENTER: SAMPLE/PRELOAD
    RoleDrTemplate,  // EXTEST_ENTER: template preload
    RoleIrExtest,    // EXTEST_ENTER: EXTEST
    RoleBusWrite,    // a bus write of a command sequence (seq_q, cyc_q)
    RoleReadAddr,    // BUS_READ: drives address and OE#
    RoleReadData,    // BUS_READ: captures the data
    RolePollAddr,    // data or erase polling: drives address and OE#
    RolePollStatus,
    RolePollDq5,     // re-read after DQ5 was seen set
    RolePollVerify
  } role_e;

  typedef enum logic [1:0] {
    PhaseOther,
    PhaseWordBus,  // one of a programmed word's bus writes
    PhasePoll      // data polling of a programmed word, or erase polling
  } phase_e;

  typedef enum logic [3:0] {
    ChkNone,
    ChkIrCapture,
    ChkReadData,
    ChkFillIr,
    ChkFillDr,
    ChkIdcode,
    ChkPollStatus,
    ChkPollDq5,
    ChkVerify
  } chk_e;

  typedef enum logic [1:0] {
    DecStatus,  // read the status again
    DecDq5,     // DQ5 set: one more read decides
    DecVerify,  // DQ7 matched: verify read
    DecWordOk   // verify read matched: the word is programmed
  } dec_e;

  // What the engine remembers about a primitive handed to the driver, until its done.
  typedef struct packed {
    logic   is_shift;
    phase_e phase;
    logic   word_first;    // first primitive of a word: the PCLK count starts at its first rise
    logic   strobe_last;   // data strobe of a word: the word's counts end at its strobe_end
    logic   word_end;      // last primitive of a word (or of an erase's polling), at its done
    logic   cmd_first;     // first primitive of a word's CMD3 write: ABORT waits from its handover
    logic   bypass_set;    // first primitive of the bypass entry: the bypass reset becomes owed
    logic   bypass_clear;  // second bypass reset strobe: the reset is no longer owed
    chk_e   chk;           // result to check at its done
  } tag_t;

  localparam int unsigned InflightMax = 2;  // the driver's active and held primitives

  // ---------------------------------------------------------------------------------------------
  // Registers.
  // ---------------------------------------------------------------------------------------------
  state_e state_q;
  state_e state_d;
  role_e role_q;
  role_e role_d;
  state_e after_pre_q;  // where the operation begins after the TMS-low edge
  state_e after_pre_d;
  op_e op_q;
  op_e op_d;
  seq_e seq_q;
  seq_e seq_d;
  logic [2:0] cyc_q;
  logic [2:0] cyc_d;
  logic bypass_mode_q;  // PROGRAM_BLOCK in unlock bypass
  logic bypass_mode_d;
  logic bypass_owed_q;
  logic [31:0] word_addr_q;
  logic [31:0] word_addr_d;
  logic [31:0] word_addr_inc_q;  // word_addr_q + 1, a cycle ahead of its use
  logic [31:0] word_data_q;
  logic [31:0] word_data_d;
  logic [15:0] words_left_q;
  logic [15:0] words_left_d;
  logic odd_count_q;
  logic odd_count_d;
  logic faulted_q;
  logic faulted_d;
  // An ABORT inside a word's program command waits for the word's data strobe (section 6.3):
  // the window is open from the handover of the CMD3 write's first primitive to the data
  // write's strobe end.
  logic word_window_q;
  logic abort_held_q;
  logic abort_held_d;

  prim_t prim_q;
  prim_t prim_d;
  tag_t ptag_q;
  tag_t ptag_d;
  logic pvalid_q;
  logic pvalid_d;
  dp_ctrl_t dp_ctrl_q;
  dp_ctrl_t dp_ctrl_d;

  logic flush_q;
  logic land_start_q;
  logic land_start_d;
  logic fifo_flush_q;
  logic fifo_flush_d;
  logic done_q;
  logic done_d;
  logic stalled_q;

  logic fault_q;
  logic fault_d;
  logic [FaultW-1:0] fault_cause_q;
  logic [FaultW-1:0] fault_cause_d;
  op_e fault_op_q;
  op_e fault_op_d;
  logic [PosW-1:0] fault_pos_q;
  logic [PosW-1:0] fault_pos_d;
  logic [31:0] fault_tck_q;
  logic [31:0] fault_tck_d;

  logic [31:0] read_data_q;
  logic [15:0] meas_ir_q;
  logic [15:0] meas_dev_q;
  logic dev_ok_q;
  dec_e dec_q;
  logic dec_valid_q;

  logic chk_pending_q;
  chk_e chk_kind_q;
  logic [2:0] chk_wait_q;
  logic [PosW-1:0] chk_edges_q;
  // Result compares, registered a cycle ahead of the decision that uses them: the fill counts
  // at the fill's done, the read data and IDCODE bits every cycle (they are valid DpLatency
  // cycles after the last advance, one cycle before the check fires).
  logic fill_stuck_q;
  logic fill_ir_match_q;
  logic fill_dev_match_q;
  logic dq7_match_q;
  logic dq5_set_q;
  logic verify_match_q;
  logic idcode_bad_q;

  logic [1:0] inflight_q;
  logic [1:0] inflight_d;
  tag_t [InflightMax-1:0] tags_q;
  tag_t [InflightMax-1:0] tags_d;

  logic [PosW-1:0] pos_q;
  logic [31:0] op_tck_q;
  logic [31:0] word_tck_acc_q;
  logic [31:0] poll_acc_q;
  logic [31:0] pclk_acc_q;
  logic pclk_run_q;
  logic [31:0] cnt_word_tck_q;
  logic [31:0] cnt_word_pclk_q;
  logic [31:0] cnt_poll_tck_q;
  logic [31:0] cnt_words_q;
  logic [31:0] cnt_erase_poll_q;

  // Operands derived from the runtime registers, registered to keep adders off the decisions
  // (the registers do not change while the engine is busy).
  logic [PosW-1:0] chain_len_q;  // L = DR_PRE + BSR_LEN + DR_POST
  logic [PosW-1:0] ir_total_q;
  logic [PosW-1:0] dev_expected_q;  // DR_PRE + DR_POST + 1
  logic [PosW-1:0] ir_fill_edges_q;  // fill edges of a correct IR length: the ones and the one
  logic [PosW-1:0] dev_fill_edges_q;
  logic [IdcodeDepthMax-1:0] idcode_mask_q;  // devices whose IDCODE bit 0 is checked
  logic [31:0] poll_bound_q;  // POLL_MAX, or ERASE_POLL_MAX for an erase
  logic [31:0] poll_limit_q;  // poll edges at a status shift's end that reach the bound
  logic poll_expired_q;
  logic [31:0] unlock1_addr_q;  // FLASH_BASE + UNLOCK_ADDRn
  logic [31:0] unlock2_addr_q;
  logic [31:0] unlock3_addr_q;
  logic [31:0] bus_addr_next_q;
  logic [31:0] bus_data_next_q;

  // ---------------------------------------------------------------------------------------------
  // Combinational signals.
  // ---------------------------------------------------------------------------------------------
  logic running;  // an operation's primitives may be in flight
  logic program_op;
  logic erase_op;
  logic flash_cmd;  // the command accepted now owes the bypass reset first, if one is owed
  bus_cycle_t cycle;  // the command-table row of seq_q, cyc_q
  logic transfer;
  logic pop;
  tag_t head;
  logic rise_seen;
  logic strobe_end_seen;
  logic word_end_seen;
  logic pos_clear;
  logic [PosW-1:0] pos_now;  // shift position including a rise in this cycle
  logic [31:0] op_tck_now;  // operation edges including a rise in this cycle
  logic op_start;
  logic chk_start;
  logic chk_fire;
  logic chk_fault;
  logic [FaultW-1:0] chk_cause;
  logic chk_dec_valid;
  dec_e chk_dec;
  logic [IdcodeDepthMax-1:0] idcode_bit0;
  logic abort_cmd;
  logic word_window;  // the window is open, or opens with this cycle's handover
  logic abort_hold;  // an ABORT accepted now waits for the data strobe's end
  logic abort_at_strobe;  // a held (or simultaneous) ABORT takes effect at this strobe end
  logic abort_stop;
  logic fault_in_op;
  logic in_push;
  logic push_ok;
  prim_t push_prim;
  tag_t push_tag;
  state_e push_next;
  logic load_dp_ctrl;

  assign running = !(state_q inside {StIdle, StFlush, StLandStart, StLandWait});
  assign program_op = (op_q == OpProgramWord) || (op_q == OpProgramBlock);
  assign erase_op = (op_q == OpSectorErase) || (op_q == OpChipErase);
  assign flash_cmd = cmd_i.op inside {OpProgramWord, OpProgramBlock, OpSectorErase, OpChipErase};
  assign cycle = bus_cycle(seq_q, cyc_q, (op_q == OpChipErase));
  assign abort_cmd = cmd_i.valid && (cmd_i.op == OpAbort);

  function automatic prim_t tms_run(logic [PosW-1:0] edges, logic [15:0] tms, tms_tdi_e tdi);
    prim_t prim;
    prim = '0;
    prim.kind = PrimTms;
    prim.count = edges;
    prim.tms_bits = tms;
    prim.tms_tdi = tdi;
    return prim;
  endfunction

  function automatic prim_t shift_prim(logic [PosW-1:0] bits, tdi_src_e src, logic tms_last,
                                       logic stop_on_one);
    prim_t prim;
    prim = '0;
    prim.kind = PrimShift;
    prim.count = bits;
    prim.tms_last = tms_last;
    prim.stop_on_one = stop_on_one;
    prim.src = src;
    return prim;
  endfunction

  function automatic prim_t strobe_prim();
    prim_t prim;
    prim = '0;
    prim.kind = PrimStrobe;
    return prim;
  endfunction

  function automatic tag_t plain_tag(phase_e phase);
    tag_t tag;
    tag = '0;
    tag.phase = phase;
    tag.chk = ChkNone;
    return tag;
  endfunction

  function automatic logic is_ir_role(role_e role);
    return role inside {RoleIrOperand, RoleIrSample, RoleIrExtest};
  endfunction

  function automatic logic is_poll_role(role_e role);
    return role inside {RolePollAddr, RolePollStatus, RolePollDq5, RolePollVerify};
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Primitives in flight: one tag per primitive taken by the driver and not yet done. The
  // driver's responses belong to the oldest (its active primitive).
  // ---------------------------------------------------------------------------------------------
  assign transfer = pvalid_q && prim_ready_i;
  assign pop = prim_rsp_i.done && (inflight_q != '0);
  assign head = tags_q[0];
  assign rise_seen = running && prim_rsp_i.rise && (inflight_q != '0);
  assign strobe_end_seen = running && prim_rsp_i.strobe_end && (inflight_q != '0) &&
      head.strobe_last;
  assign word_end_seen = running && pop && head.word_end;
  assign word_window = word_window_q || (transfer && ptag_q.cmd_first);
  assign abort_hold = abort_cmd && word_window && !strobe_end_seen;
  assign abort_at_strobe = strobe_end_seen && (abort_held_q || abort_cmd);
  assign abort_stop = (abort_cmd && !word_window) || abort_at_strobe;
  assign pos_now = pos_q + PosW'(rise_seen && head.is_shift);
  assign op_tck_now = op_tck_q + 32'(rise_seen);

  always_comb begin
    tags_d = tags_q;
    inflight_d = inflight_q;
    unique case ({
      transfer, pop
    })
      2'b10: begin
        tags_d[inflight_q[0]] = ptag_q;
        inflight_d = inflight_q + 2'd1;
      end
      2'b01: begin
        tags_d[0]  = tags_q[1];
        inflight_d = inflight_q - 2'd1;
      end
      2'b11: begin
        if (inflight_q == 2'd1) begin
          tags_d[0] = ptag_q;
        end else begin
          tags_d[0] = tags_q[1];
          tags_d[1] = ptag_q;
        end
      end
      default: begin
      end
    endcase
    if (!running) begin
      // A flush drops whatever the driver held; nothing is attributed after it.
      inflight_d = '0;
    end
    // The shift position restarts when a shift becomes the driver's active primitive.
    pos_clear = (inflight_d != '0) && ((inflight_q == '0) || pop) && tags_d[0].is_shift;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tags_q <= '0;
      inflight_q <= '0;
    end else begin
      tags_q <= tags_d;
      inflight_q <= inflight_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Result checks: a check starts at the done of a tagged primitive and fires one cycle after the
  // datapath results are valid (DpLatency after the last advance, which comes with done); the
  // compares behind each decision are flops loaded in the cycle before it fires.
  // ---------------------------------------------------------------------------------------------
  assign chk_start = running && pop && (head.chk != ChkNone);
  assign chk_fire  = chk_pending_q && (chk_wait_q == '0);

  for (genvar dev = 0; dev < IdcodeDepthMax; dev++) begin : g_idcode_bit0
    assign idcode_bit0[dev] = idcodes_i[32*dev];
  end

  always_comb begin
    chk_fault = 1'b0;
    chk_cause = '0;
    chk_dec_valid = 1'b0;
    chk_dec = DecStatus;
    if (chk_fire) begin
      unique case (chk_kind_q)
        ChkIrCapture: begin
          if (!dp_result_i.ir_capture_ok) begin
            chk_fault = 1'b1;
            chk_cause[FaultStuckTdo] = 1'b1;
          end
        end
        ChkFillIr: begin
          if (fill_stuck_q) begin
            chk_fault = 1'b1;
            chk_cause[FaultStuckTdo] = 1'b1;
          end else if (!fill_ir_match_q) begin
            chk_fault = 1'b1;
            chk_cause[FaultChainLen] = 1'b1;
          end
        end
        ChkFillDr: begin
          if (fill_stuck_q) begin
            chk_fault = 1'b1;
            chk_cause[FaultStuckTdo] = 1'b1;
          end else if (!fill_dev_match_q) begin
            chk_fault = 1'b1;
            chk_cause[FaultChainLen] = 1'b1;
          end
        end
        ChkIdcode: begin
          if (idcode_bad_q) begin
            chk_fault = 1'b1;
            chk_cause[FaultIdcode] = 1'b1;
          end
        end
        ChkPollStatus: begin
          chk_dec_valid = 1'b1;
          if (dq7_match_q) begin
            chk_dec = DecVerify;
          end else if (dq5_set_q) begin
            chk_dec = DecDq5;
          end else if (poll_expired_q) begin
            chk_dec_valid = 1'b0;
            chk_fault = 1'b1;
            if (erase_op) begin
              chk_cause[FaultErasePollTimeout] = 1'b1;
            end else begin
              chk_cause[FaultPollTimeout] = 1'b1;
            end
          end else begin
            chk_dec = DecStatus;
          end
        end
        ChkPollDq5: begin
          if (dq7_match_q) begin
            chk_dec_valid = 1'b1;
            chk_dec = DecVerify;
          end else begin
            chk_fault = 1'b1;
            chk_cause[FaultFlash] = 1'b1;
          end
        end
        ChkVerify: begin
          if (verify_match_q) begin
            chk_dec_valid = 1'b1;
            chk_dec = DecWordOk;
          end else begin
            chk_fault = 1'b1;
            chk_cause[FaultFlash] = 1'b1;
          end
        end
        default: begin  // ChkReadData: no decision
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_pending_q <= 1'b0;
      chk_kind_q <= ChkNone;
      chk_wait_q <= '0;
      chk_edges_q <= '0;
      fill_stuck_q <= 1'b0;
      fill_ir_match_q <= 1'b0;
      fill_dev_match_q <= 1'b0;
      dq7_match_q <= 1'b0;
      dq5_set_q <= 1'b0;
      verify_match_q <= 1'b0;
      idcode_bad_q <= 1'b0;
      read_data_q <= '0;
      meas_ir_q <= '0;
      meas_dev_q <= '0;
      dev_ok_q <= 1'b0;
      dec_q <= DecStatus;
      dec_valid_q <= 1'b0;
    end else begin
      if (!running) begin
        chk_pending_q <= 1'b0;
      end else if (chk_start) begin
        chk_pending_q <= 1'b1;
        chk_kind_q <= head.chk;
        chk_wait_q <= (head.chk inside {ChkFillIr, ChkFillDr}) ? 3'd0 : ResultWait;
        chk_edges_q <= prim_rsp_i.edges;
        fill_stuck_q <= !prim_rsp_i.stopped_on_one || (prim_rsp_i.edges == OneEdge);
        fill_ir_match_q <= (prim_rsp_i.edges == ir_fill_edges_q);
        fill_dev_match_q <= (prim_rsp_i.edges == dev_fill_edges_q);
      end else if (chk_fire) begin
        chk_pending_q <= 1'b0;
      end else if (chk_pending_q) begin
        chk_wait_q <= chk_wait_q - 3'd1;
      end
      dq7_match_q <= (dp_result_i.read_data[Dq7] == word_data_q[Dq7]);
      dq5_set_q <= dp_result_i.read_data[Dq5];
      verify_match_q <= (((dp_result_i.read_data ^ word_data_q) & FlashDataMask) == '0);
      idcode_bad_q <= ((idcode_mask_q & ~idcode_bit0) != '0);

      if (op_start && (cmd_i.op == OpChainCheck)) begin
        meas_ir_q  <= '0;
        meas_dev_q <= '0;
      end else if (chk_fire && !fill_stuck_q && (chk_kind_q == ChkFillIr)) begin
        meas_ir_q <= chk_edges_q - OneEdge;
      end else if (chk_fire && !fill_stuck_q && (chk_kind_q == ChkFillDr)) begin
        meas_dev_q <= chk_edges_q - OneEdge;
      end

      if (op_start) begin
        dev_ok_q <= 1'b0;
      end else if (chk_fire && (chk_kind_q == ChkFillDr) && !chk_fault) begin
        dev_ok_q <= 1'b1;
      end

      if (chk_fire && (chk_kind_q == ChkReadData)) begin
        read_data_q <= dp_result_i.read_data;
      end

      if (!running || (state_q == StPollWait)) begin
        dec_valid_q <= 1'b0;
      end
      if (chk_dec_valid) begin
        dec_valid_q <= 1'b1;
        dec_q <= chk_dec;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Operation sequencer.
  // ---------------------------------------------------------------------------------------------
  // The primitive each queueing state hands to the driver, its tag and the state after it.
  always_comb begin
    in_push = 1'b1;
    push_ok = 1'b1;
    push_prim = tms_run(TailEdges, TailTms, TdiHold);
    push_tag = plain_tag(PhaseOther);
    push_next = StNext;
    load_dp_ctrl = 1'b0;
    if (state_q inside {StScanHead, StScanShift, StScanTail, StStrobe}) begin
      if ((role_q == RoleBusWrite) && cycle.word_bus) begin
        push_tag.phase = PhaseWordBus;
      end else if (is_poll_role(role_q)) begin
        push_tag.phase = PhasePoll;
      end
    end
    unique case (state_q)
      StPreEdge: begin
        push_prim = tms_run(ParkEdges, ParkTms, TdiHold);
        push_tag  = plain_tag(PhaseOther);
        push_next = after_pre_q;
      end
      StScanHead: begin
        push_prim = is_ir_role(role_q) ? tms_run(IrHeadEdges, IrHeadTms, TdiHold) :
            tms_run(DrHeadEdges, DrHeadTms, TdiHold);
        push_tag.word_first = (role_q == RoleBusWrite) && cycle.word_first;
        push_tag.cmd_first = (role_q == RoleBusWrite) && cycle.word_cmd;
        push_tag.bypass_set = (role_q == RoleBusWrite) && (seq_q == SeqEnter) && (cyc_q == CycFirst);
        push_next = StScanShift;
      end
      StScanShift: begin
        load_dp_ctrl = 1'b1;
        push_tag.is_shift = 1'b1;
        push_next = StScanTail;
        unique case (role_q)
          RoleIrOperand, RoleIrSample, RoleIrExtest: begin
            push_prim = shift_prim(ir_total_q, SrcIr, 1'b1, 1'b0);
            push_tag.chk = ChkIrCapture;
          end
          RoleDrRaw: push_prim = shift_prim(rt_i.scan_len, SrcRaw, 1'b1, 1'b0);
          RoleDrTemplate: push_prim = shift_prim(chain_len_q, SrcBsrTemplate, 1'b1, 1'b0);
          RoleBusWrite: push_prim = shift_prim(chain_len_q, SrcBsrWrite, 1'b1, 1'b0);
          default: begin
            push_prim = shift_prim(chain_len_q, SrcBsrRead, 1'b1, 1'b0);
            unique case (role_q)
              RoleReadData: push_tag.chk = ChkReadData;
              RolePollStatus: push_tag.chk = ChkPollStatus;
              RolePollDq5: push_tag.chk = ChkPollDq5;
              RolePollVerify: push_tag.chk = ChkVerify;
              default: push_tag.chk = ChkNone;
            endcase
          end
        endcase
      end
      StScanTail: begin
        push_tag.word_end = (role_q == RolePollVerify);
        push_next = (role_q == RoleBusWrite) ? StStrobe : StNext;
      end
      StStrobe: begin
        push_prim = strobe_prim();
        push_tag.strobe_last = cycle.word_data;
        push_tag.word_end = cycle.word_data && !rt_i.poll_en;
        // A bypass PROGRAM_BLOCK's own entry follows its recovery writes and owes the reset
        // again; its entry may already be handed to the driver when the recovery's last strobe
        // ends, so that strobe leaves the flag set rather than clear it after the entry set it.
        push_tag.bypass_clear = ((seq_q == SeqExit) || ((seq_q == SeqRecover) && !bypass_mode_q))
            && cycle.last;
      end
      StCcEntry: begin
        push_prim = tms_run(CcEntryEdges, CcEntryTms, TdiZero);
        push_next = StCcIrFlush;
      end
      StCcIrFlush: begin
        push_prim = shift_prim(MaxChain, SrcZero, 1'b0, 1'b0);
        push_tag.is_shift = 1'b1;
        push_next = StCcIrFill;
      end
      StCcIrFill: begin
        push_prim = shift_prim(MaxChain, SrcOne, 1'b0, 1'b1);
        push_tag.is_shift = 1'b1;
        push_tag.chk = ChkFillIr;
        push_next = StCcIrToDr;
      end
      StCcIrToDr: begin
        push_prim = tms_run(CcIrToDrEdges, CcIrToDrTms, TdiZero);
        push_next = StCcDrFlush;
      end
      StCcDrFlush: begin
        push_prim = shift_prim(MaxChain, SrcZero, 1'b0, 1'b0);
        push_tag.is_shift = 1'b1;
        push_next = StCcDrFill;
      end
      StCcDrFill: begin
        push_prim = shift_prim(MaxChain, SrcOne, 1'b0, 1'b1);
        push_tag.is_shift = 1'b1;
        push_tag.chk = ChkFillDr;
        push_next = StCcDrToId;
      end
      StCcDrToId: begin
        push_prim = tms_run(CcDrToIdEdges, CcDrToIdTms, TdiZero);
        push_next = StCcIdRead;
      end
      StCcIdRead: begin
        // The read length is the device count, known once the fill check passed.
        push_ok = dev_ok_q;
        push_prim = shift_prim(dev_expected_q << IdcodeShift, SrcIdcode, 1'b1, 1'b0);
        push_tag.is_shift = 1'b1;
        push_tag.chk = ChkIdcode;
        push_next = StCcPark;
      end
      StCcPark: begin
        push_prim = tms_run(CcParkEdges, CcParkTms, TdiZero);
        push_next = StDrain;
      end
      default: begin
        in_push = 1'b0;
        push_ok = 1'b0;
      end
    endcase
    // Never more than the driver's two slots, and nothing while the landing owns the pins.
    if ((inflight_q == 2'(InflightMax)) || land_active_i) begin
      push_ok = 1'b0;
    end
    // A held ABORT lets only the word's remaining bus writes go out: no polling, no next word.
    if (abort_held_q && (push_tag.phase != PhaseWordBus)) begin
      push_ok = 1'b0;
    end
  end

  always_comb begin
    state_d = state_q;
    role_d = role_q;
    after_pre_d = after_pre_q;
    op_d = op_q;
    seq_d = seq_q;
    cyc_d = cyc_q;
    bypass_mode_d = bypass_mode_q;
    word_addr_d = word_addr_q;
    word_data_d = word_data_q;
    words_left_d = words_left_q;
    odd_count_d = odd_count_q;
    faulted_d = faulted_q;
    abort_held_d = abort_held_q || abort_hold;
    prim_d = prim_q;
    ptag_d = ptag_q;
    pvalid_d = pvalid_q;
    dp_ctrl_d = dp_ctrl_q;
    land_start_d = 1'b0;
    fifo_flush_d = 1'b0;
    done_d = 1'b0;
    fault_d = 1'b0;
    fault_cause_d = fault_cause_q;
    fault_op_d = fault_op_q;
    fault_pos_d = fault_pos_q;
    fault_tck_d = fault_tck_q;
    fifo_pop_o = 1'b0;
    op_start = 1'b0;
    fault_in_op = 1'b0;

    // Queueing states: stage the primitive, then hand it over when the holding register is free.
    if (in_push) begin
      if (!pvalid_q) begin
        if (push_ok) begin
          pvalid_d = 1'b1;
          prim_d   = push_prim;
          ptag_d   = push_tag;
          if (load_dp_ctrl) begin
            // Operands change only between shifts: the previous shift is done when this one is
            // staged (its tail has left the holding register).
            dp_ctrl_d.bus_addr = bus_addr_next_q;
            dp_ctrl_d.bus_data = bus_data_next_q;
            unique case (role_q)
              RoleIrSample: dp_ctrl_d.ir_opcode = rt_i.op_sample;
              RoleIrExtest: dp_ctrl_d.ir_opcode = rt_i.op_extest;
              default: dp_ctrl_d.ir_opcode = rt_i.ir_operand;
            endcase
          end
        end
      end else if (prim_ready_i) begin
        pvalid_d = 1'b0;
        state_d  = push_next;
      end
    end

    unique case (state_q)
      StIdle: begin
        // A fault of an earlier operation belongs to that operation's busy period.
        faulted_d = 1'b0;
        if (guard_trip_i) begin
          // Legacy (or reset-landing) traffic tripped the guard: fault, then the landing.
          fault_d = 1'b1;
          fault_cause_d = '0;
          fault_cause_d[FaultScanLen] = 1'b1;
          fault_op_d = OpNone;
          fault_pos_d = fol_i.dr_count;
          fault_tck_d = '0;
          faulted_d = 1'b1;
          op_start = abort_cmd;
          if (abort_cmd) begin
            op_d = OpAbort;
          end
          state_d = StLandStart;
        end else if (cmd_i.valid && (cmd_i.op inside {OpTapReset, OpIrScan, OpDrScan, OpExtestEnter,
            OpBusWrite, OpBusRead, OpProgramWord, OpProgramBlock, OpChainCheck, OpSectorErase,
            OpChipErase} || ((cmd_i.op == OpAbort) && !land_active_i))) begin
          // ABORT while the landing already runs changes nothing.
          op_start = 1'b1;
          op_d = cmd_i.op;
          bypass_mode_d = (cmd_i.op == OpProgramBlock) && rt_i.bypass_en;
          cyc_d = CycFirst;
          seq_d = first_seq(cmd_i.op, bypass_mode_d);
          // An erase polls (and verifies all ones) at the erased address: the sector's, or the
          // base for the chip.
          word_addr_d = (cmd_i.op == OpChipErase) ? rt_i.flash_base : rt_i.flash_addr;
          word_data_d = (cmd_i.op inside {OpSectorErase, OpChipErase}) ? ErasedWord :
              rt_i.flash_wdata;
          words_left_d = 16'((17'(rt_i.byte_count) + 17'd1) >> 1);
          odd_count_d = rt_i.byte_count[0];
          unique case (cmd_i.op)
            OpIrScan: role_d = RoleIrOperand;
            OpDrScan: role_d = RoleDrRaw;
            OpExtestEnter: role_d = RoleIrSample;
            OpBusRead: role_d = RoleReadAddr;
            default: role_d = RoleBusWrite;
          endcase
          after_pre_d = first_state(cmd_i.op, bypass_mode_d);
          if (flash_cmd && bypass_owed_q) begin
            // An earlier bypass block was stopped: leave the bypass before any other cycle.
            seq_d = SeqRecover;
            after_pre_d = StScanHead;
          end
          unique case (cmd_i.op)
            OpChainCheck: begin
              // Its trace begins with a reset, so no edge out of Test-Logic-Reset first.
              state_d = StCcEntry;
            end
            OpTapReset, OpAbort: begin
              state_d = StLandStart;
            end
            default: begin
              state_d = (fol_i.state == TapReset) ? StPreEdge : after_pre_d;
            end
          endcase
        end
      end

      StNext: begin
        unique case (role_q)
          RoleIrSample: begin
            role_d  = RoleDrTemplate;
            state_d = StScanHead;
          end
          RoleDrTemplate: begin
            role_d  = RoleIrExtest;
            state_d = StScanHead;
          end
          RoleReadAddr: begin
            role_d  = RoleReadData;
            state_d = StScanHead;
          end
          RoleBusWrite: begin
            if (!cycle.last) begin
              cyc_d   = cyc_q + 3'd1;
              state_d = StScanHead;
            end else begin
              cyc_d = CycFirst;
              unique case (seq_q)
                SeqRecover: begin
                  // The operation's own cycles follow the owed reset.
                  seq_d   = first_seq(op_q, bypass_mode_q);
                  state_d = first_state(op_q, bypass_mode_q);
                end
                SeqEnter: begin
                  state_d = StWordStart;
                end
                SeqErase: begin
                  role_d  = RolePollAddr;
                  state_d = StScanHead;
                end
                SeqWord, SeqBypassWord: begin
                  if (rt_i.poll_en) begin
                    role_d  = RolePollAddr;
                    state_d = StScanHead;
                  end else if (op_q == OpProgramBlock) begin
                    word_addr_d = word_addr_inc_q;
                    state_d = StWordStart;
                  end else begin
                    state_d = StDrain;
                  end
                end
                default: begin  // SeqBusWrite, SeqExit
                  state_d = StDrain;
                end
              endcase
            end
          end
          RolePollAddr: begin
            role_d  = RolePollStatus;
            state_d = StScanHead;
          end
          RolePollStatus, RolePollDq5, RolePollVerify: begin
            state_d = StPollWait;
          end
          default: begin
            state_d = StDrain;
          end
        endcase
      end

      StPollWait: begin
        if (dec_valid_q) begin
          unique case (dec_q)
            DecStatus: begin
              role_d  = RolePollStatus;
              state_d = StScanHead;
            end
            DecDq5: begin
              role_d  = RolePollDq5;
              state_d = StScanHead;
            end
            DecVerify: begin
              role_d  = RolePollVerify;
              state_d = StScanHead;
            end
            default: begin  // DecWordOk
              if (op_q == OpProgramBlock) begin
                word_addr_d = word_addr_inc_q;
                state_d = StWordStart;
              end else begin
                state_d = StDrain;
              end
            end
          endcase
        end
      end

      StWordStart: begin
        if (abort_held_q) begin
          // The data strobe of the word before is still to end: the ABORT takes effect there.
        end else if ((words_left_q == '0) && bypass_mode_q) begin
          // Every word programmed: leave the bypass.
          seq_d   = SeqExit;
          cyc_d   = CycFirst;
          role_d  = RoleBusWrite;
          state_d = StScanHead;
        end else if (words_left_q == '0) begin
          state_d = StDrain;
        end else if (fifo_valid_i) begin
          fifo_pop_o  = 1'b1;
          word_data_d = 32'(fifo_data_i);
          if ((words_left_q == 16'd1) && odd_count_q) begin
            word_data_d = {16'h0000, OddFill, fifo_data_i[7:0]};
          end
          words_left_d = words_left_q - 16'd1;
          seq_d = bypass_mode_q ? SeqBypassWord : SeqWord;
          cyc_d = CycFirst;
          role_d = RoleBusWrite;
          state_d = StScanHead;
        end
      end

      StDrain: begin
        if ((inflight_q == '0) && !pvalid_q && !chk_pending_q && driver_idle_i) begin
          done_d  = 1'b1;
          state_d = StIdle;
        end
      end

      StFlush: begin
        if (driver_idle_i) begin
          state_d = StLandStart;
        end
      end

      StLandStart: begin
        if (land_done_i) begin
          done_d  = 1'b1;
          state_d = StIdle;
        end else if (land_active_i) begin
          state_d = StLandWait;
        end else if (driver_idle_i) begin
          land_start_d = 1'b1;
          state_d = StLandWait;
        end
      end

      StLandWait: begin
        if (land_done_i) begin
          done_d  = 1'b1;
          state_d = StIdle;
        end
      end

      default: begin
      end
    endcase

    // Faults and ABORT stop an operation at once, but for an ABORT inside a word's program
    // command, which stops it when the word's data strobe ends: drop the staged primitive, flush
    // the driver (it lets a strobe complete and drops the next word's primitive, not yet begun).
    if (running) begin
      if (guard_trip_i || chk_fault) begin
        fault_in_op = 1'b1;
        fault_d = 1'b1;
        fault_cause_d = '0;
        if (guard_trip_i) begin
          fault_cause_d[FaultScanLen] = 1'b1;
        end else begin
          fault_cause_d = chk_cause;
        end
        fault_op_d  = op_q;
        fault_pos_d = pos_now;
        fault_tck_d = op_tck_now;
        faulted_d   = 1'b1;
      end else if (abort_stop) begin
        op_d = OpAbort;
      end
      if (fault_in_op || abort_stop) begin
        abort_held_d = 1'b0;
        pvalid_d = 1'b0;
        fifo_pop_o = 1'b0;
        word_data_d = word_data_q;
        words_left_d = words_left_q;
        fifo_flush_d = (op_q == OpProgramBlock);
        done_d = 1'b0;
        state_d = StFlush;
      end
    end else begin
      abort_held_d = 1'b0;
      if ((state_q inside {StFlush, StLandStart, StLandWait}) && guard_trip_i && !faulted_q) begin
        // Landing traffic tripped the guard during ABORT or TAP_RESET: record it once.
        fault_d = 1'b1;
        fault_cause_d = '0;
        fault_cause_d[FaultScanLen] = 1'b1;
        fault_op_d = op_q;
        fault_pos_d = fol_i.dr_count;
        fault_tck_d = op_tck_now;
        faulted_d = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      role_q <= RoleIrOperand;
      after_pre_q <= StIdle;
      op_q <= OpNone;
      seq_q <= SeqBusWrite;
      cyc_q <= CycFirst;
      bypass_mode_q <= 1'b0;
      word_addr_q <= '0;
      word_data_q <= '0;
      words_left_q <= '0;
      odd_count_q <= 1'b0;
      faulted_q <= 1'b0;
      abort_held_q <= 1'b0;
      prim_q <= '0;
      ptag_q <= '0;
      pvalid_q <= 1'b0;
      dp_ctrl_q <= '0;
      flush_q <= 1'b0;
      land_start_q <= 1'b0;
      fifo_flush_q <= 1'b0;
      done_q <= 1'b0;
      stalled_q <= 1'b0;
      fault_q <= 1'b0;
      fault_cause_q <= '0;
      fault_op_q <= OpNone;
      fault_pos_q <= '0;
      fault_tck_q <= '0;
    end else begin
      state_q <= state_d;
      role_q <= role_d;
      after_pre_q <= after_pre_d;
      op_q <= op_d;
      seq_q <= seq_d;
      cyc_q <= cyc_d;
      bypass_mode_q <= bypass_mode_d;
      word_addr_q <= word_addr_d;
      word_data_q <= word_data_d;
      words_left_q <= words_left_d;
      odd_count_q <= odd_count_d;
      faulted_q <= faulted_d;
      abort_held_q <= abort_held_d;
      prim_q <= prim_d;
      ptag_q <= ptag_d;
      pvalid_q <= pvalid_d;
      dp_ctrl_q <= dp_ctrl_d;
      flush_q <= (state_d == StFlush);
      land_start_q <= land_start_d;
      fifo_flush_q <= fifo_flush_d;
      done_q <= done_d;
      stalled_q <= (state_q == StWordStart) && (words_left_q != '0) && !fifo_valid_i &&
          !abort_held_q;
      fault_q <= fault_d;
      fault_cause_q <= fault_cause_d;
      fault_op_q <= fault_op_d;
      fault_pos_q <= fault_pos_d;
      fault_tck_q <= fault_tck_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Counters: edges and cycles attributed to the driver's active primitive by its tag.
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q <= '0;
      op_tck_q <= '0;
      word_tck_acc_q <= '0;
      poll_acc_q <= '0;
      pclk_acc_q <= '0;
      pclk_run_q <= 1'b0;
      cnt_word_tck_q <= '0;
      cnt_word_pclk_q <= '0;
      cnt_poll_tck_q <= '0;
      cnt_words_q <= '0;
      cnt_erase_poll_q <= '0;
    end else begin
      if (op_start || pos_clear) begin
        pos_q <= '0;
      end else if (rise_seen && head.is_shift) begin
        pos_q <= pos_q + OneEdge;
      end

      if (op_start) begin
        op_tck_q <= '0;
      end else if (rise_seen) begin
        op_tck_q <= op_tck_q + 32'd1;
      end

      // Edges of the word's bus writes; published at its data strobe's end, unless an ABORT
      // takes effect there (a word completed that way counts in no counter).
      if (op_start || strobe_end_seen) begin
        word_tck_acc_q <= '0;
      end else if (rise_seen && (head.phase == PhaseWordBus)) begin
        word_tck_acc_q <= word_tck_acc_q + 32'd1;
      end
      if (strobe_end_seen && !abort_at_strobe) begin
        cnt_word_tck_q <= word_tck_acc_q;
      end

      // PCLK cycles from the word's first rise to its data strobe_end: the time between the two
      // pulses (the specification's 33 324 cycles at the defaults, 16 644 in unlock bypass).
      if (op_start) begin
        pclk_run_q <= 1'b0;
      end else if (strobe_end_seen && pclk_run_q) begin
        pclk_run_q <= 1'b0;
        if (!abort_at_strobe) begin
          cnt_word_pclk_q <= pclk_acc_q;
        end
      end else if (rise_seen && head.word_first && !pclk_run_q) begin
        pclk_run_q <= 1'b1;
        pclk_acc_q <= 32'd1;
      end else if (pclk_run_q) begin
        pclk_acc_q <= pclk_acc_q + 32'd1;
      end

      // Polling edges (verify read included); published when the word is complete, or into the
      // erase counter when the erase is complete (an erase that faults leaves it at 0).
      if (op_start || word_end_seen) begin
        poll_acc_q <= '0;
      end else if (rise_seen && (head.phase == PhasePoll)) begin
        poll_acc_q <= poll_acc_q + 32'd1;
      end
      if (word_end_seen && program_op && !abort_at_strobe) begin
        cnt_poll_tck_q <= poll_acc_q + 32'((rise_seen && (head.phase == PhasePoll)));
      end
      if (op_start && (cmd_i.op inside {OpSectorErase, OpChipErase})) begin
        cnt_erase_poll_q <= '0;
      end else if (word_end_seen && erase_op) begin
        cnt_erase_poll_q <= poll_acc_q + 32'((rise_seen && (head.phase == PhasePoll)));
      end

      if (op_start && (cmd_i.op inside {OpProgramWord, OpProgramBlock})) begin
        cnt_words_q <= '0;
      end else if (word_end_seen && program_op && !abort_at_strobe) begin
        // Without polling the word ends with its data strobe, which a zero STROBE_HOLD makes
        // the cycle of strobe_end: an ABORT taking effect there keeps it out of the count.
        cnt_words_q <= cnt_words_q + 32'd1;
      end
    end
  end

  // Derived operands.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain_len_q <= '0;
      ir_total_q <= '0;
      dev_expected_q <= '0;
      ir_fill_edges_q <= '0;
      dev_fill_edges_q <= '0;
      idcode_mask_q <= '0;
      poll_bound_q <= '0;
      poll_limit_q <= '0;
      poll_expired_q <= 1'b0;
      unlock1_addr_q <= '0;
      unlock2_addr_q <= '0;
      unlock3_addr_q <= '0;
      word_addr_inc_q <= '0;
      bus_addr_next_q <= '0;
      bus_data_next_q <= '0;
    end else begin
      chain_len_q <= rt_i.dr_pre + BsrLen + rt_i.dr_post;
      ir_total_q <= PosW'(rt_i.ir_pre) + PosW'(rt_i.ir_len) + PosW'(rt_i.ir_post);
      dev_expected_q <= rt_i.dr_pre + rt_i.dr_post + OneEdge;
      ir_fill_edges_q <= PosW'(rt_i.ir_pre) + PosW'(rt_i.ir_len) + PosW'(rt_i.ir_post) + OneEdge;
      dev_fill_edges_q <= rt_i.dr_pre + rt_i.dr_post + DevFillExtra;
      for (int unsigned dev = 0; dev < IdcodeDepthMax; dev++) begin
        idcode_mask_q[dev] <= (PosW'(dev) < dev_expected_q) && (dev < IdcodeDepth);
      end
      // The bound follows op_q by two cycles; the first status check comes hundreds of edges
      // after the operation starts.
      poll_bound_q <= erase_op ? rt_i.erase_poll_max : rt_i.poll_max;
      poll_limit_q <= (poll_bound_q > PollTailEdges) ? (poll_bound_q - PollTailEdges) : '0;
      poll_expired_q <= (poll_acc_q >= poll_limit_q);
      // Address sums one stage ahead of the table's select; the word's next address one cycle
      // ahead of the increment (words are hundreds of edges apart).
      unlock1_addr_q <= rt_i.flash_base + rt_i.unlock_addr1;
      unlock2_addr_q <= rt_i.flash_base + rt_i.unlock_addr2;
      unlock3_addr_q <= rt_i.flash_base + rt_i.unlock_addr3;
      word_addr_inc_q <= word_addr_q + 32'd1;
      // Operands of the next bus write from the command table (a read scan takes the word's
      // address); staged at least two cycles after seq_q and cyc_q change.
      if (role_q == RoleBusWrite) begin
        unique case (cycle.addr)
          AddrUnlock1: bus_addr_next_q <= unlock1_addr_q;
          AddrUnlock2: bus_addr_next_q <= unlock2_addr_q;
          AddrUnlock3: bus_addr_next_q <= unlock3_addr_q;
          AddrBase: bus_addr_next_q <= rt_i.flash_base;
          default: bus_addr_next_q <= word_addr_q;
        endcase
      end else begin
        bus_addr_next_q <= word_addr_q;
      end
      unique case (cycle.data)
        DataCmd1: bus_data_next_q <= 32'(rt_i.unlock_cmd1);
        DataCmd2: bus_data_next_q <= 32'(rt_i.unlock_cmd2);
        DataCmd3: bus_data_next_q <= 32'(rt_i.unlock_cmd3);
        DataEraseSetup: bus_data_next_q <= 32'(rt_i.erase_setup);
        DataEraseSector: bus_data_next_q <= 32'(rt_i.erase_sector);
        DataEraseChip: bus_data_next_q <= 32'(rt_i.erase_chip);
        DataBypassEnter: bus_data_next_q <= 32'(rt_i.bypass_enter);
        DataBypassReset1: bus_data_next_q <= 32'(rt_i.bypass_reset1);
        DataBypassReset2: bus_data_next_q <= 32'(rt_i.bypass_reset2);
        default: bus_data_next_q <= word_data_q;
      endcase
    end
  end

  // The bypass reset is owed from the first primitive of the entry until the second reset
  // write's strobe has ended; a fault or ABORT in between leaves it owed (section 6.3).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bypass_owed_q <= 1'b0;
    end else if (transfer && ptag_q.bypass_set) begin
      bypass_owed_q <= 1'b1;
    end else if (running && prim_rsp_i.strobe_end && (inflight_q != '0) && head.bypass_clear) begin
      bypass_owed_q <= 1'b0;
    end
  end

  // The ABORT window of a word's program command: opened when the CMD3 write's first primitive
  // is handed to the driver, closed when the word's data strobe ends. A CMD3 head queued behind
  // that strobe (unlock bypass without polling) keeps it open for the next word.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_window_q <= 1'b0;
    end else if (!running) begin
      word_window_q <= 1'b0;
    end else if (strobe_end_seen) begin
      word_window_q <= (transfer && ptag_q.cmd_first) ||
          ((inflight_q == 2'(InflightMax)) && tags_q[1].cmd_first);
    end else if (transfer && ptag_q.cmd_first) begin
      word_window_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Outputs.
  // ---------------------------------------------------------------------------------------------
  assign prim_o = prim_q;
  assign prim_valid_o = pvalid_q;
  assign flush_o = flush_q;
  assign dp_ctrl_o = dp_ctrl_q;
  assign land_start_o = land_start_q;
  assign fifo_flush_o = fifo_flush_q;

  always_comb begin
    status_o = '0;
    status_o.busy = (state_q != StIdle);
    status_o.op = op_q;
    status_o.stalled = stalled_q;
    status_o.done = done_q;
    status_o.fault = fault_q;
    status_o.fault_cause = fault_cause_q;
    status_o.fault_op = fault_op_q;
    status_o.fault_pos = fault_pos_q;
    status_o.fault_tck = fault_tck_q;
    status_o.read_data = read_data_q;
    status_o.meas_ir_len = meas_ir_q;
    status_o.meas_devices = meas_dev_q;
    status_o.cnt_word_tck = cnt_word_tck_q;
    status_o.cnt_word_pclk = cnt_word_pclk_q;
    status_o.cnt_poll_tck = cnt_poll_tck_q;
    status_o.cnt_words = cnt_words_q;
    status_o.cnt_erase_poll_tck = cnt_erase_poll_q;
    status_o.bypass_pending = bypass_owed_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions.
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !rst_ni;

  // Valid/ready: an offered primitive stays offered and unchanged until taken (a flush drops it).
  assert property (@(posedge clk_i) disable iff (in_reset)
      (prim_valid_o && !prim_ready_i) |=> ((prim_valid_o && $stable(
      prim_o
  )) || flush_o))
  else $error("fulcrum_engine: primitive withdrawn or changed before ready");
  // No primitive is offered while the landing owns the pins.
  assert property (@(posedge clk_i) disable iff (in_reset) !(prim_valid_o && land_active_i))
  else $error("fulcrum_engine: primitive offered while the landing is active");
  // The driver never holds more than its active and held primitives.
  assert property (@(posedge clk_i) disable iff (in_reset)
      transfer |-> ((inflight_q < 2'(InflightMax)) || pop))
  else $error("fulcrum_engine: more primitives in flight than the driver holds");
  // A normal end leaves the TAP parked: Run-Test/Idle, or Test-Logic-Reset after TAP_RESET.
  assert property (@(posedge clk_i) disable iff (in_reset)
      ((state_q == StDrain) && done_d) |-> (fol_i.synced && (fol_i.state == TapIdle)))
  else $error("fulcrum_engine: operation ended without the TAP in Run-Test/Idle");
  assert property (@(posedge clk_i) disable iff (in_reset)
      ((op_q == OpTapReset) && !faulted_q && (state_q inside {StLandStart, StLandWait}) && done_d)
      |-> (fol_i.synced && (fol_i.state == TapReset)))
  else $error("fulcrum_engine: TAP_RESET ended without the TAP in Test-Logic-Reset");
  // The landing starts only with the driver idle, and only from the engine's landing state.
  assert property (@(posedge clk_i) disable iff (in_reset) land_start_o |-> driver_idle_i)
  else $error("fulcrum_engine: landing started while the driver is busy");
  assert property (@(posedge clk_i) disable iff (in_reset) land_start_o |-> (state_q == StLandWait))
  else $error("fulcrum_engine: landing started outside the landing sequence");
  // One command at a time: while busy only ABORT reaches the engine.
  assert property (@(posedge clk_i) disable iff (in_reset)
      cmd_i.valid |-> (!status_o.busy || (cmd_i.op == OpAbort)))
  else $error("fulcrum_engine: command while busy");
  // Busy ends with done; fault pulses at most once per busy period and never after done.
  assert property (@(posedge clk_i) disable iff (in_reset)
      (status_o.busy && (state_d == StIdle)) |-> done_d)
  else $error("fulcrum_engine: busy ended without done");
  assert property (@(posedge clk_i) disable iff (in_reset)
      (fault_d && (state_q != StIdle)) |-> !faulted_q)
  else $error("fulcrum_engine: second fault pulse in one operation");
  assert property (@(posedge clk_i) disable iff (in_reset) status_o.fault |-> $onehot(
      status_o.fault_cause
  ))
  else $error("fulcrum_engine: fault cause not one-hot");
  // Flush only while stopping; the driver is idle whenever the engine is not running.
  assert property (@(posedge clk_i) disable iff (in_reset) flush_o |-> (state_q == StFlush))
  else $error("fulcrum_engine: flush outside the stop sequence");
  assert property (@(posedge clk_i) disable iff (in_reset)
      (state_q inside {StIdle, StLandWait}) |-> (!prim_valid_o && (inflight_q == '0)))
  else $error("fulcrum_engine: primitive in flight outside an operation");
  // A stalled block program has nothing queued; a FIFO pop only takes a present word.
  assert property (@(posedge clk_i) disable iff (in_reset) stalled_q |-> !prim_valid_o)
  else $error("fulcrum_engine: primitive queued while stalled");
  assert property (@(posedge clk_i) disable iff (in_reset) fifo_pop_o |-> fifo_valid_i)
  else $error("fulcrum_engine: FIFO pop without a word");
  // Result checks never overlap; driver responses come only for primitives in flight.
  assert property (@(posedge clk_i) disable iff (in_reset) chk_start |-> (!chk_pending_q || chk_fire))
  else $error("fulcrum_engine: result check started while one is pending");
  assert property (@(posedge clk_i) disable iff (in_reset)
      (running && prim_rsp_i.done) |-> (inflight_q != '0))
  else $error("fulcrum_engine: driver done with nothing in flight");
  // Every bus write of a running operation is a row of the command table.
  assert property (@(posedge clk_i) disable iff (in_reset)
      ((state_q inside {StScanHead, StScanShift, StScanTail, StStrobe}) && (role_q == RoleBusWrite))
      |-> cycle.valid)
  else $error("fulcrum_engine: bus write outside the command table");
  // Only a bypass block enters the bypass, and only a flash operation sends the owed reset. In
  // the first cycle of a stop the driver's primitives still count as in flight (the flush drops
  // them) while an ABORT has already made the operation ABORT.
  assert property (@(posedge clk_i) disable iff (in_reset)
      ((inflight_q != '0) && head.bypass_set) |-> (bypass_mode_q && ((op_q == OpProgramBlock) ||
      (!running && (op_q == OpAbort)))))
  else $error("fulcrum_engine: bypass entry outside a bypass block");
  assert property (@(posedge clk_i) disable iff (in_reset)
      (running && (role_q == RoleBusWrite) && (seq_q == SeqRecover)) |-> (program_op || erase_op))
  else $error("fulcrum_engine: bypass reset sent by an operation that owes none");
  // A bypass block that ends without a fault or ABORT leaves no reset owed.
  assert property (@(posedge clk_i) disable iff (in_reset)
      ((state_q == StDrain) && done_d && bypass_mode_q) |-> !bypass_owed_q)
  else $error("fulcrum_engine: bypass block ended with the bypass reset owed");
  // The word command is not split by ABORT. A word's program command has begun with the first
  // rising edge of its CMD3 write and ends when its data strobe does; no landing starts in
  // between (a fault, which cannot arise there, lands at once and is not covered).
  logic word_cmd_begun_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_cmd_begun_q <= 1'b0;
    end else if (op_start) begin
      word_cmd_begun_q <= 1'b0;
    end else if (prim_rsp_i.strobe_end && (inflight_q != '0) && head.strobe_last) begin
      word_cmd_begun_q <= 1'b0;
    end else if (prim_rsp_i.rise && (inflight_q != '0) && head.cmd_first) begin
      word_cmd_begun_q <= 1'b1;
    end
  end
  assert property (@(posedge clk_i) disable iff (in_reset)
      land_start_o |-> (!word_cmd_begun_q || faulted_q))
  else $error("fulcrum_engine: landing started inside a word's program command");
  // Inside the window an ABORT stops the operation only where a data strobe ends.
  assert property (@(posedge clk_i) disable iff (in_reset)
      (running && (state_d == StFlush) && !fault_in_op && word_window) |-> strobe_end_seen)
  else $error("fulcrum_engine: ABORT cut a word's program command");
  // While an ABORT is held only the word's own bus writes go out: no polling, no next word. The
  // one primitive queued behind the word's data strobe (the next word's first, or the polling's
  // first when it was staged before the ABORT came) may still be handed over while that strobe
  // runs: the flush at the strobe's end drops it before its first rising edge.
  logic strobe_queued_last;  // the primitive handed over last is a word's data strobe
  assign strobe_queued_last = (inflight_q == 2'(InflightMax)) ? tags_q[1].strobe_last :
      ((inflight_q != '0) && tags_q[0].strobe_last);
  assert property (@(posedge clk_i) disable iff (in_reset)
      (abort_held_q && transfer) |-> (((ptag_q.phase == PhaseWordBus) && !ptag_q.word_first) ||
      strobe_queued_last))
  else $error("fulcrum_engine: primitive beyond the word handed over with an ABORT held");
  assert property (@(posedge clk_i) disable iff (in_reset) abort_held_q |-> !fifo_pop_o)
  else $error("fulcrum_engine: FIFO pop with an ABORT held");
  // A held ABORT belongs to a running program operation.
  assert property (@(posedge clk_i) disable iff (in_reset) abort_held_q |-> (running && program_op))
  else $error("fulcrum_engine: ABORT held outside a program operation");
  // The erase timeout is raised only by an erase, the data-polling timeout never by one.
  assert property (@(posedge clk_i) disable iff (in_reset)
      (chk_fault && (chk_cause[FaultErasePollTimeout] || chk_cause[FaultPollTimeout]))
      |-> (erase_op == chk_cause[FaultErasePollTimeout]))
  else $error("fulcrum_engine: polling timeout cause does not match the operation");
`endif

endmodule
