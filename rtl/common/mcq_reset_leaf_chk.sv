// Assertions for mcq_reset_leaf
module mcq_reset_leaf_chk
  import mcq_pkg::*;
(
    input logic clk,
    input logic rst_in_n,
    input logic rst_out_n
);

  // Cycles since simulation start, so that $past reaches real samples. The
  // counter is not part of the design, so it may start from an initial value.
  logic [3:0] cycles_seen;

  initial cycles_seen = '0;

  always @(posedge clk) begin
    if (cycles_seen != '1) begin
      cycles_seen <= cycles_seen + 1'b1;
    end
  end

  output_follows_input :
  assert property (@(posedge clk) (32'(cycles_seen) >= RESET_DIST_STAGES) |-> (rst_out_n == $past(
      rst_in_n, RESET_DIST_STAGES
  )))
  else $error("mcq_reset_leaf: output differs from input %0d cycles earlier", RESET_DIST_STAGES);

endmodule
