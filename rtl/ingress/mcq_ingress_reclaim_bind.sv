// Checker attachment for the quarantine of every mcq_ingress_buffer
bind mcq_ingress_buffer mcq_ingress_reclaim_chk u_ingress_reclaim_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .port_id      (port_id),
    .quarantined  (quarantined),
    .release_valid(release_valid),
    .release_queue(release_queue),
    .walk_read    (u_reclaim.state == u_reclaim.WALK_READ),
    .walk_check   (u_reclaim.state == u_reclaim.WALK_CHECK),
    .walk_busy    (u_reclaim.state != u_reclaim.WALK_IDLE),
    .tag_port_free(tag_port_free),
    .tag_read     (walk_tag_read),
    .tag_clear    (walk_tag_clear),
    .e0_valid     (u_queue.e0_valid),
    .e0_queue     (u_queue.e0.queue_index),
    .s1_valid     (u_queue.s1_valid),
    .s1_voq       (u_queue.s1_voq),
    .s2_valid     (u_queue.s2_valid),
    .s2_voq       (u_queue.s2_voq),
    .issue_here   (issue.valid && u_queue.issue_sel.valid && !u_queue.issue_sel.mcast),
    .issue_voq    (mcq_pkg::voq_index(u_queue.issue_sel.dest, u_queue.issue_sel.tclass))
);
