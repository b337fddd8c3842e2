// Equivalence harness of the late-fill unicast step and the issue build
// against the reference copy (mcq_ref_match_late and mcq_ref_match_issue).
// The reference reads the slot state of the issue build cycle, and the step
// reads the registers that the stage harness proves equal to it, which we
// write here as the same expressions of that state. The outputs are the
// step's writes to the slot state and the next issue register.
module mcq_match_step_equiv
  import mcq_pkg::*;
#(
    localparam int unsigned SOURCES = 3
) (
    input logic clk,
    input logic rst_n,

    input logic                                                     active,
    input logic                                                     build_plane,
    input port_t                                                    start,
    input logic       [NUM_PORTS-1:0][NUM_PORTS-1:0]                open_pair,
    input logic       [  SOURCES-1:0][NUM_PORTS-1:0][NUM_PORTS-1:0] source,
    input port_mask_t                                               uc_valid,
    input port_t      [NUM_PORTS-1:0]                               uc_dest,
    input port_mask_t                                               mc_busy,
    input port_mask_t                                               out_matched,
    input port_mask_t                                               mc_claim,
    input port_t      [NUM_PORTS-1:0]                               mc_src,
    input class_t     [NUM_PORTS-1:0]                               mc_class,
    input class_t     [NUM_PORTS-1:0][NUM_PORTS-1:0]                req_class
);

  // Reference: the step on the slot state, then the issue on the merged view
  port_mask_t                 ref_in_set;
  port_t      [NUM_PORTS-1:0] ref_in_dest;
  port_mask_t                 ref_out_set;
  port_mask_t                 ref_uc_valid;
  port_t      [NUM_PORTS-1:0] ref_uc_dest;

  mcq_ref_match_late #(
      .SOURCES(SOURCES)
  ) u_ref_late (
      .active   (active),
      .start    (start),
      .open_pair(open_pair),
      .source   (source),
      .in_free  (~(uc_valid | mc_busy)),
      .out_free (~out_matched),
      .in_set   (ref_in_set),
      .in_dest  (ref_in_dest),
      .out_set  (ref_out_set)
  );

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_build
    assign ref_uc_valid[i] = uc_valid[i] | ref_in_set[i];
    assign ref_uc_dest[i]  = ref_in_set[i] ? ref_in_dest[i] : uc_dest[i];
  end

  issue_out_t [NUM_PORTS-1:0] ref_by_output;
  issue_in_t  [NUM_PORTS-1:0] ref_by_input;
  logic                       ref_valid;
  logic                       ref_plane;

  mcq_ref_match_issue u_ref_issue (
      .clk        (clk),
      .rst_n      (rst_n),
      .build      (active),
      .build_plane(build_plane),
      .uc_valid   (ref_uc_valid),
      .uc_dest    (ref_uc_dest),
      .mc_busy    (mc_busy),
      .mc_claim   (mc_claim),
      .mc_src     (mc_src),
      .mc_class   (mc_class),
      .req_class  (req_class),
      .issue_valid(ref_valid),
      .issue_plane(ref_plane),
      .by_output  (ref_by_output),
      .by_input   (ref_by_input)
  );

  // Present form, with the registered inputs written as what they hold
  port_mask_t                                start_mask;
  port_mask_t                                in_set;
  port_t      [NUM_PORTS-1:0]                in_dest;
  port_mask_t                                out_set;
  logic       [NUM_PORTS-1:0][NUM_PORTS-1:0] pair;

  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_start
    assign start_mask[j] = j >= 32'(start);
  end

  mcq_match_late #(
      .SOURCES(SOURCES)
  ) u_late (
      .start_mask(start_mask),
      .open_pair (open_pair),
      .source    (source),
      .in_free   (active ? ~(uc_valid | mc_busy) : '0),
      .out_free  (active ? ~out_matched : '0),
      .in_set    (in_set),
      .in_dest   (in_dest),
      .out_set   (out_set),
      .pair      (pair)
  );

  issue_out_t [NUM_PORTS-1:0] by_output;
  issue_in_t  [NUM_PORTS-1:0] by_input;
  logic                       valid;
  logic                       plane;

  mcq_match_issue u_issue (
      .clk         (clk),
      .rst_n       (rst_n),
      .build       (active),
      .build_plane (build_plane),
      .uc_valid    (uc_valid),
      .uc_dest     (uc_dest),
      .step_in_set (in_set),
      .step_in_dest(in_dest),
      .step_pair   (pair),
      .mc_busy     (mc_busy),
      .mc_claim    (mc_claim),
      .mc_src      (mc_src),
      .mc_class    (mc_class),
      .req_class   (req_class),
      .issue_valid (valid),
      .issue_plane (plane),
      .by_output   (by_output),
      .by_input    (by_input)
  );

  always_comb begin
    step_same : assert (in_set == ref_in_set && in_dest == ref_in_dest && out_set == ref_out_set);
    issue_same :
    assert (u_issue.next_by_output == u_ref_issue.next_by_output &&
            u_issue.next_by_input == u_ref_issue.next_by_input);
  end

endmodule
