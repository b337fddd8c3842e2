// Checker attachment for every mcq_ingress_order
bind mcq_ingress_order mcq_ingress_order_chk u_ingress_order_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .enqueued       (enqueued),
    .claimed        (claimed),
    .released       (released),
    .voq_len        (voq_len),
    .blocked        (blocked),
    .moving         (moving),
    .ready          (ready),
    .dequeue_valid  (dequeue_valid),
    .dequeue_voq    (dequeue_voq),
    .enqueue_inc    (enqueue_inc),
    .dequeue_topup  (dequeue_topup),
    .enqueue_release(enqueue_release),
    .enqueue_blocked(enqueue_blocked),
    .frozen         (frozen)
);
