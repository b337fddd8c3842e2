bind mcq_reset_leaf mcq_reset_leaf_chk u_reset_leaf_chk (
    .clk      (clk),
    .rst_in_n (rst_in_n),
    .rst_out_n(rst_out_n)
);
