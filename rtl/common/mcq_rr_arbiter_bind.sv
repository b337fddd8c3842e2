bind mcq_rr_arbiter mcq_rr_arbiter_chk #(
    .N(N)
) u_rr_arbiter_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .req    (req),
    .advance(advance),
    .grant  (grant),
    .ptr    (ptr)
);
