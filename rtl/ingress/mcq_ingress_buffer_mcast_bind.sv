// Checker attachment for every mcq_ingress_buffer_mcast
bind mcq_ingress_buffer_mcast mcq_ingress_buffer_mcast_chk u_ingress_buffer_mcast_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .head_valid    (head_valid),
    .advance_valid (advance_valid),
    .advance_class (advance_class),
    .claim_valid   (claim_valid),
    .claim_class   (claim_class),
    .claim_new     (claim_new),
    .alloc_found   (alloc_found),
    .issue_valid   (issue_valid),
    .issue_hit     (issue_hit),
    .done_valid    (done_valid),
    .entry_valid   (entry_valid),
    .entry_claims  (entry_claims),
    .done_entry    (done_entry),
    .orphan        (orphan),
    .head_has_entry(head_has_entry),
    .pop_pending   (pop_pending)
);
