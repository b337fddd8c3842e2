bind mcq_rr_pick mcq_rr_pick_chk #(
    .N(N)
) u_rr_pick_chk (
    .req  (req),
    .ptr  (ptr),
    .grant(grant)
);
