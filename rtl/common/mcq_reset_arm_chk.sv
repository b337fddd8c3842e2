// Arming of a checker's assertions after its reset
module mcq_reset_arm_chk #(
    // Armed from the first reset cycle on, rather than once the reset is over
    parameter bit DURING_RESET = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    output logic armed
);

  // Checker only, never synthesized, so these flags may start from initial
  // values. Behind the synchronizer and a unit's reset register the reset is
  // random at the first edge and may differ between units, so it counts from
  // the second edge on.
  logic started;
  logic reset_seen;

  initial started = 1'b0;
  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
    if (started && !rst_n) reset_seen <= 1'b1;
  end

  assign armed = reset_seen && (DURING_RESET || rst_n);

endmodule
