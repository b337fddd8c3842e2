bind mcq_ram_1p mcq_ram_1p_chk #(
    .DEPTH(DEPTH)
) u_ram_1p_chk (
    .clk (clk),
    .en  (en),
    .addr(addr)
);
