// tb_trace_recorder: pin trace at the target side of the board: {TMS, TDI, TDO} at every rising
// TCK edge and, for every WE# falling edge, the number of rising edges seen before it. The trace
// type lives in tb_trace_pkg (this file) so that tests can hold and compare traces.
package tb_trace_pkg;

  // One recorded trace. edges[k] = {tms, tdi, tdo} at rising edge k; we_pos[p] = rising edges
  // seen before WE# pulse p fell.
  typedef struct {
    logic [2:0]  edges[$];
    int unsigned we_pos[$];
  } trace_t;

  localparam int unsigned TraceTms = 2;
  localparam int unsigned TraceTdi = 1;
  localparam int unsigned TraceTdo = 0;

endpackage

module tb_trace_recorder (
    input logic tck_i,  // TCK level at the target (after the board pull-down)
    input logic tms_i,  // TMS level at the target
    input logic tdi_i,  // TDI level at the target
    input logic tdo_i,  // TDO from the chain
    input logic we_n_i  // flash WE#
);

  import tb_trace_pkg::*;

  bit     recording;
  trace_t current;

  initial begin
    recording = 1'b0;
    current.edges.delete();
    current.we_pos.delete();
  end

  // TMS and TDI are stable around a rising edge (the chain model checks that), and TDO changes
  // only on falling edges, so the levels seen at the edge are the ones the target samples.
  always @(posedge tck_i) begin
    if (recording) current.edges.push_back({tms_i, tdi_i, tdo_i});
  end

  always @(negedge we_n_i) begin
    if (recording) current.we_pos.push_back(current.edges.size());
  end

  // Clear the trace and start recording.
  task automatic start();
    current.edges.delete();
    current.we_pos.delete();
    recording = 1'b1;
  endtask

  task automatic stop();
    recording = 1'b0;
  endtask

  // A copy of the trace so far.
  task automatic get(output trace_t trace);
    trace = current;
  endtask

  // Rising edges recorded so far.
  function automatic int unsigned edge_count();
    return current.edges.size();
  endfunction

  function automatic string edge_text(logic [2:0] sample);
    return $sformatf("tms %b tdi %b tdo %b", sample[TraceTms], sample[TraceTdi], sample[TraceTdo]);
  endfunction

  // Compare two traces: equal edge counts, equal {TMS, TDI, TDO} at every edge, equal WE# pulse
  // positions. The first difference is reported with its edge index and field.
  function automatic void compare(input trace_t expected, input trace_t actual, input string what);
    int unsigned common_edges;
    int          first_diff;
    int          first_we_diff;
    string       message;
    common_edges = (expected.edges.size() < actual.edges.size()) ? expected.edges.size() :
        actual.edges.size();
    tb_util_pkg::check(expected.edges.size() == actual.edges.size(), $sformatf(
                       "%s: trace has %0d rising edges, expected %0d",
                       what,
                       actual.edges.size(),
                       expected.edges.size()
                       ));
    first_diff = -1;
    for (int unsigned k = 0; k < common_edges; k++) begin
      if (expected.edges[k] !== actual.edges[k]) begin
        first_diff = int'(k);
        break;
      end
    end
    message = "";
    if (first_diff >= 0) begin
      string fields;
      fields = "";
      if (expected.edges[first_diff][TraceTms] !== actual.edges[first_diff][TraceTms])
        fields = {fields, " TMS"};
      if (expected.edges[first_diff][TraceTdi] !== actual.edges[first_diff][TraceTdi])
        fields = {fields, " TDI"};
      if (expected.edges[first_diff][TraceTdo] !== actual.edges[first_diff][TraceTdo])
        fields = {fields, " TDO"};
      message = $sformatf(
          "%s: first difference at rising edge %0d (%s): %s, expected %s",
          what,
          first_diff,
          fields.substr(
              1, fields.len() - 1
          ),
          edge_text(
              actual.edges[first_diff]
          ),
          edge_text(
              expected.edges[first_diff]
          )
      );
    end
    tb_util_pkg::check(first_diff < 0, message);
    tb_util_pkg::check(
        expected.we_pos.size() == actual.we_pos.size(), $sformatf(
        "%s: %0d WE# pulses, expected %0d", what, actual.we_pos.size(), expected.we_pos.size()));
    first_we_diff = -1;
    for (int unsigned p = 0; p < expected.we_pos.size() && p < actual.we_pos.size(); p++) begin
      if (expected.we_pos[p] != actual.we_pos[p]) begin
        first_we_diff = int'(p);
        break;
      end
    end
    tb_util_pkg::check(first_we_diff < 0, (first_we_diff < 0) ? "" : $sformatf(
                       "%s: WE# pulse %0d after rising edge %0d, expected after %0d",
                       what,
                       first_we_diff,
                       actual.we_pos[first_we_diff],
                       expected.we_pos[first_we_diff]
                       ));
  endfunction

endmodule
