# Unit layout with the OpenROAD flow on ASAP7 (syn/pnr/config.mk and
# syn/pnr/constraint.sdc). Included by the top Makefile. make pnr lays out
# every unit of PNR_UNITS in parallel, runs the gate-level test and prints the
# report of syn/pnr_report.py, and make pnr-<unit> lays out one unit.

PNR_FULL_UNITS := mcq_ingress_port mcq_admission mcq_egress_sched
PNR_REDUCED_UNITS := mcq_ingress_buffer mcq_request_agg mcq_match_engine \
	mcq_mcast_sched mcq_crossbar mcq_csr mcq_output_queue
PNR_ALL_UNITS := $(PNR_FULL_UNITS) $(PNR_REDUCED_UNITS)
PNR_UNITS ?= $(PNR_ALL_UNITS)
PNR_DIR := $(BUILD)/pnr
PNR_THREADS ?= 2
# Units too large for a full layout run at a port count that keeps every
# structure of the unit
PNR_REDUCED_PORTS := 4
pnr_ports = $(if $(filter $(1),$(PNR_FULL_UNITS)),32,$(PNR_REDUCED_PORTS))

.PHONY: pnr pnr-report

# Memory of one layout in GB, which make pnr reserves while the unit runs.
# Detailed routing sets the peak. Measured: admission peaked at 2.4 GB, the
# ingress port at 2.9 GB and the egress scheduler at 3.6 GB. The match engine
# reached 5.7 GB and the multicast scheduler 7.7 GB before they were
# stopped, and the register block 9.0 GB. The crossbar was killed at 11.4 GB
# in its first routing iteration. The input buffer, output queue and request
# aggregation are guesses from their cell counts, not measurements.
PNR_MEMORY_mcq_ingress_buffer := 20
PNR_MEMORY_mcq_output_queue := 16
PNR_MEMORY_mcq_crossbar := 16
PNR_MEMORY_mcq_csr := 12
PNR_MEMORY_mcq_mcast_sched := 10
PNR_MEMORY_mcq_request_agg := 10
PNR_MEMORY_mcq_match_engine := 9
PNR_MEMORY_mcq_ingress_port := 4
PNR_MEMORY_mcq_admission := 4
PNR_MEMORY_mcq_egress_sched := 4
# The Icarus build of gate-sim peaks at 4.8 GB
PNR_MEMORY_GATE := 6
pnr_memory = $(or $(PNR_MEMORY_$(1)),4)

# make pnr starts units biggest first, while their memory fits PNR_MEMORY_GB
# (0 takes the machine's memory less 2 GB) and their threads fit PNR_CORES
# (0 takes every core). The scheduler runs make pnr-<unit> and make gate-sim,
# each with its log in $(PNR_DIR)/jobs, and goes on past a failure, so that
# the report covers every unit.
PNR_MEMORY_GB ?= 0
PNR_CORES ?= 0
# Not written as $(MAKE), so that make -n only prints the command
PNR_JOB_MAKE := $(MAKE)

pnr_report_command = python3 syn/pnr_report.py --work $(PNR_DIR) --period $(SYNTH_CLOCK_PS) \
	--signoff-script syn/pnr/signoff.tcl --gate-log $(GATE_DIR)/sim/run.log $(PNR_UNITS)

pnr:
	@test -n "$(FLOW_HOME)" || { echo "FAIL pnr: FLOW_HOME is not set"; exit 1; }
	@status=0; \
	python3 syn/run_jobs.py --memory $(PNR_MEMORY_GB) --cores $(PNR_CORES) \
	  --log-dir $(PNR_DIR)/jobs --make $(PNR_JOB_MAKE) \
	  $(foreach unit,$(PNR_UNITS),pnr-$(unit):$(call pnr_memory,$(unit)):$(PNR_THREADS)) \
	  gate-sim:$(PNR_MEMORY_GATE):1 || status=1; \
	echo; \
	$(pnr_report_command) || status=1; \
	exit $$status

pnr-report:
	@$(pnr_report_command)

# Sign-off of every finished layout of PNR_UNITS, without the flow
pnr-signoff: $(addprefix pnr-signoff-,$(PNR_UNITS))

$(foreach unit,$(PNR_ALL_UNITS),$(eval pnr-$(unit): $(PNR_DIR)/$(unit)/signoff.rpt))
.PHONY: pnr-signoff $(addprefix pnr-,$(PNR_ALL_UNITS)) $(addprefix pnr-signoff-,$(PNR_ALL_UNITS))

# The flow's own make runs without our job server and variables, so that
# our BUILD and JOBS do not reach it
pnr_flow = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL TMPDIR=/tmp TERM=xterm \
	  $(MAKE) --no-print-directory -C $(FLOW_HOME) \
	  DESIGN_CONFIG=$(abspath syn/pnr/config.mk) WORK_HOME=$(abspath $(PNR_DIR)/$(1)) \
	  PNR_REPO=$(abspath .) PNR_UNIT=$(1) PNR_PORTS=$(call pnr_ports,$(1)) \
	  NUM_CORES=$(PNR_THREADS)

# Sign-off figures of a finished layout (syn/pnr/signoff.tcl), read from its
# final database and parasitics through the flow's RUN_SCRIPT
define pnr_signoff_command
	@test -f $(PNR_DIR)/$(1)/results/asap7/$(1)/base/6_final.spef || \
	  { echo "FAIL pnr: $(1) has no finished layout in $(PNR_DIR)"; exit 1; }
	rm -f $(PNR_DIR)/$(1)/signoff.rpt $(PNR_DIR)/$(1)/signoff.rpt.part
	$(call pnr_flow,$(1)) PNR_SIGNOFF=$(abspath $(PNR_DIR)/$(1)/signoff.rpt.part) \
	  RUN_SCRIPT=$(abspath syn/pnr/signoff.tcl) RUN_LOG_NAME_STEM=signoff run \
	  > $(PNR_DIR)/$(1)/signoff.log 2>&1 || \
	  { tail -n 20 $(PNR_DIR)/$(1)/signoff.log; echo "FAIL pnr: sign-off of $(1) stopped"; exit 1; }
	@grep -qx end $(PNR_DIR)/$(1)/signoff.rpt.part || \
	  { echo "FAIL pnr: sign-off report of $(1) is incomplete"; exit 1; }
	mv $(PNR_DIR)/$(1)/signoff.rpt.part $(PNR_DIR)/$(1)/signoff.rpt
endef

define pnr_unit_rule
$(PNR_DIR)/$(1).done: $(call synth_unit_files,$(1)) syn/pnr/config.mk syn/pnr/constraint.sdc \
		syn/pnr/reset_exclude.tcl syn/pnr/reset_include.tcl syn/pnr/crossbar_pins.tcl \
		syn/pnr/pdn.tcl
	@test -n "$(FLOW_HOME)" || { echo "FAIL pnr: FLOW_HOME is not set"; exit 1; }
	rm -rf $(PNR_DIR)/$(1) $$@ $(PNR_DIR)/$(1).failed
	mkdir -p $(PNR_DIR)/$(1)
	$(call pnr_flow,$(1)) finish > $(PNR_DIR)/$(1)/flow.log 2>&1 || \
	  { touch $(PNR_DIR)/$(1).failed; \
	    echo "FAIL pnr: flow of $(1) stopped, log in $(PNR_DIR)/$(1)/flow.log"; exit 1; }
	touch $$@

$(PNR_DIR)/$(1)/signoff.rpt: $(PNR_DIR)/$(1).done syn/pnr/signoff.tcl
$(call pnr_signoff_command,$(1))

pnr-signoff-$(1):
$(call pnr_signoff_command,$(1))
endef
$(foreach unit,$(PNR_ALL_UNITS),$(eval $(call pnr_unit_rule,$(unit))))

# Failing endpoints of a finished unit, grouped by bus (syn/pnr/violators.tcl)
PNR_SLACK_LIMIT ?= 0
$(addprefix pnr-endpoints-,$(PNR_ALL_UNITS)): pnr-endpoints-%:
	@test -f $(PNR_DIR)/$*/results/asap7/$*/base/6_final.spef || \
	  { echo "FAIL pnr: $* has no finished layout in $(PNR_DIR)"; exit 1; }
	$(call pnr_flow,$*) PNR_SLACK_LIMIT=$(PNR_SLACK_LIMIT) \
	  RUN_SCRIPT=$(abspath syn/pnr/violators.tcl) RUN_LOG_NAME_STEM=endpoints run \
	  > $(PNR_DIR)/$*/endpoints.log 2>&1 || \
	  { tail -n 20 $(PNR_DIR)/$*/endpoints.log; echo "FAIL pnr: endpoint report of $* stopped"; exit 1; }
	@sed -n '/^endpoints /,$$p' $(PNR_DIR)/$*/endpoints.log | grep -E '^(endpoints |  )'
.PHONY: $(addprefix pnr-endpoints-,$(PNR_ALL_UNITS))
