# Formal proofs with SymbiYosys at four ports. Each entry is <folder>_<task>
# of formal/<folder>/<folder>.sby. A proof passes only when sby reports PASS
# within its time limit, so a failure, an error, an undecided proof or a
# time-out fails the target. The cover tasks show that the assumptions leave
# the checked events reachable.

# The longest proofs come first, so that make -j starts them at once
FORMAL_PROOFS := match_free_bmc datapath_bmc mcast_narrow_bmc datapath_oq_bmc \
  datapath_oq_cover_late match_mcast_bmc datapath_oq_cover_early match_free_cover \
  match_mcast_cover voq_bmc datapath_cover voq_cover order_bmc match_stage_kind \
  match_stage_cover mcast_narrow_cover datapath_xbar_kind order_cover

# The order unit on two outputs and two classes, deep enough for a conditional
# release and its dequeue
FORMAL_PROOFS += order_narrow_bmc order_narrow_cover
FORMAL_PROOFS += csr_kind_rx csr_kind_flush csr_kind_ecc csr_cover_rx csr_log_kind csr_log_cover

# The same with up to eight matchings in flight between the take of a cell
# and its issue. The bmc is one of the longest, so it goes first.
FORMAL_PROOFS := order_flight_bmc $(FORMAL_PROOFS) order_flight_cover

# Request aggregation against the engine's rules, for every matching
FORMAL_PROOFS += voq_agg_kind voq_agg_cover

# Every proof gets the same limit, so that the whole stage fits in about ten
# minutes when the proofs run side by side (make -j formal).
FORMAL_TIMEOUT ?= 900

# Proofs run in parallel, in the caller's job slots when make was started with -j
FORMAL_JOBS = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS))

formal_folder = $(firstword $(subst _, ,$(1)))
formal_task = $(patsubst $(call formal_folder,$(1))_%,%,$(1))

# formal-run-<entry> always records a result, and formal-<entry> fails on it
define formal_rule
.PHONY: formal-run-$(1) formal-$(1)
formal-run-$(1):
	@mkdir -p $(BUILD)/formal
	@rm -f $(BUILD)/formal/$(1).result
	@start=$$$$(date +%s); rc=0; \
	( cd formal/$(call formal_folder,$(1)) && TMPDIR=/tmp TERM=xterm \
	  timeout --kill-after=10 $(FORMAL_TIMEOUT) sby -f -d $(CURDIR)/$(BUILD)/formal/$(1) \
	  $(call formal_folder,$(1)).sby $(call formal_task,$(1)) ) > $(BUILD)/formal/$(1).log 2>&1 || rc=$$$$?; \
	elapsed=$$$$(( $$$$(date +%s) - start )); \
	cpu=$$$$(sed -n 's/.*Elapsed process time.*(\([0-9]*\)).*/\1/p' $(BUILD)/formal/$(1).log | tail -1); \
	if [ $$$$rc -eq 0 ] && grep -q "DONE (PASS" $(BUILD)/formal/$(1).log; then \
	  echo "PASS $(1) $$$${elapsed}s wall, $$$${cpu:-?}s process" > $(BUILD)/formal/$(1).result; \
	else \
	  grep -E "summary|Assert failed|ERROR" $(BUILD)/formal/$(1).log | tail -8 || true; \
	  echo "FAIL $(1) rc $$$$rc after $$$${elapsed}s, log in $(BUILD)/formal/$(1).log" \
	    > $(BUILD)/formal/$(1).result; \
	fi; \
	cat $(BUILD)/formal/$(1).result

formal-$(1): formal-run-$(1)
	@grep -q "^PASS" $(BUILD)/formal/$(1).result
endef
$(foreach proof,$(FORMAL_PROOFS),$(eval $(call formal_rule,$(proof))))

.PHONY: formal
formal:
	@$(MAKE) --no-print-directory $(FORMAL_JOBS) $(addprefix formal-run-,$(FORMAL_PROOFS))
	@status=0; \
	echo "Formal results:"; \
	for proof in $(FORMAL_PROOFS); do \
	  cat $(BUILD)/formal/$$proof.result 2>/dev/null || echo "FAIL $$proof: no result"; \
	  grep -qs "^PASS" $(BUILD)/formal/$$proof.result || status=1; \
	done; \
	exit $$status

# Cycle-exact miter of the match engine against the engine of an earlier
# revision, at 4 ports. It compares two revisions, so it is not part of make
# formal. The induction proves every net of the same name equal (Yosys
# equiv_induct), and the bounded run checks the outputs from reset.
EQUIV_REFERENCE ?= 79063e1
EQUIV_TIMEOUT ?= 2400
EQUIV_DIR = $(BUILD)/formal/equiv_engine

.PHONY: formal-equiv-engine
formal-equiv-engine:
	@formal/equiv/reference.sh $(EQUIV_REFERENCE) $(CURDIR)/$(EQUIV_DIR)
	@cp formal/equiv/equiv.sby $(EQUIV_DIR)/
	@start=$$(date +%s); \
	if ( cd $(EQUIV_DIR) && timeout --kill-after=10 $(EQUIV_TIMEOUT) \
	  yosys -q -l induct.log -s $(CURDIR)/formal/equiv/induct.ys > /dev/null 2>&1 ); then \
	  echo "PASS equiv_engine_induct against $(EQUIV_REFERENCE) $$(( $$(date +%s) - start ))s"; \
	else \
	  echo "FAIL equiv_engine_induct against $(EQUIV_REFERENCE), log in $(EQUIV_DIR)/induct.log"; exit 1; \
	fi
	@start=$$(date +%s); \
	( cd $(EQUIV_DIR) && TMPDIR=/tmp TERM=xterm timeout --kill-after=10 $(EQUIV_TIMEOUT) \
	  sby -f -d bmc equiv.sby bmc ) > $(EQUIV_DIR)/bmc.log 2>&1 || true; \
	if grep -q "DONE (PASS" $(EQUIV_DIR)/bmc.log; then \
	  echo "PASS equiv_engine_bmc against $(EQUIV_REFERENCE) $$(( $$(date +%s) - start ))s"; \
	else \
	  grep -E "summary|Assert failed|ERROR" $(EQUIV_DIR)/bmc.log | tail -8; \
	  echo "FAIL equiv_engine_bmc against $(EQUIV_REFERENCE), log in $(EQUIV_DIR)/bmc.log"; exit 1; \
	fi
