// Checker attachment for mcq_crossbar
bind mcq_crossbar mcq_crossbar_chk u_crossbar_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .issue_valid (issue.valid),
    .issue_plane (issue.plane),
    .by_output   (issue.by_output),
    .readout_beat(readout_beat),
    .out_beat    (out_beat)
);
