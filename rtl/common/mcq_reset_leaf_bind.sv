bind mcq_reset_leaf mcq_reset_stage_chk #(
    .STAGES(mcq_pkg::RESET_DIST_STAGES)
) u_reset_leaf_chk (
    .clk      (clk),
    .rst_in_n (rst_in_n),
    .rst_out_n(rst_out_n)
);
