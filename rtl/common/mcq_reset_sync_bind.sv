bind mcq_reset_sync mcq_reset_stage_chk #(
    .STAGES(mcq_pkg::RESET_SYNC_STAGES)
) u_reset_sync_chk (
    .clk      (clk),
    .rst_in_n (rst_in_n),
    .rst_out_n(rst_out_n)
);
