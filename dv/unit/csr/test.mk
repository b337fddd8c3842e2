# Unit tests of the control and status unit

CSR_FILES := \
	rtl/pkg/mcq_pkg.sv \
	rtl/common/mcq_ram_asap7_pkg.sv \
	rtl/if/mcq_cfg_if.sv \
	rtl/if/mcq_event_if.sv \
	rtl/if/mcq_flush_if.sv \
	rtl/common/mcq_ram_1r1w.sv \
	rtl/common/mcq_ram_1r1w_asap7.sv \
	rtl/common/mcq_reset_arm_chk.sv \
	rtl/common/mcq_ram_1r1w_chk.sv \
	rtl/common/mcq_ram_1r1w_bind.sv \
	rtl/csr/mcq_csr_apb.sv \
	rtl/csr/mcq_csr_regs.sv \
	rtl/csr/mcq_csr_port_state.sv \
	rtl/csr/mcq_csr_acc_count.sv \
	rtl/csr/mcq_csr_acc.sv \
	rtl/csr/mcq_csr_counters.sv \
	rtl/csr/mcq_csr_ecc_log.sv \
	rtl/csr/mcq_csr.sv \
	rtl/csr/mcq_csr_chk.sv \
	rtl/csr/mcq_csr_counters_chk.sv \
	rtl/csr/mcq_csr_acc_count_chk.sv \
	rtl/csr/mcq_csr_bind.sv \
	dv/unit/common/mcq_unit_random_pkg.sv \
	dv/unit/csr/mcq_csr_tb_pkg.sv \
	dv/unit/csr/mcq_csr_tb.sv

# Each size is built once and shared by its tests
define CSR_TEST
UNIT_TESTS += csr_$(1)_p$(2)
csr_$(1)_p$(2)_TOP := mcq_csr_tb
csr_$(1)_p$(2)_FILES := $$(CSR_FILES)
csr_$(1)_p$(2)_CPP :=
csr_$(1)_p$(2)_DEFINES := MCQ_NUM_PORTS=$(2)
csr_$(1)_p$(2)_ARGS := +test=$(1) +seed=$(3) +name=csr_$(1)_p$(2) +verilator+quiet
csr_$(1)_p$(2)_BUILD := csr_p$(2)
endef

$(eval $(call CSR_TEST,regs,4,csr_regs_alder))
$(eval $(call CSR_TEST,port_up,4,csr_port_up_birch))
$(eval $(call CSR_TEST,irq,4,csr_irq_cedar))
$(eval $(call CSR_TEST,counters,4,csr_counters_dogwood))
$(eval $(call CSR_TEST,reset,4,csr_reset_elm))
$(eval $(call CSR_TEST,regs,32,csr_regs_fir))
$(eval $(call CSR_TEST,port_up,32,csr_port_up_hazel))
$(eval $(call CSR_TEST,irq,32,csr_irq_juniper))
$(eval $(call CSR_TEST,counters,32,csr_counters_larch))
$(eval $(call CSR_TEST,reset,32,csr_reset_maple))
$(eval $(call CSR_TEST,flush,4,csr_flush_p4_oak))
$(eval $(call CSR_TEST,flush,32,csr_flush_p32_poplar))
$(eval $(call CSR_TEST,ecc_log,4,csr_ecc_log_p4_rowan))
$(eval $(call CSR_TEST,ecc_log,32,csr_ecc_log_p32_spruce))
$(eval $(call CSR_TEST,port_up_resets,4,csr_port_up_resets_p4_tamarack))
$(eval $(call CSR_TEST,port_up_resets,32,csr_port_up_resets_p32_willow))

# The register header is plain C99. This test is compiled with the C
# compiler, not Verilator, and prints PASS csr_header or FAIL csr_header.
UNIT_C_TESTS += csr_header
csr_header_SRC := dv/unit/csr/mcq_regs_check.c
csr_header_CFLAGS := -std=c99 -Wall -Wextra -Werror -pedantic -Isw

# Register resets of one cycle in mid-traffic, on a bench of its own
CSR_SHORT_RESET_FILES := \
	$(filter-out dv/unit/csr/mcq_csr_tb_pkg.sv dv/unit/csr/mcq_csr_tb.sv,$(CSR_FILES)) \
	dv/unit/csr/mcq_csr_short_reset_tb.sv

UNIT_TESTS += csr_short_reset_p4
csr_short_reset_p4_TOP := mcq_csr_short_reset_tb
csr_short_reset_p4_FILES := $(CSR_SHORT_RESET_FILES)
csr_short_reset_p4_CPP :=
csr_short_reset_p4_DEFINES := MCQ_NUM_PORTS=4
csr_short_reset_p4_ARGS := +seed=csr_short_reset_rowan +name=csr_short_reset_p4 +verilator+quiet
csr_short_reset_p4_BUILD := csr_short_reset_p4
