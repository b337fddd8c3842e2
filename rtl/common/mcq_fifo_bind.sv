bind mcq_fifo mcq_fifo_chk #(
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .empty(empty),
    .full (full),
    .count(count)
);
