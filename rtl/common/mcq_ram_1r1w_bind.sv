bind mcq_ram_1r1w mcq_ram_1r1w_chk #(
    .DEPTH(DEPTH)
) u_ram_1r1w_chk (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);
