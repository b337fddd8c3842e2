// Matching engine issue to input buffers, request aggregation, crossbar and output queues
interface mcq_issue_if;
  import mcq_pkg::*;

  // One issued matching, valid for one cycle on ISSUE_PHASE_A (plane 0) or
  // ISSUE_PHASE_B (plane 1)
  logic                        valid;
  logic                        plane;
  issue_out_t [NUM_PORTS-1:0]  by_output;
  issue_in_t [NUM_PORTS-1:0]   by_input;

  modport engine(output valid, output plane, output by_output, output by_input);
  modport sink(input valid, input plane, input by_output, input by_input);
endinterface
