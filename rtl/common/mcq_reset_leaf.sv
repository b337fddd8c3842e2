// Reset register beside one unit. Every unit instance has its own copy, so
// the long wire from the synchronizer is a whole-cycle path at the top and
// the unit's reset pin is driven from a flop placed next to it.
module mcq_reset_leaf
  import mcq_pkg::*;
(
    input  logic clk,
    input  logic rst_in_n,
    output logic rst_out_n
);

  logic [RESET_DIST_STAGES-1:0] stages;

  // The copies have the same input, and synthesis would merge them into one
  // flop that drives every unit again. The keep attribute prevents that.
  (* keep *)
  always_ff @(posedge clk) begin
    stages <= RESET_DIST_STAGES'({stages, rst_in_n});
  end

  assign rst_out_n = stages[RESET_DIST_STAGES-1];

endmodule
