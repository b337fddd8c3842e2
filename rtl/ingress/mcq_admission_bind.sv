// Checker attachment for every mcq_admission
bind mcq_admission mcq_admission_chk #(
    .PENDING_W(PENDING_W)
) u_admission_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .port_id          (port_id),
    .port_up          (port_up),
    .sop              (sop),
    .abort            (rx_cell.abort),
    .cell_live        (cell_live),
    .cell_decided     (cell_decided),
    .s1_valid         (s1_valid),
    .s2_valid         (s2_valid),
    .s2_killed        (s2_killed),
    .verdict_valid    (verdict_valid),
    .verdict_live     (verdict_live),
    .verdict_admit    (verdict_admit),
    .drop_event       (events.admission.congestion_drop || events.admission.protocol_err),
    .admitted_cell    (admitted_cell),
    .uncommitted_valid(uncommitted_valid),
    .commit_valid     (admit.commit_valid),
    .occupancy        (occupancy),
    .occupancy_inc    (occupancy_inc),
    .occupancy_dec    (occupancy_dec),
    .lossy_stored     (lossy_stored),
    .lossy_inc        (lossy_inc),
    .lossy_dec        (lossy_dec),
    .pending          (pending),
    .advertise        (advertise),
    .credit_in        (credit_in),
    .credit_sent      (credit_sent),
    .rx_credit_valid  (rx_credit_valid)
);
