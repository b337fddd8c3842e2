# Unit synthesis: Yosys onto ASAP7 RVT cells with the RAMs on the platform's
# macros, then setup timing with OpenSTA at the slow corner. Included by the
# top Makefile. make synth runs every unit at 32 ports in parallel; one unit
# alone is make synth-<unit>, and SYNTH_UNITS picks a subset.

SYNTH_ALL_UNITS := mcq_ingress_port mcq_admission mcq_ingress_buffer mcq_request_agg \
	mcq_match_engine mcq_mcast_sched mcq_crossbar mcq_output_queue mcq_egress_sched mcq_csr
SYNTH_UNITS ?= $(SYNTH_ALL_UNITS)
SYNTH_DIR := $(BUILD)/synth
SYNTH_CLOCK_PS := 2353
SYNTH_PORTS ?= 32
SYNTH_LIB_SRC = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS := asap7sc7p5t_AO_RVT_SS_nldm_211120.lib \
	asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib \
	asap7sc7p5t_OA_RVT_SS_nldm_211120.lib \
	asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib \
	asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
# Every RAM shape the wrappers can pick (rtl/common/mcq_ram_asap7_pkg.sv)
SYNTH_MACRO_LIBS := fakeram7_256x256.lib fakeram7_64x256.lib fakeram7_2048x39.lib \
	fakeram7_128x64.lib fakeram7_256x34.lib fakeram7_256x32.lib \
	fakeregfile_128x64.lib fakeregfile_64x64.lib fakeregfile_32x46.lib

# Every RTL file but checkers and the switch top, which the wrappers replace.
# The macro simulation models sit one folder deeper and are not read, because
# the macros come from their Liberty files. slang takes the files in any order.
SYNTH_RTL_FILES = $(filter-out %_chk.sv %_bind.sv rtl/top/mcq_top.sv,$(sort $(wildcard rtl/*/*.sv)))
synth_unit_files = $(SYNTH_RTL_FILES) syn/$(1)_syn.sv

# Modules repeated across an array, synthesized once and kept as blocks
SYNTH_KEEP_mcq_request_agg := mcq_request_agg_row
# Engine blocks that can be synthesized on their own: their parameters are
# local, or the engine passes the defaults (the claims record and the
# late-fill unicast step). The slot state takes offsets from the engine and
# stays flat.
SYNTH_KEEP_mcq_match_engine := mcq_match_iter mcq_match_complete mcq_match_store \
	mcq_match_claims mcq_match_late \
	mcq_match_starter_draw mcq_match_starter_accept mcq_match_starter
SYNTH_KEEP_mcq_crossbar := mcq_crossbar_mux
SYNTH_KEEP_mcq_mcast_sched := mcq_mcast_sched_grant mcq_mcast_sched_head

# Kept blocks, and unit wrappers, mapped onto the cells without the generic
# abc pass of synth. At 32 ports that pass (its fraig and scorr) ran for over
# 13 minutes on the starter's draw and nine on the iteration bank without
# finishing. The timing-driven abc run onto the cells still restructures the
# logic with its own choice computation.
SYNTH_DIRECT_mcq_match_engine := $(SYNTH_KEEP_mcq_match_engine) mcq_match_engine_syn

# Modules whose mapping buffers every high-fanout input, flop output and kept
# block output (abc's buffer -p), and, where the module is a kept block, puts
# a buffer on each of its input pins, so that a net into an array of kept
# blocks sees one buffer per block
SYNTH_BUFFER_mcq_match_engine := $(SYNTH_KEEP_mcq_match_engine) mcq_match_engine_syn

# Kept blocks timed as Liberty models of themselves. The 32-port crossbar has
# about two million gates, more than OpenSTA reads in the memory we have.
SYNTH_ABSTRACT_mcq_crossbar := mcq_crossbar_mux
# Request aggregation repeats one row 32 times, so its rows are timed as models
SYNTH_ABSTRACT_mcq_request_agg := mcq_request_agg_row
# The engine's leaf blocks with flops are timed as models too, so that the
# timing run holds only the engine around them (syn/README.rst). The
# late-fill unicast step has no flop, and its model would carry an arc from
# nearly every one of its 4,166 inputs to every one of its 224 outputs, so it
# is read as a netlist, as is the starter around the models of its draws and
# acceptances.
SYNTH_ABSTRACT_mcq_match_engine := mcq_match_iter mcq_match_complete mcq_match_store \
	mcq_match_claims mcq_match_starter_draw mcq_match_starter_accept
# The multicast scheduler's heads and grants are timed as models too, because
# its flat timing is slow: at 16 ports OpenSTA took 16 minutes to the worst
# slack. The models read 35 ps optimistic at 8 ports (syn/README.rst).
SYNTH_ABSTRACT_mcq_mcast_sched := mcq_mcast_sched_grant mcq_mcast_sched_head

# Units searched in groups of this many inputs, because the search of
# OpenSTA grows with the square of the number of inputs (syn/sta_unit.tcl).
# Request aggregation has 44,698 inputs at 32 ports, most of them holds.
SYNTH_INPUT_GROUP_mcq_request_agg := 2048
SYNTH_INPUT_GROUP_mcq_match_engine := 2048
SYNTH_INPUT_GROUP_mcq_mcast_sched := 2048
SYNTH_INPUT_GROUP_mcq_crossbar := 4096

# Inputs that are constant in the switch top and not timed: the port number
# of a per-port unit is tied off at its instance
SYNTH_STATIC_INPUTS := port_id

# Memory of one unit's run in GB, which make synth reserves while the unit
# runs. The match engine peaked at 6.2 GB and request aggregation at 1.1 GB.
# The others are guesses from their cell counts, not measurements.
SYNTH_MEMORY_mcq_match_engine := 8
SYNTH_MEMORY_mcq_crossbar := 6
SYNTH_MEMORY_mcq_mcast_sched := 4
SYNTH_MEMORY_mcq_ingress_buffer := 4
SYNTH_MEMORY_mcq_output_queue := 3
SYNTH_MEMORY_mcq_csr := 3
SYNTH_MEMORY_mcq_request_agg := 2
synth_memory = $(or $(SYNTH_MEMORY_$(1)),2)

# make synth starts units biggest first, while their memory fits
# SYNTH_MEMORY_GB (0 takes the machine's memory less 2 GB) and one core each
# fits SYNTH_CORES (0 takes every core). The scheduler (syn/run_jobs.py) runs
# make synth-<unit> with its log in $(SYNTH_DIR)/jobs and goes on past a
# failure, and the summary follows.
SYNTH_MEMORY_GB ?= 0
SYNTH_CORES ?= 0
# Not written as $(MAKE), so that make -n only prints the command
SYNTH_JOB_MAKE := $(MAKE)

.PHONY: synth
synth: $(addprefix $(SYNTH_DIR)/lib/,$(SYNTH_LIBS) $(SYNTH_MACRO_LIBS))
	@status=0; \
	python3 syn/run_jobs.py --memory $(SYNTH_MEMORY_GB) --cores $(SYNTH_CORES) \
	  --log-dir $(SYNTH_DIR)/jobs --make $(SYNTH_JOB_MAKE) \
	  $(foreach unit,$(SYNTH_UNITS),synth-$(unit):$(call synth_memory,$(unit)):1) || status=1; \
	echo; \
	printf '%-22s %10s %10s %9s %7s\n' unit "WNS (ps)" cells flops macros; \
	for unit in $(SYNTH_UNITS); do \
	  line=$$(grep -E "^$$unit WNS -?[0-9]+ cells [0-9]+ flops [0-9]+ macros [0-9]+$$" \
	    $(SYNTH_DIR)/$$unit/summary.txt 2>/dev/null || true); \
	  if [ -z "$$line" ]; then echo "FAIL synth: no summary for $$unit"; status=1; continue; fi; \
	  set -- $$line; printf '%-22s %10s %10s %9s %7s\n' $$1 $$3 $$5 $$7 $$9; \
	  case "$$line" in *" WNS -"*) echo "FAIL synth: $$unit misses $(SYNTH_CLOCK_PS) ps"; status=1;; esac; \
	done; \
	exit $$status

$(foreach unit,$(SYNTH_ALL_UNITS),$(eval synth-$(unit): $(SYNTH_DIR)/$(unit)/timing.rpt))
.PHONY: $(addprefix synth-,$(SYNTH_ALL_UNITS))

$(SYNTH_DIR)/lib/%.lib: | $(SYNTH_DIR)/lib
	@test -n "$(FLOW_HOME)" || { echo "FAIL synth: FLOW_HOME is not set"; exit 1; }
	if [ -f $(SYNTH_LIB_SRC)/$*.lib.gz ]; then gunzip -c $(SYNTH_LIB_SRC)/$*.lib.gz > $@.$$$$; \
	else cp $(SYNTH_LIB_SRC)/$*.lib $@.$$$$; fi; \
	mv $@.$$$$ $@

$(SYNTH_DIR)/lib:
	mkdir -p $@

# One netlist, timing report and summary line per unit
define synth_unit_rule
$(SYNTH_DIR)/$(1)/timing.rpt: $(call synth_unit_files,$(1)) syn/synth_unit.tcl syn/sta_unit.tcl syn/sta_model.tcl \
		syn/abc.script \
		$(addprefix $(SYNTH_DIR)/lib/,$(SYNTH_LIBS) $(SYNTH_MACRO_LIBS))
	@test -f syn/$(1)_syn.sv -a -n "$(wildcard rtl/*/$(1).sv)" || \
	  { echo "FAIL synth: sources of $(1) missing"; exit 1; }
	rm -rf $(SYNTH_DIR)/$(1)
	mkdir -p $(SYNTH_DIR)/$(1)
	TMPDIR=/tmp TERM=xterm SYN_TOP=$(1)_syn SYN_KEEP="$(SYNTH_KEEP_$(1))" SYN_DIRECT="$(SYNTH_DIRECT_$(1))" \
	  SYN_BUFFER="$(SYNTH_BUFFER_$(1))" SYN_OUT=$(SYNTH_DIR)/$(1) \
	  SYN_FILES="$$(call synth_unit_files,$(1))" \
	  SYN_DEFINES="MCQ_NUM_PORTS=$(SYNTH_PORTS) MCQ_ASAP7_MACROS" \
	  SYN_LIB_DIR=$(SYNTH_DIR)/lib SYN_MACRO_LIBS="$(SYNTH_MACRO_LIBS)" SYN_CLOCK_PS=$(SYNTH_CLOCK_PS) \
	  SYN_ABC_SCRIPT=syn/abc.script \
	  yosys -q -l $(SYNTH_DIR)/$(1)/yosys.log -c syn/synth_unit.tcl
	for module in $(SYNTH_ABSTRACT_$(1)); do \
	  TMPDIR=/tmp SYN_MODULE=$$$$module SYN_OUT=$(SYNTH_DIR)/$(1) SYN_LIB_DIR=$(SYNTH_DIR)/lib \
	    SYN_MACRO_LIBS="$(SYNTH_MACRO_LIBS)" SYN_CLOCK_PS=$(SYNTH_CLOCK_PS) \
	    sta -no_init -no_splash -exit syn/sta_model.tcl > $(SYNTH_DIR)/$(1)/sta_$$$$module.log 2>&1; \
	  grep -q "^$$$$module model cells [0-9]* flops [0-9]*$$$$" $(SYNTH_DIR)/$(1)/sta_$$$$module.log || \
	    { echo "FAIL synth: no timing model of $$$$module, log in $(SYNTH_DIR)/$(1)/sta_$$$$module.log"; exit 1; }; \
	done
	TMPDIR=/tmp SYN_TOP=$(1)_syn SYN_UNIT=$(1) SYN_OUT=$(SYNTH_DIR)/$(1) SYN_ABSTRACT="$(SYNTH_ABSTRACT_$(1))" \
	  SYN_LIB_DIR=$(SYNTH_DIR)/lib SYN_MACRO_LIBS="$(SYNTH_MACRO_LIBS)" SYN_CLOCK_PS=$(SYNTH_CLOCK_PS) \
	  SYN_STATIC_INPUTS="$(SYNTH_STATIC_INPUTS)" SYN_INPUT_GROUP="$(SYNTH_INPUT_GROUP_$(1))" \
	  SYN_KEEP="$(SYNTH_KEEP_$(1))" \
	  sta -no_init -no_splash -exit syn/sta_unit.tcl > $(SYNTH_DIR)/$(1)/sta.log 2>&1
	grep -E "^$(1) WNS -?[0-9]+ cells [0-9]+ flops [0-9]+ macros [0-9]+$$$$" $(SYNTH_DIR)/$(1)/sta.log \
	  > $(SYNTH_DIR)/$(1)/summary.txt
	grep -q "^worst_setup_slack_ps " $$@
endef
$(foreach unit,$(SYNTH_ALL_UNITS),$(eval $(call synth_unit_rule,$(unit))))

# Flops per input buffer, counted before optimization (syn/README.rst,
# "Input-buffer flops"). The unit is per input, so its count is the figure.
FLOPS_INGRESS_DIR := $(SYNTH_DIR)/flops_ingress

.PHONY: flops-ingress
flops-ingress: $(call synth_unit_files,mcq_ingress_buffer) syn/flops.tcl syn/flop_count.py \
		$(addprefix $(SYNTH_DIR)/lib/,$(SYNTH_MACRO_LIBS))
	@rm -rf $(FLOPS_INGRESS_DIR)
	@mkdir -p $(FLOPS_INGRESS_DIR)
	@TMPDIR=/tmp TERM=xterm SYN_TOP=mcq_ingress_buffer_syn SYN_OUT=$(FLOPS_INGRESS_DIR) \
	  SYN_FILES="$(call synth_unit_files,mcq_ingress_buffer)" \
	  SYN_DEFINES="MCQ_NUM_PORTS=$(SYNTH_PORTS) MCQ_ASAP7_MACROS" \
	  SYN_LIB_DIR=$(SYNTH_DIR)/lib SYN_MACRO_LIBS="$(SYNTH_MACRO_LIBS)" \
	  yosys -q -l $(FLOPS_INGRESS_DIR)/yosys.log -c syn/flops.tcl > /dev/null 2>&1 || \
	  { echo "FAIL flops-ingress: Yosys failed, log in $(FLOPS_INGRESS_DIR)/yosys.log"; exit 1; }
	@python3 syn/flop_count.py $(FLOPS_INGRESS_DIR)/flops.json mcq_ingress_buffer_syn \
	  | tee $(FLOPS_INGRESS_DIR)/flops.txt
	@grep -qE "^mcq_ingress_buffer_syn flop cells [0-9]+ RAM flops [0-9]+ total [0-9]+$$" \
	  $(FLOPS_INGRESS_DIR)/flops.txt || { echo "FAIL flops-ingress: no count"; exit 1; }
	@rm -f $(FLOPS_INGRESS_DIR)/flops.json
