bind mcq_request_agg mcq_voq_cells_chk u_voq_cells_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .inc_valid     (inc_valid),
    .inc_voq       (inc_voq),
    .flush_ports   (flush_ports),
    .thaw_dest     (thaw_dest),
    .thaw_class    (thaw_class),
    .issue_valid   (issue.valid),
    .issue_by_input(issue.by_input)
);
