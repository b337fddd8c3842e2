// Flat-port wrapper of mcq_crossbar for unit synthesis and timing
module mcq_crossbar_syn
  import mcq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                       issue_valid,
    input logic                       issue_plane,
    input issue_out_t [NUM_PORTS-1:0] issue_by_output,
    input issue_in_t  [NUM_PORTS-1:0] issue_by_input,

    input  xbar_beat_t [NUM_PORTS-1:0][1:0] readout_beat,
    output xbar_beat_t [NUM_PORTS-1:0][1:0] xbar_beat
);

  mcq_issue_if issue ();
  mcq_beat_if readout[NUM_PORTS] ();
  mcq_beat_if xbar[NUM_PORTS] ();

  assign issue.valid     = issue_valid;
  assign issue.plane     = issue_plane;
  assign issue.by_output = issue_by_output;
  assign issue.by_input  = issue_by_input;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign readout[p].beat = readout_beat[p];
    assign xbar_beat[p]    = xbar[p].beat;
  end

  mcq_crossbar u_crossbar (
      .clk    (clk),
      .rst_n  (rst_n),
      .issue  (issue.sink),
      .readout(readout),
      .xbar   (xbar)
  );

endmodule
