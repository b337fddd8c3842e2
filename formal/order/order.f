mcq_pkg.sv
mcq_ingress_buffer_pkg.sv
mcq_sched_count_if.sv
mcq_rr_pick.sv
mcq_fifo.sv
mcq_ram_1r1w.sv
mcq_ingress_order.sv
mcq_order_formal.sv
