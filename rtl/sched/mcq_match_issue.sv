// Issue register of the matching engine. We turn the per-input unicast matches
// and per-output multicast claims of the finished slot into the by-output and
// by-input views, look up the class of every unicast pair in the snapshot, and
// register the result for one cycle. The pairs of the late-fill unicast step
// come last, as a matrix, and are merged into both views without a decode.
module mcq_match_issue
  import mcq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                      build,
    input logic                                      build_plane,
    input port_mask_t                                uc_valid,
    input port_t      [NUM_PORTS-1:0]                uc_dest,
    input port_mask_t                                step_in_set,
    input port_t      [NUM_PORTS-1:0]                step_in_dest,
    input logic       [NUM_PORTS-1:0][NUM_PORTS-1:0] step_pair,
    input port_mask_t                                mc_busy,
    input port_mask_t                                mc_claim,
    input port_t      [NUM_PORTS-1:0]                mc_src,
    input class_t     [NUM_PORTS-1:0]                mc_class,
    input class_t     [NUM_PORTS-1:0][NUM_PORTS-1:0] req_class,

    output logic                       issue_valid,
    output logic                       issue_plane,
    output issue_out_t [NUM_PORTS-1:0] by_output,
    output issue_in_t  [NUM_PORTS-1:0] by_input
);

  // Unicast matches as a matrix, [input][output]. The step takes only inputs
  // free in the slot state, so its pairs are merged with a plain OR, as the
  // engine checker asserts.
  logic       [NUM_PORTS-1:0][NUM_PORTS-1:0] matched;
  class_t     [NUM_PORTS-1:0]                uc_class;
  class_t     [NUM_PORTS-1:0]                step_class;
  class_t     [NUM_PORTS-1:0]                mc_in_class;
  issue_out_t [NUM_PORTS-1:0]                next_by_output;
  issue_in_t  [NUM_PORTS-1:0]                next_by_input;

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_input
    for (genvar j = 0; j < NUM_PORTS; j++) begin : g_pair
      assign matched[i][j] = (uc_valid[i] && (uc_dest[i] == port_t'(j))) || step_pair[i][j];
    end

    assign uc_class[i] = req_class[i][uc_dest[i]];

    always_comb begin
      step_class[i] = '0;
      for (int unsigned j = 0; j < NUM_PORTS; j++) begin
        step_class[i] = step_class[i] | ({CLASS_W{step_pair[i][j]}} & req_class[i][j]);
      end
    end

    // Class of the multicast cell this input serves
    always_comb begin
      mc_in_class[i] = '0;
      for (int unsigned j = 0; j < NUM_PORTS; j++) begin
        if (mc_claim[j] && (mc_src[j] == port_t'(i))) begin
          mc_in_class[i] = mc_in_class[i] | mc_class[j];
        end
      end
    end

    // A multicast input has no single destination, so dest is zero
    always_comb begin
      next_by_input[i] = '0;
      if (build && step_in_set[i]) begin
        next_by_input[i].valid  = 1'b1;
        next_by_input[i].dest   = step_in_dest[i];
        next_by_input[i].tclass = step_class[i];
      end else if (build && uc_valid[i]) begin
        next_by_input[i].valid  = 1'b1;
        next_by_input[i].dest   = uc_dest[i];
        next_by_input[i].tclass = uc_class[i];
      end else if (build && mc_busy[i]) begin
        next_by_input[i].valid  = 1'b1;
        next_by_input[i].tclass = mc_in_class[i];
        next_by_input[i].mcast  = 1'b1;
      end
    end
  end

  // Each output has at most one matched input, whose class is that of the pair
  for (genvar j = 0; j < NUM_PORTS; j++) begin : g_output
    port_t  src;
    class_t src_class;
    logic   taken;

    always_comb begin
      src       = '0;
      src_class = '0;
      taken     = 1'b0;
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        src       = src | ({PORT_W{matched[i][j]}} & port_t'(i));
        src_class = src_class | ({CLASS_W{matched[i][j]}} & req_class[i][j]);
        taken     = taken | matched[i][j];
      end
    end

    always_comb begin
      next_by_output[j] = '0;
      if (build && mc_claim[j]) begin
        next_by_output[j].valid  = 1'b1;
        next_by_output[j].src    = mc_src[j];
        next_by_output[j].tclass = mc_class[j];
        next_by_output[j].mcast  = 1'b1;
      end else if (build && taken) begin
        next_by_output[j].valid  = 1'b1;
        next_by_output[j].src    = src;
        next_by_output[j].tclass = src_class;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_valid <= 1'b0;
      issue_plane <= 1'b0;
      by_output   <= '0;
      by_input    <= '0;
    end else begin
      issue_valid <= build;
      issue_plane <= build && build_plane;
      by_output   <= next_by_output;
      by_input    <= next_by_input;
    end
  end

endmodule
