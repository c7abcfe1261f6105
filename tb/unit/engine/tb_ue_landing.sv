// tb_ue_landing: landing model for the engine unit test. Accepts a start pulse (ignored while
// active), and after PRESETn starts by itself when ResyncEn; waits for the driver to be idle and a
// random delay, then makes five TMS-high edges with TDI 1 on the tick grid (first tick a fall
// tick), one more fall tick, and pulses done.
module tb_ue_landing
  import fulcrum_pkg::*;
#(
    parameter bit ResyncEn = 1'b1
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     tick_i,
    input  logic     start_i,
    input  logic     driver_idle_i,
    input  logic     driver_drive_i,
    output pin_req_t req_o,
    output logic     drive_o,
    output logic     active_o,
    output logic     done_o
);

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned HighEdges = 5;
  localparam int unsigned DelayMin = 40;
  localparam int unsigned DelaySpan = 260;

  typedef enum int {
    LandIdle,
    LandWaitDriver,
    LandDelay,
    LandFall,
    LandRise,
    LandLastFall,
    LandDone
  } land_state_e;

  land_state_e state;
  int unsigned delay_left;
  int unsigned edges_made;

  // Counters read by the test.
  int unsigned starts_taken;
  int unsigned starts_ignored;
  int unsigned driver_conflicts;
  int unsigned resyncs;

  initial begin
    resyncs = 0;
    starts_taken = 0;
    starts_ignored = 0;
    driver_conflicts = 0;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state <= ResyncEn ? LandWaitDriver : LandIdle;
      if (ResyncEn) resyncs <= resyncs + 1;
      delay_left <= 0;
      edges_made <= 0;
      req_o <= PinsReset;
      drive_o <= 1'b0;
      done_o <= 1'b0;
    end else begin
      done_o <= 1'b0;
      if (start_i && state != LandIdle) starts_ignored <= starts_ignored + 1;
      unique case (state)
        LandIdle: begin
          if (start_i) begin
            starts_taken <= starts_taken + 1;
            state <= LandWaitDriver;
          end
        end
        LandWaitDriver: begin
          if (driver_idle_i) begin
            delay_left <= DelayMin + ($urandom % DelaySpan);
            state <= LandDelay;
          end
        end
        LandDelay: begin
          if (delay_left != 0) delay_left <= delay_left - 1;
          else state <= LandFall;
        end
        LandFall: begin
          if (tick_i) begin
            req_o   <= '{tck: 1'b0, tms: 1'b1, tdi: 1'b1, oe: 1'b1, we_n: 1'b1};
            drive_o <= 1'b1;
            state   <= LandRise;
          end
        end
        LandRise: begin
          if (tick_i) begin
            req_o.tck <= 1'b1;
            edges_made <= edges_made + 1;
            state <= (edges_made + 1 == HighEdges) ? LandLastFall : LandFall;
          end
        end
        LandLastFall: begin
          if (tick_i) begin
            req_o.tck <= 1'b0;
            state <= LandDone;
          end
        end
        default: begin  // LandDone
          drive_o <= 1'b0;
          done_o <= 1'b1;
          edges_made <= 0;
          state <= LandIdle;
        end
      endcase
      if (drive_o && driver_drive_i) begin
        driver_conflicts <= driver_conflicts + 1;
        tb_util_pkg::check(1'b0,
                           "landing model: the engine's driver drives while the landing does");
      end
    end
  end

  // Active from the start pulse to the done pulse (the cycle after done it is low).
  assign active_o = (state != LandIdle) || done_o;

endmodule
