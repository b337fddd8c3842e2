// Assertions for mcq_csr_port_state
module mcq_csr_port_state_chk
  import mcq_pkg::*;
(
    input logic                clk,
    input logic                long_register_reset,
    input logic [UP_MIN_W-1:0] down_cycles
);

  // The low-time count has no reset, so it is checked from the first long
  // register reset on. The flag is not part of the design and may start from
  // an initial value.
  logic long_reset_seen;

  initial long_reset_seen = 1'b0;

  always @(posedge clk) begin
    if (long_register_reset === 1'b1) begin
      long_reset_seen <= 1'b1;
    end
  end

  count_known_after_long_reset :
  assert property (@(posedge clk) long_reset_seen |-> !$isunknown(down_cycles))
  else $error("mcq_csr_port_state: low-time count unknown after a long register reset");

endmodule
