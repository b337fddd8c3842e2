[tasks]
bmc
cover
kind

[options]
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 22
kind: mode prove
kind: depth 3

[engines]
bmc: abc bmc3
cover: smtbmc yices
kind: smtbmc yices

[script]
kind: read_slang -D MCQ_NUM_PORTS=4 -D MCQ_IB_CELLS=16 -D MCQ_DATA_W=128 -D MCQ_FORMAL_INDUCTION -f datapath.f --top mcq_datapath_formal
~kind: read_slang -D MCQ_NUM_PORTS=4 -D MCQ_IB_CELLS=16 -D MCQ_DATA_W=128 -f datapath.f --top mcq_datapath_formal
prep -top mcq_datapath_formal

[files]
datapath.f
../../rtl/pkg/mcq_pkg.sv
../../rtl/common/mcq_secded_pkg.sv
../../rtl/ingress/mcq_ingress_buffer_pkg.sv
../../rtl/if/mcq_cfg_if.sv
../../rtl/if/mcq_cell_if.sv
../../rtl/if/mcq_admit_if.sv
../../rtl/if/mcq_issue_if.sv
../../rtl/if/mcq_sched_count_if.sv
../../rtl/if/mcq_mcast_head_if.sv
../../rtl/if/mcq_beat_if.sv
../../rtl/if/mcq_event_if.sv
../../rtl/if/mcq_flush_if.sv
../../rtl/common/mcq_secded_enc.sv
../../rtl/common/mcq_secded_dec.sv
../../rtl/common/mcq_fifo.sv
../../rtl/common/mcq_rr_pick.sv
../../rtl/common/mcq_ram_1p.sv
../../rtl/common/mcq_ram_1r1w.sv
../../rtl/ingress/mcq_ingress_buffer_write.sv
../../rtl/ingress/mcq_ingress_buffer_alloc.sv
../../rtl/ingress/mcq_ingress_buffer_queue.sv
../../rtl/ingress/mcq_ingress_buffer_read.sv
../../rtl/ingress/mcq_ingress_buffer_mcast.sv
../../rtl/ingress/mcq_ingress_order.sv
../../rtl/ingress/mcq_ingress_reclaim.sv
../../rtl/ingress/mcq_ingress_flush.sv
../../rtl/ingress/mcq_ingress_buffer.sv
mcq_datapath_formal.sv
