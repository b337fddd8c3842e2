mcq_pkg.sv
mcq_secded_pkg.sv
mcq_ingress_buffer_pkg.sv
mcq_cfg_if.sv
mcq_cell_if.sv
mcq_admit_if.sv
mcq_issue_if.sv
mcq_sched_count_if.sv
mcq_mcast_head_if.sv
mcq_beat_if.sv
mcq_event_if.sv
mcq_flush_if.sv
mcq_secded_enc.sv
mcq_secded_dec.sv
mcq_fifo.sv
mcq_rr_pick.sv
mcq_ram_1p.sv
mcq_ram_1r1w.sv
mcq_ingress_buffer_write.sv
mcq_ingress_buffer_alloc.sv
mcq_ingress_buffer_queue.sv
mcq_ingress_buffer_read.sv
mcq_ingress_buffer_mcast.sv
mcq_ingress_order.sv
mcq_ingress_reclaim.sv
mcq_ingress_flush.sv
mcq_ingress_buffer.sv
mcq_datapath_formal.sv
