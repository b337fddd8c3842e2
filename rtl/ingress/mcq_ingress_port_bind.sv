// Checker attachment for every mcq_ingress_port
bind mcq_ingress_port mcq_ingress_port_chk u_ingress_port_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .pin_valid        (pin_valid),
    .pin_sop          (pin_sop),
    .own_up           (own_up),
    .pin_port_up      (pin_port_up),
    .frame_idle       (frame_state == FRAME_IDLE),
    .frame_in_cell    (frame_state == FRAME_IN_CELL),
    .frame_hunt       (frame_state == FRAME_HUNT),
    .beat_index       (beat_index),
    .cell_forwarding  (cell_forwarding),
    .beat_valid       (rx_cell.beat_valid),
    .beat_sop         (rx_cell.beat_sop),
    .beat_eop         (rx_cell.beat_eop),
    .info             (rx_cell.info),
    .abort            (rx_cell.abort),
    .drop_credit_valid(rx_cell.drop_credit_valid),
    .ingress_events   (events.ingress)
);
