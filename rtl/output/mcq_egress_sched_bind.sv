// Checker attachment for every mcq_egress_sched
bind mcq_egress_sched mcq_egress_sched_chk u_egress_sched_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .port_up      (port_up),
    .class_enable (cfg.glb.class_enable),
    .cell_avail   (oq.cell_avail),
    .read_valid   (oq.read_valid),
    .read_ready   (oq.read_ready),
    .read_class   (oq.read_class),
    .credit       (credit),
    .loaded       (loaded),
    .pacer        (pacer),
    .beat_valid   (oq.beat_valid),
    .beat_sop     (oq.beat_sop),
    .beat_eop     (oq.beat_eop),
    .tx_valid     (tx_valid),
    .tx_sop       (tx_sop),
    .tx_eop       (tx_eop),
    .tx_vc        (tx_vc),
    .egress_events(events.egress)
);
