rtl/pkg/mcq_pkg.sv
rtl/common/mcq_ram_asap7_pkg.sv
rtl/common/mcq_secded_pkg.sv
rtl/ingress/mcq_ingress_buffer_pkg.sv
rtl/if/mcq_admit_if.sv
rtl/if/mcq_beat_if.sv
rtl/if/mcq_bp_if.sv
rtl/if/mcq_cell_if.sv
rtl/if/mcq_cfg_if.sv
rtl/if/mcq_event_if.sv
rtl/if/mcq_flush_if.sv
rtl/if/mcq_issue_if.sv
rtl/if/mcq_mcast_if.sv
rtl/if/mcq_mcast_head_if.sv
rtl/if/mcq_oq_egress_if.sv
rtl/if/mcq_sched_count_if.sv
rtl/if/mcq_snapshot_if.sv
rtl/common/mcq_fifo.sv
rtl/common/mcq_ram_1p.sv
rtl/common/mcq_ram_1p_asap7.sv
rtl/common/mcq_ram_1r1w.sv
rtl/common/mcq_ram_1r1w_asap7.sv
rtl/common/mcq_reset_leaf.sv
rtl/common/mcq_reset_sync.sv
rtl/common/mcq_rr_pick.sv
rtl/common/mcq_secded_dec.sv
rtl/common/mcq_secded_enc.sv
rtl/ingress/mcq_admission.sv
rtl/ingress/mcq_header_crc.sv
rtl/ingress/mcq_ingress_buffer.sv
rtl/ingress/mcq_ingress_buffer_alloc.sv
rtl/ingress/mcq_ingress_buffer_mcast.sv
rtl/ingress/mcq_ingress_buffer_queue.sv
rtl/ingress/mcq_ingress_buffer_read.sv
rtl/ingress/mcq_ingress_buffer_write.sv
rtl/ingress/mcq_ingress_flush.sv
rtl/ingress/mcq_ingress_order.sv
rtl/ingress/mcq_ingress_reclaim.sv
rtl/ingress/mcq_ingress_port.sv
rtl/sched/mcq_match_arbiter.sv
rtl/sched/mcq_match_claims.sv
rtl/sched/mcq_match_complete.sv
rtl/sched/mcq_match_engine.sv
rtl/sched/mcq_match_issue.sv
rtl/sched/mcq_match_iter.sv
rtl/sched/mcq_match_late.sv
rtl/sched/mcq_match_state.sv
rtl/sched/mcq_match_store.sv
rtl/sched/mcq_match_starter_draw.sv
rtl/sched/mcq_match_starter_accept.sv
rtl/sched/mcq_match_starter.sv
rtl/sched/mcq_request_agg.sv
rtl/sched/mcq_request_agg_pair.sv
rtl/sched/mcq_request_agg_row.sv
rtl/sched/mcq_mcast_sched_filter.sv
rtl/sched/mcq_mcast_sched_grant.sv
rtl/sched/mcq_mcast_sched_head.sv
rtl/sched/mcq_mcast_sched.sv
rtl/output/mcq_crossbar.sv
rtl/output/mcq_crossbar_mux.sv
rtl/output/mcq_egress_sched.sv
rtl/output/mcq_output_queue.sv
rtl/output/mcq_output_queue_readout.sv
rtl/csr/mcq_csr.sv
rtl/csr/mcq_csr_acc.sv
rtl/csr/mcq_csr_acc_count.sv
rtl/csr/mcq_csr_apb.sv
rtl/csr/mcq_csr_counters.sv
rtl/csr/mcq_csr_ecc_log.sv
rtl/csr/mcq_csr_port_state.sv
rtl/csr/mcq_csr_regs.sv
rtl/top/mcq_slot_timer.sv
rtl/top/mcq_top.sv
