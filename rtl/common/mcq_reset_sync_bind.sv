bind mcq_reset_sync mcq_reset_sync_chk u_reset_sync_chk (
    .clk      (clk),
    .rst_in_n (rst_in_n),
    .rst_out_n(rst_out_n)
);
