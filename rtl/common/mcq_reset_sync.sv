// Reset synchronizer. Both the assertion and the release of rst_in_n pass
// through RESET_SYNC_STAGES flops, because every block behind it samples its
// reset synchronously. An assertion shorter than one clock period can be
// missed, so rst_in_n must be held low for at least one full cycle, and the
// logic behind it sees the reset RESET_SYNC_STAGES cycles later.
module mcq_reset_sync
  import mcq_pkg::*;
(
    input  logic clk,
    input  logic rst_in_n,
    output logic rst_out_n
);

  logic [RESET_SYNC_STAGES-1:0] stages;

  always_ff @(posedge clk) begin
    stages <= RESET_SYNC_STAGES'({stages, rst_in_n});
  end

  assign rst_out_n = stages[RESET_SYNC_STAGES-1];

endmodule
