# Unit tests of the common pieces

UNIT_TESTS += common_secded
common_secded_TOP := mcq_secded_tb
common_secded_FILES := \
	rtl/pkg/mcq_pkg.sv \
	rtl/common/mcq_secded_pkg.sv \
	rtl/common/mcq_secded_enc.sv \
	rtl/common/mcq_secded_dec.sv \
	dv/unit/common/mcq_secded_tb.sv
common_secded_CPP := dv/unit/common/secded_main.cpp
common_secded_DEFINES :=
common_secded_ARGS := +seed=secded_sweep

UNIT_TESTS += common_rr_pick
common_rr_pick_TOP := mcq_rr_pick_tb
common_rr_pick_FILES := \
	rtl/common/mcq_rr_pick.sv \
	rtl/common/mcq_rr_pick_chk.sv \
	rtl/common/mcq_rr_pick_bind.sv \
	dv/unit/common/mcq_rr_pick_tb.sv
common_rr_pick_CPP :=
common_rr_pick_DEFINES :=
common_rr_pick_ARGS :=

UNIT_TESTS += common_fifo
common_fifo_TOP := mcq_fifo_tb
common_fifo_FILES := \
	dv/unit/common/mcq_unit_random_pkg.sv \
	rtl/common/mcq_fifo.sv \
	rtl/common/mcq_reset_arm_chk.sv \
	rtl/common/mcq_fifo_chk.sv \
	rtl/common/mcq_fifo_bind.sv \
	dv/unit/common/mcq_fifo_tb_lane.sv \
	dv/unit/common/mcq_fifo_tb.sv
common_fifo_CPP :=
common_fifo_DEFINES :=
common_fifo_ARGS := +seed=fifo_churn

UNIT_TESTS += common_reset_sync
common_reset_sync_TOP := mcq_reset_sync_tb
common_reset_sync_FILES := \
	rtl/pkg/mcq_pkg.sv \
	dv/unit/common/mcq_unit_random_pkg.sv \
	rtl/common/mcq_reset_sync.sv \
	rtl/common/mcq_reset_leaf.sv \
	rtl/common/mcq_reset_stage_chk.sv \
	rtl/common/mcq_reset_sync_bind.sv \
	rtl/common/mcq_reset_leaf_bind.sv \
	dv/unit/common/mcq_reset_sync_tb.sv
common_reset_sync_CPP :=
common_reset_sync_DEFINES :=
common_reset_sync_ARGS := +seed=reset_sync_toggle

# RAM wrappers against the ASAP7 tile arrays, once with the behavioural model
# and once with the wrapper's own flop-or-macro choice. Probes bound into the
# tile arrays count them, so a wrapper that takes the wrong path is caught.
COMMON_RAM_FILES := \
	dv/unit/common/mcq_unit_random_pkg.sv \
	dv/unit/common/mcq_ram_tb_pkg.sv \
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
	rtl/common/mcq_ram_1p_chk.sv \
	rtl/common/mcq_ram_1r1w_chk.sv \
	rtl/common/mcq_ram_1p_bind.sv \
	rtl/common/mcq_ram_1r1w_bind.sv \
	dv/unit/common/mcq_ram_tb_sram_probe.sv \
	dv/unit/common/mcq_ram_tb_regfile_probe.sv \
	dv/unit/common/mcq_ram_tb_bind.sv \
	dv/unit/common/mcq_ram_tb_1p_lane.sv \
	dv/unit/common/mcq_ram_tb_1r1w_lane.sv \
	dv/unit/common/mcq_ram_tb.sv

UNIT_TESTS += common_ram_model
common_ram_model_TOP := mcq_ram_tb
common_ram_model_FILES := $(COMMON_RAM_FILES)
common_ram_model_CPP :=
common_ram_model_DEFINES :=
common_ram_model_ARGS := +test=common_ram_model +seed=ram_model_mixed

UNIT_TESTS += common_ram_macros
common_ram_macros_TOP := mcq_ram_tb
common_ram_macros_FILES := $(COMMON_RAM_FILES)
common_ram_macros_CPP :=
common_ram_macros_DEFINES := MCQ_ASAP7_MACROS
common_ram_macros_ARGS := +test=common_ram_macros +seed=ram_macros_mixed
