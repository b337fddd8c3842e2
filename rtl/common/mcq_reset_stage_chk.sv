// Assertions for a reset register chain (synchronizer or unit reset register)
module mcq_reset_stage_chk #(
    parameter int unsigned STAGES = 1
) (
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
  assert property (@(posedge clk) (32'(cycles_seen) >= STAGES) |-> (rst_out_n == $past(
      rst_in_n, STAGES
  )))
  else $error("%m: output differs from input %0d cycles earlier", STAGES);

endmodule
