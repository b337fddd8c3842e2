# Moselle-CIOQ build: lint, tests, elaboration, mutants and unit synthesis

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all

BUILD := build
JOBS ?= $(shell nproc)
TEST_TIMEOUT ?= 900

RTL_F := rtl/mcq.f
SVA_F := rtl/mcq_sva.f
MODELS_F := rtl/mcq_asap7_models.f
WAIVERS_VLT := rtl/lint/verilator_waivers.vlt
TOP := mcq_top

# Listed files, without comment lines
list_files = $(shell sed -e 's://.*$$::' $(1) 2>/dev/null)

.PHONY: all
all: lint test elab

# File lists: every file listed and present, every design module instantiated
.PHONY: filelist-check
filelist-check:
	@status=0; \
	for list in $(RTL_F) $(SVA_F) $(MODELS_F); do \
	  [ -f $$list ] || { echo "FAIL filelist: $$list is missing"; status=1; continue; }; \
	  for file in $$(sed -e 's://.*$$::' $$list); do \
	    [ -f $$file ] || { echo "FAIL filelist: $$list lists missing file $$file"; status=1; }; \
	  done; \
	  dups=$$(sed -e 's://.*$$::' $$list | sed '/^\s*$$/d' | sort | uniq -d); \
	  [ -z "$$dups" ] || { echo "FAIL filelist: $$list repeats $$dups"; status=1; }; \
	done; \
	for file in $$(find rtl -name '*.sv' | sort); do \
	  case $$file in \
	    *_chk.sv|*_bind.sv) list=$(SVA_F) ;; \
	    rtl/common/asap7/*) list=$(MODELS_F) ;; \
	    *) list=$(RTL_F) ;; \
	  esac; \
	  sed -e 's://.*$$::' $$list 2>/dev/null | grep -qxF $$file || \
	    { echo "FAIL filelist: $$file is not in $$list"; status=1; }; \
	done; \
	for file in $$(sed -e 's://.*$$::' $(RTL_F)); do \
	  module=$$(sed -n -E 's/^[[:space:]]*module[[:space:]]+(\w+).*/\1/p' $$file | head -1); \
	  [ -n "$$module" ] && [ "$$module" != $(TOP) ] || continue; \
	  grep -rlE "^[[:space:]]*$$module[[:space:]]*(#|\w+[[:space:]]*\()" rtl --include='*.sv' | \
	    grep -vE "_(chk|bind)\.sv$$" | grep -qvxF $$file || \
	    { echo "FAIL filelist: $$module in $(RTL_F) is instantiated by no design module"; status=1; }; \
	done; \
	last_chk=$$(grep -n '_chk\.sv' $(SVA_F) 2>/dev/null | tail -1 | cut -d: -f1 || true); \
	first_bind=$$(grep -n '_bind\.sv' $(SVA_F) 2>/dev/null | head -1 | cut -d: -f1 || true); \
	if [ -n "$$last_chk" ] && [ -n "$$first_bind" ] && [ "$$last_chk" -gt "$$first_bind" ]; then \
	  echo "FAIL filelist: $(SVA_F) must list every checker before the first bind"; status=1; \
	fi; \
	[ $$status -eq 0 ] && echo "filelist-check passed"; \
	exit $$status

# Lint: Verilator -Wall and slang on the shipped build (32 ports), at 4 ports,
# and on the ASAP7 macro path with the macro simulation models. The macro path
# is linted at 4 ports because the RAM shapes do not depend on the port count
# and Verilator needs several minutes for the 32-port design.
LINT_CONFIGS := p32 p4 p4_macros
lint_defines_p32 := MCQ_NUM_PORTS=32
lint_defines_p4 := MCQ_NUM_PORTS=4
lint_defines_p4_macros := MCQ_NUM_PORTS=4 MCQ_ASAP7_MACROS
lint_lists_p32 := $(RTL_F) $(SVA_F)
lint_lists_p4 := $(RTL_F) $(SVA_F)
lint_lists_p4_macros := $(RTL_F) $(MODELS_F) $(SVA_F)

# slang runs its default and extra warning groups plus the check for variables
# that are never assigned, and every warning fails
SLANG_FLAGS := -Wextra -Wunassigned-variable -Werror --error-limit=50

.PHONY: lint
lint: $(foreach config,$(LINT_CONFIGS),lint-verilator-$(config) lint-slang-$(config))
	@echo "lint passed"

lint-verilator-%: filelist-check
	@mkdir -p $(BUILD)/lint
	@echo "LINT verilator $*"
	@verilator --lint-only -Wall --top-module $(TOP) $(WAIVERS_VLT) \
	  $(addprefix +define+,$(lint_defines_$*)) $(addprefix -f ,$(lint_lists_$*)) \
	  > $(BUILD)/lint/verilator_$*.log 2>&1 || \
	  { cat $(BUILD)/lint/verilator_$*.log; echo "FAIL lint verilator $*"; exit 1; }; \
	  times > $(BUILD)/lint/verilator_$*.times

lint-slang-%: filelist-check
	@mkdir -p $(BUILD)/lint
	@echo "LINT slang $*"
	@slang $(SLANG_FLAGS) --top $(TOP) $(addprefix -D,$(lint_defines_$*)) \
	  $(addprefix -f ,$(lint_lists_$*)) > $(BUILD)/lint/slang_$*.log 2>&1 || \
	  { cat $(BUILD)/lint/slang_$*.log; echo "FAIL lint slang $*"; exit 1; }; \
	  times > $(BUILD)/lint/slang_$*.times

# Elaboration: Yosys reads the design through slang and fails on a latch, a
# combinational loop, or an undriven or multiply driven net. read_slang drives
# a variable that is never assigned with X, which check cannot see, so slang's
# own analysis looks for those first. read_slang flattens the design, so every
# port is elaborated separately. The 32-port run takes about 6 minutes and
# 6 GB, so make elab runs 16 and 4 ports and make elab-p32 the full size.
ELAB_PORTS := 16 4
ELAB_SCRIPT = read_slang -D MCQ_NUM_PORTS=$(1) -f $(RTL_F) --top $(TOP); \
	hierarchy -check -top $(TOP); proc; opt_clean; \
	select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr; \
	check -assert -nolatches

.PHONY: elab
elab: $(foreach ports,$(ELAB_PORTS),elab-p$(ports))
	@echo "elab passed"

elab-p%: filelist-check
	@mkdir -p $(BUILD)/elab
	@echo "ELAB $(TOP) at $* ports"
	@slang -Wnone -Wunassigned-variable -Werror --top $(TOP) -DMCQ_NUM_PORTS=$* -f $(RTL_F) \
	  > $(BUILD)/elab/p$*_slang.log 2>&1 || \
	  { cat $(BUILD)/elab/p$*_slang.log; echo "FAIL elab at $* ports: slang analysis"; exit 1; }
	@TMPDIR=/tmp TERM=xterm yosys -q -l $(BUILD)/elab/p$*.log -p '$(call ELAB_SCRIPT,$*)' \
	  > /dev/null 2>&1 || \
	  { grep -E "ERROR|Warning|Assert" $(BUILD)/elab/p$*.log | head -40; \
	    echo "FAIL elab at $* ports, log in $(BUILD)/elab/p$*.log"; exit 1; }; \
	  times > $(BUILD)/elab/p$*.times

# Tests. Every dv/unit/*/test.mk adds to UNIT_TESTS and dv/top/test.mk to
# TOP_TESTS, with <t>_TOP, <t>_FILES, <t>_CPP, <t>_DEFINES, <t>_ARGS and
# optionally <t>_BUILD and <t>_TIMEOUT.
UNIT_TESTS :=
UNIT_C_TESTS :=
TOP_TESTS :=
REGRESS_TESTS :=
-include $(sort $(wildcard dv/unit/*/test.mk))
-include dv/top/test.mk
PERF_TESTS :=
-include dv/top/perf.mk

TESTS := $(UNIT_TESTS) $(TOP_TESTS)
ALL_TESTS := $(TESTS) $(REGRESS_TESTS) $(PERF_TESTS)

# Tests run in parallel, in the caller's job slots when make was started with -j
TEST_JOBS = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS))
KNOWN_FAILING := dv/known_failing.txt

test_build = $(or $($(1)_BUILD),$(1))
test_timeout = $(or $($(1)_TIMEOUT),$(TEST_TIMEOUT))
BUILDS := $(sort $(foreach t,$(ALL_TESTS),$(call test_build,$(t))))

# Tests on the slowest builds are listed first, so that make -j starts those
# builds before the small ones
SLOW_BUILDS := top32 top8
slow_first = $(foreach b,$(SLOW_BUILDS),$(foreach t,$(1),$(if $(filter $(b),$(call test_build,$(t))),$(t)))) \
	$(foreach t,$(1),$(if $(filter $(SLOW_BUILDS),$(call test_build,$(t))),,$(t)))

# First test of each shared build gives its sources
build_owner = $(firstword $(foreach t,$(ALL_TESTS),$(if $(filter $(1),$(call test_build,$(t))),$(t))))

# Verilator writes the C++ and the compile is a sub-make that runs in the
# caller's job slots (or in BUILD_JOBS of its own when make runs without -j).
# The generated code is split into files of about 20,000 statements, and large
# functions are split too, so the 32-port model compiles in parallel.
BUILD_JOBS ?= $(JOBS)
VERILATOR_SPLIT := 20000
VERILATOR_FLAGS := --assert --timing -Wall -Wno-fatal -O2 --x-assign unique --x-initial unique
VERILATOR_CFLAGS := -CFLAGS "-I$(CURDIR)/dv/top -I$(CURDIR)/dv/common"

# A model with its own C++ main is built with --cc, any other with --main
model_kind = $(if $(strip $($(1)_CPP)),exe,main)
model_kind_flags = $(if $(filter exe,$(1)),--cc --exe,--main --exe)

# Coverage settings and make coverage
include dv/coverage/coverage.mk

verilator_command = verilator $(call model_kind_flags,$(call model_kind,$(1))) \
	$(VERILATOR_FLAGS) $(if $(call model_coverage,$(1)),$(COVERAGE_FLAGS)) \
	--output-split $(VERILATOR_SPLIT) --output-split-cfuncs $(VERILATOR_SPLIT) \
	-Mdir $(BUILD)/$(2) --top-module $($(1)_TOP) \
	$(addprefix +define+,$($(1)_DEFINES)) \
	$(addprefix -I,$(sort $(dir $(filter %.sv %.svh,$($(1)_FILES))))) \
	$(VERILATOR_CFLAGS) \
	$($(1)_FILES) $($(1)_CPP)

drop_pch = $(if $(MCQ_DROP_PCH),rm -f,true)

# Verilator's run-time library is compiled once for each kind of model, from
# a stub with the models' flags, and linked into every model instead of being
# compiled into each. The kinds differ because --main defines
# VL_TIME_CONTEXT, which changes inline code in the run-time headers. A copy
# of the tree (make mutants) sets VERILATOR_RUNTIME to this tree's libraries,
# which it then only reads.
VERILATOR_RUNTIME ?= $(CURDIR)/$(BUILD)/verilator_runtime
RUNTIME_OBJECTS := verilated.o verilated_threads.o verilated_timing.o verilated_dpi.o verilated_cov.o
runtime_library = $(VERILATOR_RUNTIME)/$(call model_kind,$(1))/libverilated.a
runtime_command = verilator $(call model_kind_flags,$(1)) $(VERILATOR_FLAGS) --coverage-line -Mdir . \
	--top-module mcq_runtime_stub mcq_runtime_stub.sv

# The library is compiled at -O3 rather than Verilator's -Os, because every
# assertion calls its assertion-control query twice a cycle and those calls
# took about a quarter of an 8-port profiling run
RUNTIME_OPT := OPT_GLOBAL=-O3

define runtime_rules
$(VERILATOR_RUNTIME)/$(1)/build.cmd: FORCE
	@mkdir -p $$(@D)
	@echo '$(call runtime_command,$(1)) $(RUNTIME_OPT)' > $$@.$$$$$$$$; \
	  cmp -s $$@.$$$$$$$$ $$@ || mv $$@.$$$$$$$$ $$@; rm -f $$@.$$$$$$$$

$(VERILATOR_RUNTIME)/$(1)/libverilated.a: $(VERILATOR_RUNTIME)/$(1)/build.cmd
	@echo "BUILD verilator runtime ($(1))"
	@echo 'module mcq_runtime_stub; initial #1 $$$$finish; endmodule' > $$(@D)/mcq_runtime_stub.sv
	+@cd $$(@D) && rm -f $$(@F) && $(call runtime_command,$(1)) > build.log 2>&1 && \
	  $$(MAKE) --no-print-directory -f Vmcq_runtime_stub.mk $(RUNTIME_OPT) $(RUNTIME_OBJECTS) \
	  $$(compile_jobs) \
	  >> build.log 2>&1 && ar rcs $$(@F) $(RUNTIME_OBJECTS) || \
	  { echo "NOBUILD verilator runtime ($(1)), log in $$(@D)/build.log"; exit 1; }; \
	  $(drop_pch) *.gch; times > build.times
endef
ifeq ($(origin VERILATOR_RUNTIME),file)
$(foreach kind,main exe,$(eval $(call runtime_rules,$(kind))))
endif

# Verilator compiles a model's C++ at -Os, which for many models costs more
# CPU time than it saves in their tests. The models listed here compile at -O0
# or -O1 instead, whichever took the fewest CPU seconds for the build and the
# model's tests of make test together. For example match_engine_p32 took
# 765 s to build and 41 s for its tests at -O1, 539 s and 489 s at -O0, and
# 1241 s and 50 s at -Os, and mcast_sched_p8 took 88 s and 59 s at -O0
# against 450 s and 17 s at -Os. The 8-port top level (top8) took 532 s and
# 1305 s at -O1 against 937 s and 1127 s at -Os. MODEL_OPT=-O0 on the command
# line does the same for every model, and run.py sets it for the mutant copies.
UNOPTIMIZED_BUILDS := request_agg_p8 request_agg_p4 ingress/buffer_p4 ingress/buffer_p4_macros \
	ingress/buffer_p32 mcast_sched_p8 mcast_sched_p4 crossbar_p32
LIGHTLY_OPTIMIZED_BUILDS := top8 match_engine_p32 csr_p32 match_engine_p8 ingress/buffer_p8
MODEL_OPT :=
model_opt = $(or $(MODEL_OPT),$(if $(filter $(1),$(UNOPTIMIZED_BUILDS)),-O0,$(if $(filter $(1),$(LIGHTLY_OPTIMIZED_BUILDS)),-O1)))
compile_command = $(MAKE) --no-print-directory -C $(BUILD)/$(2) -f V$($(1)_TOP).mk \
	VK_GLOBAL_OBJS= USER_LDLIBS=$(call runtime_library,$(1))$(if $(call model_opt,$(2)), OPT_FAST=$(call model_opt,$(2)))
compile_jobs = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(BUILD_JOBS))

# Headers beside a model's C++ and SystemVerilog sources, which the build
# also depends on
model_headers = $(wildcard $(addsuffix *.h,$(sort $(dir $($(1)_CPP)))) \
	$(addsuffix *.svh,$(sort $(dir $($(1)_FILES)))))

# Tests sharing a build must agree on what is compiled
define check_shared_build
$(foreach field,TOP FILES CPP DEFINES,$(if $(filter-out $(strip $($(2)_$(field))),$(strip $($(1)_$(field))))$(filter-out $(strip $($(1)_$(field))),$(strip $($(2)_$(field)))),$(error test $(1) shares build $(call test_build,$(1)) with $(2) but differs in _$(field))))
endef
$(foreach t,$(ALL_TESTS),$(call check_shared_build,$(t),$(call build_owner,$(call test_build,$(t)))))

# A build is redone when its command line, the run-time library or any source
# changes. With MCQ_DROP_PCH set in the environment, as CI sets it, the
# precompiled headers (two of about 87 MB a model) are removed once the model
# links, because CI builds some sixty models and as many mutant copies, and
# the headers alone filled 25 GB. They are kept otherwise, because without
# them a change to one test source recompiles the whole model. The model is removed when it is older than the library, because
# Verilator's makefile would not link it again. Tests that
# share a build can be started together (make -j test-a test-b), so the
# Verilator run holds a lock on its folder.
define build_rules
$(BUILD)/$(1)/build.cmd: FORCE
	@mkdir -p $(BUILD)/$(1)
	@echo '$(call verilator_command,$(2),$(1)) && $(call compile_command,$(2),$(1))' > $$@.$$$$$$$$; \
	  cmp -s $$@.$$$$$$$$ $$@ || mv $$@.$$$$$$$$ $$@; rm -f $$@.$$$$$$$$

$(BUILD)/$(1)/V$($(2)_TOP): $(BUILD)/$(1)/build.cmd $(call runtime_library,$(2)) \
	  $(wildcard $($(2)_FILES) $($(2)_CPP)) $(call model_headers,$(2)) \
	  $(if $(call model_coverage,$(2)),$(COVERAGE_VLT))
	@rm -f $(BUILD)/$(1)/build.failed
	@echo "BUILD $(1)"
	+@flock $(BUILD)/$(1)/build.lock sh -c '{ [ $$@ -nt $(call runtime_library,$(2)) ] || rm -f $$@; } && \
	  $(call verilator_command,$(2),$(1)) && \
	  $(call compile_command,$(2),$(1)) $$(compile_jobs)' > $(BUILD)/$(1)/build.log 2>&1 || \
	  { mkdir -p $(BUILD)/$(1); touch $(BUILD)/$(1)/build.failed; \
	    echo "NOBUILD $(1), log in $(BUILD)/$(1)/build.log"; exit 1; }; \
	  $(drop_pch) $(BUILD)/$(1)/*.gch; times > $(BUILD)/$(1)/build.times
endef
$(foreach b,$(BUILDS),$(eval $(call build_rules,$(b),$(call build_owner,$(b)))))

define test_rules
$(BUILD)/$(1)/result: $(BUILD)/$(call test_build,$(1))/V$($(1)_TOP)
	@dv/run_test.sh $(1) $(CURDIR)/$(BUILD)/$(call test_build,$(1))/V$($(1)_TOP) \
	  $(call test_timeout,$(1)) $(CURDIR)/$(BUILD)/$(1) $($(1)_ARGS)

.PHONY: test-$(1)
test-$(1):
	@rm -f $(BUILD)/$(1)/result
	@$(MAKE) --no-print-directory $(BUILD)/$(1)/result || true
	@dv/test_summary.sh $(BUILD) $(KNOWN_FAILING) $(1):$(call test_build,$(1))
endef
$(foreach t,$(ALL_TESTS),$(eval $(call test_rules,$(t))))
$(foreach t,$(UNIT_TESTS),$(eval unit-$(t): test-$(t)))
.PHONY: $(addprefix unit-,$(UNIT_TESTS))

# Plain C tests (<t>_SRC, <t>_CFLAGS) are compiled with the C compiler and
# run like a model
define c_test_rules
$(BUILD)/$(1)/$(1): $($(1)_SRC)
	@mkdir -p $$(@D)
	@echo "BUILD $(1)"
	@$(CC) $($(1)_CFLAGS) -o $$@ $$< > $(BUILD)/$(1)/build.log 2>&1 || \
	  { touch $(BUILD)/$(1)/build.failed; echo "NOBUILD $(1), log in $(BUILD)/$(1)/build.log"; exit 1; }

$(BUILD)/$(1)/result: $(BUILD)/$(1)/$(1)
	@dv/run_test.sh $(1) $(CURDIR)/$(BUILD)/$(1)/$(1) $(TEST_TIMEOUT) $(CURDIR)/$(BUILD)/$(1)
endef
$(foreach t,$(UNIT_C_TESTS),$(eval $(call c_test_rules,$(t))))

.PHONY: test
test:
	@[ -n "$(strip $(TESTS))" ] || { echo "FAIL test: no test is declared"; exit 1; }
	@rm -f $(foreach t,$(TESTS) $(UNIT_C_TESTS),$(BUILD)/$(t)/result)
	@$(MAKE) --no-print-directory -k $(TEST_JOBS) \
	  $(foreach t,$(call slow_first,$(TESTS)) $(UNIT_C_TESTS),$(BUILD)/$(t)/result) || true
	@dv/test_summary.sh $(BUILD) $(KNOWN_FAILING) \
	  $(foreach t,$(TESTS),$(t):$(call test_build,$(t))) $(foreach t,$(UNIT_C_TESTS),$(t):$(t))

# The 32-port runs that CI leaves out because of their length
.PHONY: regress
regress:
	@[ -n "$(strip $(REGRESS_TESTS))" ] || { echo "FAIL regress: no test is declared"; exit 1; }
	@rm -f $(foreach t,$(REGRESS_TESTS),$(BUILD)/$(t)/result)
	@$(MAKE) --no-print-directory -k $(TEST_JOBS) $(foreach t,$(REGRESS_TESTS),$(BUILD)/$(t)/result) || true
	@dv/test_summary.sh $(BUILD) $(KNOWN_FAILING) $(foreach t,$(REGRESS_TESTS),$(t):$(call test_build,$(t)))

# Full-length performance runs, outside CI because of their length
.PHONY: perf
perf:
	@[ -n "$(strip $(PERF_TESTS))" ] || { echo "FAIL perf: no test is declared"; exit 1; }
	@rm -f $(foreach t,$(PERF_TESTS),$(BUILD)/$(t)/result)
	@$(MAKE) --no-print-directory -k $(TEST_JOBS) $(foreach t,$(PERF_TESTS),$(BUILD)/$(t)/result) || true
	@dv/test_summary.sh $(BUILD) $(KNOWN_FAILING) $(foreach t,$(PERF_TESTS),$(t):$(call test_build,$(t)))

.PHONY: list-tests
list-tests:
	@for t in $(TESTS) $(UNIT_C_TESTS); do echo $$t; done

.PHONY: list-builds
list-builds:
	@$(foreach t,$(ALL_TESTS),echo $(t):$(call test_build,$(t));)

# Mutants: deliberate test bugs, each applied to a copy of the tree. The
# catching tests first run unchanged in this tree and its build folder. The
# copies then build from one make that joins the caller's job slots (or has
# JOBS of its own), so all their compiles share the machine.
.PHONY: mutants
mutants:
	+@python3 dv/mutants/run.py --build $(BUILD) --jobs $(JOBS)

# Formal proofs are written in formal/formal.mk
include formal/formal.mk

# Unit synthesis is written in syn/synth.mk
ifeq ($(wildcard syn/synth.mk),)
.PHONY: synth
synth:
	@echo "FAIL synth: syn/synth.mk is not present"; exit 1
else
include syn/synth.mk
endif
-include syn/pnr.mk
-include syn/gate.mk

.PHONY: clean
clean:
	rm -rf $(BUILD)

.PHONY: FORCE
FORCE:
