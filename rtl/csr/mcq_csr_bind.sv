// Checker binds of the control and status unit
bind mcq_csr mcq_csr_chk u_csr_chk (
    .clk                (clk),
    .core_rst_n         (core_rst_n),
    .csr_rst_n          (csr_rst_n),
    .csr_next_rst_n     (csr_next_rst_n),
    .paddr              (paddr),
    .psel               (psel),
    .penable            (penable),
    .pwrite             (pwrite),
    .pwdata             (pwdata),
    .pstrb              (pstrb),
    .pready             (pready),
    .pslverr            (pslverr),
    .irq_status         (u_regs.irq_status),
    .irq_clear          (u_regs.irq_clear),
    .irq_enable         (u_regs.irq_enable),
    .irq                (irq),
    .port               (port),
    .port_up_min        (glb.port_up_min),
    .port_up            (port_up),
    .port_up_next       (port_up_next),
    .port_down          (port_down),
    .flush_request      (flush_request),
    .flush_any_done     (flush_any_done),
    .ecc_error          (ecc_log_error),
    .ecc_where          (ecc_log_where),
    .long_register_reset(long_register_reset)
);

bind mcq_csr_port_state mcq_csr_port_state_chk u_port_state_chk (
    .clk                (clk),
    .long_register_reset(long_register_reset),
    .down_cycles        (down_cycles)
);

bind mcq_csr_counters mcq_csr_counters_chk #(
    .WORD_W (WORD_W),
    .GROUP_W(GROUP_W),
    .APB_GAP(APB_GAP)
) u_counters_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .apb_take     (apb_take),
    .walk_port    (walk_port),
    .walk_group   (walk_group),
    .add_valid    (add_valid),
    .add_index    (add_index),
    .add_from_ram (add_source == OLD_FROM_RAM),
    .add_from_sum (add_source == OLD_FROM_SUM),
    .add_from_held(add_source == OLD_FROM_HELD),
    .write_valid  (write_valid),
    .write_index  (write_index)
);

bind mcq_csr_acc_count mcq_csr_acc_count_chk #(
    .WIDTH(WIDTH),
    .INC_W(INC_W)
) u_acc_count_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .flush    (flush),
    .increment(increment),
    .count    (count)
);
