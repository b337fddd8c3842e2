rtl/common/mcq_reset_arm_chk.sv
rtl/common/mcq_fifo_chk.sv
rtl/common/mcq_ram_1p_chk.sv
rtl/common/mcq_ram_1r1w_chk.sv
rtl/common/mcq_reset_stage_chk.sv
rtl/common/mcq_rr_pick_chk.sv
rtl/ingress/mcq_admission_chk.sv
rtl/ingress/mcq_ingress_buffer_chk.sv
rtl/ingress/mcq_ingress_buffer_mcast_chk.sv
rtl/ingress/mcq_ingress_order_chk.sv
rtl/ingress/mcq_ingress_reclaim_chk.sv
rtl/ingress/mcq_ingress_port_chk.sv
rtl/sched/mcq_match_engine_chk.sv
rtl/sched/mcq_mcast_sched_chk.sv
rtl/sched/mcq_request_agg_chk.sv
rtl/sched/mcq_voq_cells_chk.sv
rtl/output/mcq_crossbar_chk.sv
rtl/output/mcq_egress_sched_chk.sv
rtl/output/mcq_output_queue_chk.sv
rtl/csr/mcq_csr_acc_count_chk.sv
rtl/csr/mcq_csr_chk.sv
rtl/csr/mcq_csr_counters_chk.sv
rtl/csr/mcq_csr_port_state_chk.sv
rtl/common/mcq_fifo_bind.sv
rtl/common/mcq_ram_1p_bind.sv
rtl/common/mcq_ram_1r1w_bind.sv
rtl/common/mcq_reset_leaf_bind.sv
rtl/common/mcq_reset_sync_bind.sv
rtl/common/mcq_rr_pick_bind.sv
rtl/ingress/mcq_admission_bind.sv
rtl/ingress/mcq_ingress_buffer_bind.sv
rtl/ingress/mcq_ingress_buffer_mcast_bind.sv
rtl/ingress/mcq_ingress_order_bind.sv
rtl/ingress/mcq_ingress_reclaim_bind.sv
rtl/ingress/mcq_ingress_port_bind.sv
rtl/sched/mcq_match_engine_bind.sv
rtl/sched/mcq_mcast_sched_bind.sv
rtl/sched/mcq_request_agg_bind.sv
rtl/sched/mcq_voq_cells_bind.sv
rtl/output/mcq_crossbar_bind.sv
rtl/output/mcq_egress_sched_bind.sv
rtl/output/mcq_output_queue_bind.sv
rtl/csr/mcq_csr_bind.sv
