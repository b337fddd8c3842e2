# Input buffer and admission unit tests. One build per port count is shared by
# the tests at that size.

INGRESS_BUFFER_FILES := \
	rtl/pkg/mcq_pkg.sv \
	rtl/common/mcq_secded_pkg.sv \
	rtl/if/mcq_cfg_if.sv \
	rtl/if/mcq_cell_if.sv \
	rtl/if/mcq_admit_if.sv \
	rtl/if/mcq_issue_if.sv \
	rtl/if/mcq_sched_count_if.sv \
	rtl/if/mcq_mcast_head_if.sv \
	rtl/if/mcq_beat_if.sv \
	rtl/if/mcq_event_if.sv \
	rtl/if/mcq_flush_if.sv \
	rtl/common/mcq_secded_enc.sv \
	rtl/common/mcq_secded_dec.sv \
	rtl/common/mcq_fifo.sv \
	rtl/common/mcq_rr_pick.sv \
	rtl/common/mcq_ram_asap7_pkg.sv \
	rtl/common/mcq_ram_1p.sv \
	rtl/common/mcq_ram_1r1w.sv \
	rtl/common/mcq_ram_1p_asap7.sv \
	rtl/common/mcq_ram_1r1w_asap7.sv \
	rtl/common/asap7/mcq_asap7_sram_model.sv \
	rtl/common/asap7/mcq_asap7_regfile_model.sv \
	rtl/common/asap7/fakeram7_256x256.sv \
	rtl/common/asap7/fakeram7_64x256.sv \
	rtl/common/asap7/fakeram7_2048x39.sv \
	rtl/common/asap7/fakeram7_128x64.sv \
	rtl/common/asap7/fakeram7_256x34.sv \
	rtl/common/asap7/fakeram7_256x32.sv \
	rtl/common/asap7/fakeregfile_128x64.sv \
	rtl/common/asap7/fakeregfile_64x64.sv \
	rtl/common/asap7/fakeregfile_32x46.sv \
	rtl/top/mcq_slot_timer.sv \
	rtl/ingress/mcq_ingress_buffer_pkg.sv \
	rtl/ingress/mcq_admission.sv \
	rtl/ingress/mcq_ingress_buffer_write.sv \
	rtl/ingress/mcq_ingress_buffer_alloc.sv \
	rtl/ingress/mcq_ingress_buffer_queue.sv \
	rtl/ingress/mcq_ingress_buffer_read.sv \
	rtl/ingress/mcq_ingress_buffer_mcast.sv \
	rtl/ingress/mcq_ingress_order.sv \
	rtl/ingress/mcq_ingress_reclaim.sv \
	rtl/ingress/mcq_ingress_flush.sv \
	rtl/ingress/mcq_ingress_buffer.sv \
	rtl/common/mcq_reset_arm_chk.sv \
	rtl/common/mcq_fifo_chk.sv \
	rtl/common/mcq_ram_1p_chk.sv \
	rtl/common/mcq_ram_1r1w_chk.sv \
	rtl/ingress/mcq_admission_chk.sv \
	rtl/ingress/mcq_ingress_buffer_chk.sv \
	rtl/ingress/mcq_ingress_buffer_mcast_chk.sv \
	rtl/ingress/mcq_ingress_order_chk.sv \
	rtl/ingress/mcq_ingress_reclaim_chk.sv \
	rtl/common/mcq_fifo_bind.sv \
	rtl/common/mcq_ram_1p_bind.sv \
	rtl/common/mcq_ram_1r1w_bind.sv \
	rtl/ingress/mcq_admission_bind.sv \
	rtl/ingress/mcq_ingress_buffer_bind.sv \
	rtl/ingress/mcq_ingress_buffer_mcast_bind.sv \
	rtl/ingress/mcq_ingress_order_bind.sv \
	rtl/ingress/mcq_ingress_reclaim_bind.sv \
	dv/unit/common/mcq_unit_random_pkg.sv \
	dv/unit/ingress_buffer/mcq_ingress_buffer_tb.sv

# Random traffic at full rate and under congestion, aborts, drop credits,
# credit overruns and a core reset in mid-traffic
UNIT_TESTS += ingress_buffer_random_p8
ingress_buffer_random_p8_BUILD := ingress/buffer_p8
ingress_buffer_random_p8_TOP := mcq_ingress_buffer_tb
ingress_buffer_random_p8_FILES := $(INGRESS_BUFFER_FILES)
ingress_buffer_random_p8_CPP :=
ingress_buffer_random_p8_DEFINES := MCQ_NUM_PORTS=8
ingress_buffer_random_p8_ARGS := +test=random +seed=amber_fox +cycles=200000 +verilator+quiet

UNIT_TESTS += ingress_buffer_random_p4
ingress_buffer_random_p4_BUILD := ingress/buffer_p4
ingress_buffer_random_p4_TOP := mcq_ingress_buffer_tb
ingress_buffer_random_p4_FILES := $(INGRESS_BUFFER_FILES)
ingress_buffer_random_p4_CPP :=
ingress_buffer_random_p4_DEFINES := MCQ_NUM_PORTS=4
ingress_buffer_random_p4_ARGS := +test=random +seed=birch_owl +cycles=100000 +verilator+quiet

UNIT_TESTS += ingress_buffer_random_p32
ingress_buffer_random_p32_BUILD := ingress/buffer_p32
ingress_buffer_random_p32_TOP := mcq_ingress_buffer_tb
ingress_buffer_random_p32_FILES := $(INGRESS_BUFFER_FILES)
ingress_buffer_random_p32_CPP :=
ingress_buffer_random_p32_DEFINES := MCQ_NUM_PORTS=32
ingress_buffer_random_p32_ARGS := +test=random +seed=cedar_wren +cycles=100000 +verilator+quiet

# The same with the RAMs built from the ASAP7 macro models
UNIT_TESTS += ingress_buffer_random_p4_macros
ingress_buffer_random_p4_macros_BUILD := ingress/buffer_p4_macros
ingress_buffer_random_p4_macros_TOP := mcq_ingress_buffer_tb
ingress_buffer_random_p4_macros_FILES := $(INGRESS_BUFFER_FILES)
ingress_buffer_random_p4_macros_CPP :=
ingress_buffer_random_p4_macros_DEFINES := MCQ_NUM_PORTS=4 MCQ_ASAP7_MACROS
ingress_buffer_random_p4_macros_ARGS := +test=random +seed=juniper_ibis +cycles=60000 +verilator+quiet

# One VOQ taken by every matching of a long run
UNIT_TESTS += ingress_buffer_same_voq_p8
ingress_buffer_same_voq_p8_BUILD := ingress/buffer_p8
ingress_buffer_same_voq_p8_TOP := mcq_ingress_buffer_tb
ingress_buffer_same_voq_p8_FILES := $(INGRESS_BUFFER_FILES)
ingress_buffer_same_voq_p8_CPP :=
ingress_buffer_same_voq_p8_DEFINES := MCQ_NUM_PORTS=8
ingress_buffer_same_voq_p8_ARGS := +test=same_voq +seed=dune_lark +cycles=40000 +verilator+quiet

# Every queue and the whole buffer full, pool beside lossless reserves, overruns
UNIT_TESTS += ingress_buffer_fill_p8
ingress_buffer_fill_p8_BUILD := ingress/buffer_p8
ingress_buffer_fill_p8_TOP := mcq_ingress_buffer_tb
ingress_buffer_fill_p8_FILES := $(INGRESS_BUFFER_FILES)
ingress_buffer_fill_p8_CPP :=
ingress_buffer_fill_p8_DEFINES := MCQ_NUM_PORTS=8
ingress_buffer_fill_p8_ARGS := +test=fill +seed=elm_moth +verilator+quiet

UNIT_TESTS += ingress_buffer_fill_p32
ingress_buffer_fill_p32_BUILD := ingress/buffer_p32
ingress_buffer_fill_p32_TOP := mcq_ingress_buffer_tb
ingress_buffer_fill_p32_FILES := $(INGRESS_BUFFER_FILES)
ingress_buffer_fill_p32_CPP :=
ingress_buffer_fill_p32_DEFINES := MCQ_NUM_PORTS=32
ingress_buffer_fill_p32_ARGS := +test=fill +seed=fern_vole +verilator+quiet

# Lossless advertisement and returns, disabled classes, port_up low with cells stored
UNIT_TESTS += ingress_buffer_credits_p8
ingress_buffer_credits_p8_BUILD := ingress/buffer_p8
ingress_buffer_credits_p8_TOP := mcq_ingress_buffer_tb
ingress_buffer_credits_p8_FILES := $(INGRESS_BUFFER_FILES)
ingress_buffer_credits_p8_CPP :=
ingress_buffer_credits_p8_DEFINES := MCQ_NUM_PORTS=8
ingress_buffer_credits_p8_ARGS := +test=credits +seed=gorse_newt +cycles=60000 +verilator+quiet

# Single and double errors in data, link pointers and free-list entries
UNIT_TESTS += ingress_buffer_ecc_p8
ingress_buffer_ecc_p8_BUILD := ingress/buffer_p8
ingress_buffer_ecc_p8_TOP := mcq_ingress_buffer_tb
ingress_buffer_ecc_p8_FILES := $(INGRESS_BUFFER_FILES)
ingress_buffer_ecc_p8_CPP :=
ingress_buffer_ecc_p8_DEFINES := MCQ_NUM_PORTS=8
ingress_buffer_ecc_p8_ARGS := +test=ecc +seed=hazel_tern +verilator+quiet

# Exact admission boundaries for several exponent pairs
UNIT_TESTS += ingress_buffer_thresholds_p8
ingress_buffer_thresholds_p8_BUILD := ingress/buffer_p8
ingress_buffer_thresholds_p8_TOP := mcq_ingress_buffer_tb
ingress_buffer_thresholds_p8_FILES := $(INGRESS_BUFFER_FILES)
ingress_buffer_thresholds_p8_CPP :=
ingress_buffer_thresholds_p8_DEFINES := MCQ_NUM_PORTS=8
ingress_buffer_thresholds_p8_ARGS := +test=thresholds +seed=iris_mole +verilator+quiet

# Unicast and multicast mixed: heads, claims over several matchings,
# removals, empty residues, lossless credits at free, a nearly full buffer
UNIT_TESTS += ingress_buffer_mcast_p8
ingress_buffer_mcast_p8_BUILD := ingress/buffer_p8
ingress_buffer_mcast_p8_TOP := mcq_ingress_buffer_tb
ingress_buffer_mcast_p8_FILES := $(INGRESS_BUFFER_FILES)
ingress_buffer_mcast_p8_CPP :=
ingress_buffer_mcast_p8_DEFINES := MCQ_NUM_PORTS=8
ingress_buffer_mcast_p8_ARGS := +test=mcast +seed=mcast_mix_8p +cycles=100000 +verilator+quiet

UNIT_TESTS += ingress_buffer_mcast_p4
ingress_buffer_mcast_p4_BUILD := ingress/buffer_p4
ingress_buffer_mcast_p4_TOP := mcq_ingress_buffer_tb
ingress_buffer_mcast_p4_FILES := $(INGRESS_BUFFER_FILES)
ingress_buffer_mcast_p4_CPP :=
ingress_buffer_mcast_p4_DEFINES := MCQ_NUM_PORTS=4
ingress_buffer_mcast_p4_ARGS := +test=mcast +seed=mcast_mix_4p +cycles=60000 +verilator+quiet

# Order between unicast and multicast: a cell waiting for the claim ahead,
# claims around the enqueue that installs the frontier, the walker race, and
# the release rate
UNIT_TESTS += ingress_buffer_order_p8
ingress_buffer_order_p8_BUILD := ingress/buffer_p8
ingress_buffer_order_p8_TOP := mcq_ingress_buffer_tb
ingress_buffer_order_p8_FILES := $(INGRESS_BUFFER_FILES)
ingress_buffer_order_p8_CPP :=
ingress_buffer_order_p8_DEFINES := MCQ_NUM_PORTS=8
ingress_buffer_order_p8_ARGS := +test=order +seed=order_walk_8p +cycles=40000 +verilator+quiet

# Conditional release: U0, M1 {j}, U2, an alternating flow, the walker's step
# in the cycle of the claim, and a drain with a conditional group waiting
UNIT_TESTS += ingress_buffer_cond_p8
ingress_buffer_cond_p8_BUILD := ingress/buffer_p8
ingress_buffer_cond_p8_TOP := mcq_ingress_buffer_tb
ingress_buffer_cond_p8_FILES := $(INGRESS_BUFFER_FILES)
ingress_buffer_cond_p8_CPP :=
ingress_buffer_cond_p8_DEFINES := MCQ_NUM_PORTS=8
ingress_buffer_cond_p8_ARGS := +test=cond +seed=cond_group_8p +cycles=40000 +verilator+quiet

# Quarantine of a VOQ whose conditional group waits
UNIT_TESTS += ingress_buffer_cond_quarantine_p8
ingress_buffer_cond_quarantine_p8_BUILD := ingress/buffer_p8
ingress_buffer_cond_quarantine_p8_TOP := mcq_ingress_buffer_tb
ingress_buffer_cond_quarantine_p8_FILES := $(INGRESS_BUFFER_FILES)
ingress_buffer_cond_quarantine_p8_CPP :=
ingress_buffer_cond_quarantine_p8_DEFINES := MCQ_NUM_PORTS=8
ingress_buffer_cond_quarantine_p8_ARGS := +test=cond_quarantine +seed=cond_quarantine_8p +cycles=20000 +verilator+quiet

# Quarantine and reclaim walk alone: random owner tags below and above the
# bump count, busy RAM cycles, link errors before and during a walk, and
# arrivals for frozen queues
UNIT_TESTS += ingress_reclaim_walk
ingress_reclaim_walk_BUILD := ingress/reclaim_p8
ingress_reclaim_walk_TOP := mcq_ingress_reclaim_tb
ingress_reclaim_walk_FILES := \
	rtl/pkg/mcq_pkg.sv \
	rtl/ingress/mcq_ingress_buffer_pkg.sv \
	rtl/common/mcq_fifo.sv \
	rtl/common/mcq_reset_arm_chk.sv \
	rtl/common/mcq_fifo_chk.sv \
	rtl/common/mcq_fifo_bind.sv \
	rtl/ingress/mcq_ingress_reclaim.sv \
	dv/unit/common/mcq_unit_random_pkg.sv \
	dv/unit/ingress_buffer/mcq_ingress_reclaim_tb.sv
ingress_reclaim_walk_CPP :=
ingress_reclaim_walk_DEFINES := MCQ_NUM_PORTS=8
ingress_reclaim_walk_ARGS := +seed=reclaim_walk_8p +rounds=12 +verilator+quiet

# Port disable flush: drains of one and two outputs' VOQs beside matchings and
# arrivals, and re-initialization of the whole input with multicast queued
UNIT_TESTS += ingress_buffer_flush_drain_p8
ingress_buffer_flush_drain_p8_BUILD := ingress/buffer_p8
ingress_buffer_flush_drain_p8_TOP := mcq_ingress_buffer_tb
ingress_buffer_flush_drain_p8_FILES := $(INGRESS_BUFFER_FILES)
ingress_buffer_flush_drain_p8_CPP :=
ingress_buffer_flush_drain_p8_DEFINES := MCQ_NUM_PORTS=8
ingress_buffer_flush_drain_p8_ARGS := +test=flush_drain +seed=flush_drain_8p +cycles=20000 +verilator+quiet

UNIT_TESTS += ingress_buffer_flush_reinit_p8
ingress_buffer_flush_reinit_p8_BUILD := ingress/buffer_p8
ingress_buffer_flush_reinit_p8_TOP := mcq_ingress_buffer_tb
ingress_buffer_flush_reinit_p8_FILES := $(INGRESS_BUFFER_FILES)
ingress_buffer_flush_reinit_p8_CPP :=
ingress_buffer_flush_reinit_p8_DEFINES := MCQ_NUM_PORTS=8
ingress_buffer_flush_reinit_p8_ARGS := +test=flush_reinit +seed=flush_reinit_8p +cycles=20000 +verilator+quiet

UNIT_TESTS += ingress_buffer_flush_order_p8
ingress_buffer_flush_order_p8_BUILD := ingress/buffer_p8
ingress_buffer_flush_order_p8_TOP := mcq_ingress_buffer_tb
ingress_buffer_flush_order_p8_FILES := $(INGRESS_BUFFER_FILES)
ingress_buffer_flush_order_p8_CPP :=
ingress_buffer_flush_order_p8_DEFINES := MCQ_NUM_PORTS=8
ingress_buffer_flush_order_p8_ARGS := +test=flush_order +seed=flush_order_8p +cycles=20000 +verilator+quiet

# Multicast cells that lose outputs between their first and last beat, at
# random and across a port disable whose drain ends before the last beat
UNIT_TESTS += ingress_buffer_mcast_narrow_p8
ingress_buffer_mcast_narrow_p8_BUILD := ingress/buffer_p8
ingress_buffer_mcast_narrow_p8_TOP := mcq_ingress_buffer_tb
ingress_buffer_mcast_narrow_p8_FILES := $(INGRESS_BUFFER_FILES)
ingress_buffer_mcast_narrow_p8_CPP :=
ingress_buffer_mcast_narrow_p8_DEFINES := MCQ_NUM_PORTS=8
ingress_buffer_mcast_narrow_p8_ARGS := +test=mcast_narrow +seed=narrow_fanout_8p +cycles=40000 +verilator+quiet

UNIT_TESTS += ingress_buffer_mcast_narrow_p4
ingress_buffer_mcast_narrow_p4_BUILD := ingress/buffer_p4
ingress_buffer_mcast_narrow_p4_TOP := mcq_ingress_buffer_tb
ingress_buffer_mcast_narrow_p4_FILES := $(INGRESS_BUFFER_FILES)
ingress_buffer_mcast_narrow_p4_CPP :=
ingress_buffer_mcast_narrow_p4_DEFINES := MCQ_NUM_PORTS=4
ingress_buffer_mcast_narrow_p4_ARGS := +test=mcast_narrow +seed=narrow_fanout_4p +cycles=30000 +verilator+quiet

# A run of IB_SPARE lost free-list entries beside eight full lossless reserves,
# met at rest and at line rate
UNIT_TESTS += ingress_buffer_free_list_run_p8
ingress_buffer_free_list_run_p8_BUILD := ingress/buffer_p8
ingress_buffer_free_list_run_p8_TOP := mcq_ingress_buffer_tb
ingress_buffer_free_list_run_p8_FILES := $(INGRESS_BUFFER_FILES)
ingress_buffer_free_list_run_p8_CPP :=
ingress_buffer_free_list_run_p8_DEFINES := MCQ_NUM_PORTS=8
ingress_buffer_free_list_run_p8_ARGS := +test=free_list_run +seed=free_list_run_8p +verilator+quiet

# Cells cut one to four cycles after their first beat, admitted and refused,
# alone or with the next first beat in the abort cycle
UNIT_TESTS += ingress_buffer_early_abort_p4
ingress_buffer_early_abort_p4_BUILD := ingress/buffer_p4
ingress_buffer_early_abort_p4_TOP := mcq_ingress_buffer_tb
ingress_buffer_early_abort_p4_FILES := $(INGRESS_BUFFER_FILES)
ingress_buffer_early_abort_p4_CPP :=
ingress_buffer_early_abort_p4_DEFINES := MCQ_NUM_PORTS=4
ingress_buffer_early_abort_p4_ARGS := +test=early_abort +seed=early_abort_4p +verilator+quiet

UNIT_TESTS += ingress_buffer_early_abort_p8
ingress_buffer_early_abort_p8_BUILD := ingress/buffer_p8
ingress_buffer_early_abort_p8_TOP := mcq_ingress_buffer_tb
ingress_buffer_early_abort_p8_FILES := $(INGRESS_BUFFER_FILES)
ingress_buffer_early_abort_p8_CPP :=
ingress_buffer_early_abort_p8_DEFINES := MCQ_NUM_PORTS=8
ingress_buffer_early_abort_p8_ARGS := +test=early_abort +seed=early_abort_8p +verilator+quiet
