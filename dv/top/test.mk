# Top-level tests of mcq_top. Most run on the 8-port build, which simulates
# about four times faster. make test runs three cases at 32 ports, and the
# other 32-port runs are declared with mcq_regress_test for make regress.
# Full-length performance runs are in dv/top/perf.mk.

# The RAM access module binds into the RAM wrappers for error injection
MCQ_TOP_FILES := $(call list_files,$(RTL_F) $(SVA_F)) dv/top/mcq_tb_ram_access.sv \
  dv/top/mcq_tb_buffer_probe.sv
MCQ_TOP_CPP := $(sort $(wildcard dv/top/*.cpp))

# Declares one top-level test: list, name, build (top8 or top32), arguments
define mcq_declare_test
$(1) += $(2)
$(2)_TOP := mcq_top
$(2)_FILES := $(MCQ_TOP_FILES)
$(2)_CPP := $(MCQ_TOP_CPP)
$(2)_DEFINES := MCQ_NUM_PORTS=$(if $(filter top8,$(3)),8,32)
$(2)_BUILD := $(3)
$(2)_ARGS := +test=$(2) $(4)
endef
mcq_top_test = $(call mcq_declare_test,TOP_TESTS,$(1),$(2),$(3))
mcq_regress_test = $(call mcq_declare_test,REGRESS_TESTS,$(1),$(2),$(3))

# Models and bring-up
$(eval $(call mcq_top_test,model_selftest,top8,+seed=model_selftest))
# The models alone, without the design, so there is no coverage data
model_selftest_COVERAGE := 0
$(eval $(call mcq_top_test,smoke8,top8,+seed=smoke8_a))
$(eval $(call mcq_regress_test,smoke,top32,+seed=smoke_a))
$(eval $(call mcq_regress_test,sim_speed,top32,+seed=sim_speed +cycles=4000))
$(eval $(call mcq_top_test,registers,top8,+seed=registers_access))

# Uniform random unicast, one class and eight classes
$(eval $(call mcq_top_test,uniform_030_1c,top8,+seed=uniform_030_1c +load=0.3 +classes=1 +cycles=20000))
$(eval $(call mcq_top_test,uniform_060_1c,top8,+seed=uniform_060_1c +load=0.6 +classes=1 +cycles=20000))
$(eval $(call mcq_top_test,uniform_090_1c,top8,+seed=uniform_090_1c +load=0.9 +classes=1 +cycles=20000))
$(eval $(call mcq_top_test,uniform_090_1c_lossy,top8,+seed=uniform_090_1c_lossy +load=0.9 +classes=1 +lossy=1 +cycles=20000))
$(eval $(call mcq_top_test,uniform_030_8c,top8,+seed=uniform_030_8c +load=0.3 +classes=8 +cycles=20000))
$(eval $(call mcq_top_test,uniform_060_8c,top8,+seed=uniform_060_8c +load=0.6 +classes=8 +cycles=20000))
$(eval $(call mcq_regress_test,uniform_090_8c,top32,+seed=uniform_090_8c +load=0.9 +classes=8 +cycles=6000))
$(eval $(call mcq_top_test,uniform_090_8c8,top8,+seed=uniform_090_8c8 +load=0.9 +classes=8 +cycles=20000))

# Overload, errors, classes, pacing, resets
$(eval $(call mcq_top_test,overload_all_to_one,top8,+seed=overload_all_to_one))
$(eval $(call mcq_top_test,overload_all_to_one32,top32,+seed=overload_all_to_one32))
$(eval $(call mcq_regress_test,errors,top32,+seed=errors_every_port))
$(eval $(call mcq_top_test,errors8,top8,+seed=errors8_every_port +rounds=4))
$(eval $(call mcq_top_test,framing_credits,top8,+seed=framing_credits +repeats=6))
$(eval $(call mcq_top_test,classes,top8,+seed=classes_dwrr_strict +window=8000))
$(eval $(call mcq_top_test,pacing,top8,+seed=pacing_25_100_200))
$(eval $(call mcq_regress_test,resets,top32,+seed=resets_mid_traffic +cycles=2000))
# About 760 CPU seconds, more than the default limit on a loaded machine
resets_TIMEOUT := 2400
$(eval $(call mcq_top_test,resets8,top8,+seed=resets8_mid_traffic))
$(eval $(call mcq_top_test,apb_register_reset,top8,+seed=apb_register_reset_8p))

# Zero-load latency: every pair at 8 ports, one pair in seven at 32 ports, every pair in make perf
$(eval $(call mcq_regress_test,latency,top32,+seed=latency_sampled_pairs +pair_step=7))
$(eval $(call mcq_top_test,latency8,top8,+seed=latency_every_pair8))

# Design-review cases
$(eval $(call mcq_regress_test,review_three_single_cells,top32,+seed=review_three_single_cells))
$(eval $(call mcq_top_test,review_one_cell_voq,top8,+seed=review_one_cell_voq))
$(eval $(call mcq_top_test,review_deep_voq,top8,+seed=review_deep_voq))
$(eval $(call mcq_regress_test,review_drain_rule,top32,+seed=review_drain_rule))
$(eval $(call mcq_top_test,review_three_single_cells8,top8,+seed=review_three_single_cells8))
$(eval $(call mcq_top_test,review_drain_rule8,top8,+seed=review_drain_rule8))

# Queue-proportional starter, and starter and budget changes under traffic
$(eval $(call mcq_top_test,sched_mode_change8,top8,+seed=sched_mode_change8))
$(eval $(call mcq_top_test,uniform_090_1c_qps,top8,+seed=uniform_090_1c_qps +load=0.9 +classes=1 +cycles=20000 +starter=qps))
$(eval $(call mcq_top_test,review_one_cell_voq_qps,top8,+seed=review_one_cell_voq_qps +starter=qps))
$(eval $(call mcq_regress_test,review_three_single_cells_qps,top32,+seed=review_three_single_cells_qps +starter=qps))
$(eval $(call mcq_top_test,review_three_single_cells8_qps,top8,+seed=review_three_single_cells8_qps +starter=qps))

# Multicast is not built yet: unicast must stay intact beside it
# Multicast, and the order between unicast and multicast cells
$(eval $(call mcq_top_test,multicast_accept,top8,+seed=multicast_accept))
$(eval $(call mcq_top_test,mcast_mix_1c_8p,top8,+seed=mcast_mix_1c_8p +load=0.5 +mcast=0.2 +classes=1 +stray=0.1 +cycles=12000))
$(eval $(call mcq_top_test,mcast_mix_8c_8p,top8,+seed=mcast_mix_8c_8p +load=0.4 +mcast=0.25 +classes=8 +stray=0.1 +cycles=12000))
$(eval $(call mcq_top_test,mcast_mix_lossy_8p,top8,+seed=mcast_mix_lossy_8p +load=0.9 +mcast=0.3 +classes=1 +lossy=1 +cycles=8000))
$(eval $(call mcq_top_test,mcast_mix_down_8p,top8,+seed=mcast_mix_down_8p +up=6 +load=0.5 +mcast=0.2 +classes=8 +stray=0.3 +stray_only=0.1 +cycles=8000))
$(eval $(call mcq_regress_test,mcast_mix_1c_32p,top32,+seed=mcast_mix_1c_32p +load=0.4 +mcast=0.05 +classes=1 +cycles=4000))
$(eval $(call mcq_top_test,mcast_mix_8c_32p,top32,+seed=mcast_mix_8c_32p +load=0.4 +mcast=0.05 +classes=8 +cycles=4000))
$(eval $(call mcq_top_test,resets8_mcast,top8,+seed=resets8_mcast_mid_traffic +mcast=0.15))
$(eval $(call mcq_top_test,mcast_half_blocked,top8,+seed=mcast_half_blocked))
$(eval $(call mcq_top_test,mcast_order_pairs,top8,+seed=mcast_order_pairs +rounds=3))
$(eval $(call mcq_top_test,mcast_lossless_backpressure,top8,+seed=mcast_lossless_backpressure))
$(eval $(call mcq_regress_test,review_mcast_order,top32,+seed=review_mcast_order +trials=2))
$(eval $(call mcq_top_test,review_mcast_order8,top8,+seed=review_mcast_order8 +trials=4))
$(eval $(call mcq_top_test,mcast_weight,top8,+seed=mcast_weight +weights=0:1:3))
$(eval $(call mcq_top_test,review_mcast_alternate,top8,+seed=review_mcast_alternate +load=0.95 +slots=2500))

# Shortened performance runs (2,000 slots), at 8 ports in make test
$(eval $(call mcq_regress_test,perf_queue_n8_l080_short,top32,+seed=perf_queue_n8_l080 +ports=8 +load=0.8 +slots=2000))
$(eval $(call mcq_regress_test,perf_queue_n32_l090_short,top32,+seed=perf_queue_n32_l090 +ports=32 +load=0.9 +slots=2000))
$(eval $(call mcq_regress_test,perf_tput_uniform_short,top32,+seed=perf_tput_uniform +pattern=uniform +slots=2000))
$(eval $(call mcq_regress_test,perf_tput_diagonal_short,top32,+seed=perf_tput_diagonal +pattern=diagonal +slots=2000))
$(eval $(call mcq_regress_test,perf_tput_hotspot_short,top32,+seed=perf_tput_hotspot +pattern=hotspot +slots=2000))
$(eval $(call mcq_top_test,perf_queue_p8_n8_l080_short,top8,+seed=perf_queue_p8_n8_l080_short +ports=8 +load=0.8 +slots=2000))
$(foreach p,uniform diagonal hotspot,$(eval $(call mcq_top_test,perf_tput_p8_$(p)_short,top8,+seed=perf_tput_p8_$(p)_short +pattern=$(p) +slots=2000)))

# Admission thresholds, lossless stalls and port_up over long links
$(eval $(call mcq_top_test,lossy_no_drop,top8,+seed=lossy_no_drop_8p +load=0.8 +cycles=20000))
$(eval $(call mcq_top_test,admission_threshold,top8,+seed=admission_threshold_8p))
$(eval $(call mcq_top_test,lossless_hotspot_stall8,top8,+seed=lossless_hotspot_stall_8p +stall=8000))
$(eval $(call mcq_regress_test,lossless_hotspot_stall,top32,+seed=lossless_hotspot_stall_32p +stall=4000))
$(eval $(call mcq_top_test,port_up_link_delay,top8,+seed=port_up_link_delay_8p +delay=20))

# Port disable: full queues, several ports, right after each reset
$(eval $(call mcq_top_test,port_disable_full,top32,+seed=port_disable_full_32p +port=17))
$(eval $(call mcq_top_test,port_disable_full8,top8,+seed=port_disable_full_8p +port=5))
$(eval $(call mcq_top_test,port_disable_oq8,top8,+seed=port_disable_oq_8p +port=3))
$(eval $(call mcq_top_test,port_disable_several,top8,+seed=port_disable_several_8p +port=1))
$(eval $(call mcq_top_test,port_disable_after_reset,top8,+seed=port_disable_after_reset_8p +port=2))

# Memory errors injected into the RAM models
$(eval $(call mcq_top_test,ecc_ib_data,top8,+seed=ecc_ib_data_8p +ram=ib_data))
$(eval $(call mcq_top_test,ecc_ib_link,top8,+seed=ecc_ib_link_8p +ram=ib_link))
$(eval $(call mcq_top_test,ecc_ib_free_list,top8,+seed=ecc_ib_free_list_8p +ram=ib_free_list))
$(eval $(call mcq_top_test,ecc_oq_data,top8,+seed=ecc_oq_data_8p +ram=oq_data))
$(eval $(call mcq_top_test,quarantine_voq8,top8,+seed=quarantine_voq_8p +case=voq))
$(eval $(call mcq_top_test,quarantine_mcast8,top8,+seed=quarantine_mcast_8p +case=mcast))
$(eval $(call mcq_top_test,quarantine_walker8,top8,+seed=quarantine_walker_8p +case=walker))
$(eval $(call mcq_top_test,quarantine_owner_tag8,top8,+seed=quarantine_owner_tag_8p +case=owner_tag))
$(eval $(call mcq_regress_test,perf_queue_n32_l090_short_qps,top32,+seed=perf_queue_n32_l090_qps +ports=32 +load=0.9 +slots=2000 +starter=qps))
$(eval $(call mcq_regress_test,perf_tput_uniform_short_qps,top32,+seed=perf_tput_uniform_qps +pattern=uniform +slots=2000 +starter=qps))

# Lost free-list addresses beside eight full lossless reserves, and their return after a disable
$(eval $(call mcq_top_test,free_list_lossless,top8,+seed=free_list_lossless_8p))
$(eval $(call mcq_top_test,free_list_lossless_return,top8,+seed=free_list_lossless_return_8p +stride=3 +rounds=2))
$(eval $(call mcq_top_test,free_list_lossless_spread,top8,+seed=free_list_lossless_spread_8p +stride=3))

# Features combined under mixed unicast and multicast traffic: port disables, scheduler writes, memory errors, resets, back-pressure
$(eval $(call mcq_top_test,stress_disable_8p,top8,+seed=stress_disable_8p +cycles=12000))
$(eval $(call mcq_top_test,stress_sched_8p,top8,+seed=stress_sched_8p +sched=1 +cycles=12000))
$(eval $(call mcq_top_test,stress_ecc_8p,top8,+seed=stress_ecc_8p +sched=1 +ecc=1 +cycles=12000))
$(eval $(call mcq_top_test,stress_resets_8p,top8,+seed=stress_resets_8p +sched=1 +ecc=1 +resets=1 +cycles=12000))
$(eval $(call mcq_top_test,stress_backpressure_8p,top8,+seed=stress_backpressure_8p +disables=0 +backpressure=1 +gap_min=2000 +gap_max=5000 +cycles=12000))
$(eval $(call mcq_top_test,stress_mcast_flush_8p,top8,+seed=stress_mcast_flush_8p +self=1 +cells=2))
$(eval $(call mcq_top_test,stress_mcast_flush_outputs_8p,top8,+seed=stress_mcast_flush_outputs_8p +self=1 +outputs=1 +cells=2))
$(eval $(call mcq_top_test,stress_mcast_flush_partial_8p,top8,+seed=stress_mcast_flush_partial_8p +partial=1 +outputs=1 +cells=2))
$(eval $(call mcq_top_test,stress_edge_8p,top8,+seed=stress_edge_8p +span=6))
$(eval $(call mcq_top_test,stress_all_8p,top8,+seed=stress_all_long_a +sched=1 +ecc=1 +resets=1 +backpressure=1 +cycles=3500))
$(eval $(call mcq_top_test,stress_all_flap_8p,top8,+seed=stress_all_sweep_c +sched=1 +ecc=1 +resets=1 +backpressure=1 +cycles=4500))
# Review cases: full output queues under the queue-proportional starter, two multicast classes at one input, multicast through a nearly empty free list, a release coinciding with its claim
$(eval $(call mcq_top_test,review_qps_full_oq,top8,+seed=review_qps_full_oq_8p +starter=qps))
$(eval $(call mcq_top_test,review_mcast_two_classes,top8,+seed=review_mcast_two_classes_8p))
$(eval $(call mcq_top_test,review_mcast_free_list,top8,+seed=review_mcast_free_list_8p))
$(eval $(call mcq_top_test,mcast_claim_coincidence,top8,+seed=mcast_claim_coincidence_8p))
# Register changes at run time: class enable and map under traffic, reserve overcommit, pacer accumulator, a port flapping under held multicast cells
$(eval $(call mcq_top_test,class_runtime,top8,+seed=class_runtime_8p))
$(eval $(call mcq_top_test,reserve_overcommit,top8,+seed=reserve_overcommit_8p))
$(eval $(call mcq_top_test,pacing_burst,top8,+seed=pacing_burst_8p))
$(eval $(call mcq_top_test,mcast_flap_held,top8,+seed=mcast_flap_held_8p))

# Mixed unicast and multicast flows: throughput at 32 ports, and the review cases of the conditional release at 8 ports
$(eval $(call mcq_top_test,perf_tput_diagonal_mc25_short,top32,+seed=perf_tput_diagonal_mc25 +pattern=diagonal +mcast=0.25 +slots=2000))
$(eval $(call mcq_top_test,perf_tput_diagonal_mc50_short,top32,+seed=perf_tput_diagonal_mc50 +pattern=diagonal +mcast=0.5 +slots=2000))
$(eval $(call mcq_top_test,perf_tput_hotspot_mc_short,top32,+seed=perf_tput_hotspot_mc +pattern=hotspot +mcast=0.25 +slots=2000))
$(eval $(call mcq_top_test,review_mixed_sequence,top8,+seed=review_mixed_sequence_8p))
$(eval $(call mcq_top_test,review_mixed_qps,top8,+seed=review_mixed_qps_8p +starter=qps))
$(eval $(call mcq_top_test,review_mixed_late_claim,top8,+seed=review_mixed_late_claim_8p))
$(eval $(call mcq_top_test,review_mixed_disable,top8,+seed=review_mixed_disable_8p))
$(eval $(call mcq_top_test,review_mixed_quarantine,top8,+seed=review_mixed_quarantine_8p +case=mixed))
$(eval $(call mcq_top_test,review_mixed_walker,top8,+seed=review_mixed_walker_8p))
$(eval $(call mcq_top_test,review_mixed_head_advance,top8,+seed=review_mixed_head_advance_8p))
# Review cases of the disable and the quarantine against the conditional release: a disable at sixteen
# cycle offsets from the release of a multicast head, a quarantine after a disable, and a drain of a VOQ
# holding an ordinary, a conditional and an unreleased cell
$(eval $(call mcq_top_test,mixed_late_claim_disable,top8,+seed=mixed_late_claim_disable_8p +first=4 +offsets=16))
$(eval $(call mcq_top_test,mixed_quarantine_after_disable,top8,+seed=mixed_quarantine_after_disable_8p))
$(eval $(call mcq_top_test,mixed_drain_three_states,top8,+seed=mixed_drain_three_states_8p))
# Two ports disabled together, each input holding cells for the other output
$(eval $(call mcq_top_test,port_disable_input_and_output,top8,+seed=port_disable_input_and_output_8p))
# Counter timing at the pins, the counters' high words, and register rules at run time: PORT_UP_MIN, TX_CREDITS,
# MCAST_WEIGHT lowered in a rotation, an error log cleared in the cycle of an error, two ports logging at once
$(eval $(call mcq_top_test,counter_timing,top8,+seed=counter_timing_8p +rounds=3))
$(eval $(call mcq_top_test,counter_high_word,top8,+seed=counter_high_word_8p))
$(eval $(call mcq_top_test,port_up_min_runtime,top8,+seed=port_up_min_runtime_8p))
$(eval $(call mcq_top_test,tx_credits_runtime,top8,+seed=tx_credits_runtime_8p))
$(eval $(call mcq_top_test,mcast_weight_lowered,top8,+seed=mcast_weight_lowered_8p +from=48 +to=2 +oq_limit=16))
$(eval $(call mcq_top_test,ecc_log_clear_same_cycle,top8,+seed=ecc_log_clear_same_cycle_8p))
$(eval $(call mcq_top_test,ecc_log_lowest_port,top8,+seed=ecc_log_lowest_port_8p))
# Cells whose arrival spans a port disable: multicast outputs that go down between the first and last beat, a
# multicast cell held behind its head, every output down, unicast cells; then verdicts of cells cut short by rx_eop
# on beat 1, one to seven cycles after beat 0
$(eval $(call mcq_top_test,arrival_mcast_flap,top8,+seed=arrival_mcast_flap_8p))
$(eval $(call mcq_top_test,arrival_mcast_held,top8,+seed=arrival_mcast_held_8p))
$(eval $(call mcq_top_test,arrival_mcast_held_late,top8,+seed=arrival_mcast_held_late_8p +late=1))
$(eval $(call mcq_top_test,arrival_mcast_complete,top8,+seed=arrival_mcast_complete_8p +complete=1))
$(eval $(call mcq_top_test,arrival_mcast_all_down,top8,+seed=arrival_mcast_all_down_8p))
$(eval $(call mcq_top_test,arrival_mcast_all_down_lossless,top8,+seed=arrival_mcast_all_down_lossless_8p +lossless=1))
$(eval $(call mcq_top_test,arrival_unicast_drain,top8,+seed=arrival_unicast_drain_8p))
$(eval $(call mcq_top_test,arrival_unicast_flap,top8,+seed=arrival_unicast_flap_8p +flap=1))
$(eval $(call mcq_top_test,arrival_truncated_verdicts,top8,+seed=arrival_truncated_verdicts_8p))
# port_up low time over resets, disables and enables, and the reset cycles at port_up
$(eval $(call mcq_top_test,port_up_low_both_resets,top8,+seed=port_up_low_both_resets_8p))
$(eval $(call mcq_top_test,port_up_low_core_reset,top8,+seed=port_up_low_core_reset_8p))
$(eval $(call mcq_top_test,port_up_low_disabled_reset,top8,+seed=port_up_low_disabled_reset_8p))
$(eval $(call mcq_top_test,port_up_low_register_reset,top8,+seed=port_up_low_register_reset_8p))
