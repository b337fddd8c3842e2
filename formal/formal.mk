# Formal proofs with SymbiYosys at four ports. Each entry is <folder>_<task>
# of formal/<folder>/<folder>.sby. A proof passes only when sby reports PASS
# within FORMAL_TIMEOUT seconds; a failure, an error, an undecided proof or a
# time-out fails the target. The cover tasks show that the assumptions leave
# the checked events reachable.
FORMAL_PROOFS := match_free_bmc match_free_cover voq_bmc voq_cover order_bmc order_cover \
  mcast_narrow_bmc mcast_narrow_cover match_mcast_bmc match_mcast_cover datapath_bmc datapath_cover \
  datapath_oq_bmc datapath_oq_cover datapath_xbar_kind
FORMAL_TIMEOUT ?= 900

formal_folder = $(firstword $(subst _, ,$(1)))
formal_task = $(patsubst $(call formal_folder,$(1))_%,%,$(1))

define formal_rule
.PHONY: formal-$(1)
formal-$(1):
	@mkdir -p $(BUILD)/formal
	@rm -f $(BUILD)/formal/$(1).result
	@echo "FORMAL $(1)"
	@start=$$$$(date +%s); rc=0; \
	( cd formal/$(call formal_folder,$(1)) && TMPDIR=/tmp TERM=xterm \
	  timeout --kill-after=10 $(FORMAL_TIMEOUT) sby -f -d $(CURDIR)/$(BUILD)/formal/$(1) \
	  $(call formal_folder,$(1)).sby $(call formal_task,$(1)) ) > $(BUILD)/formal/$(1).log 2>&1 || rc=$$$$?; \
	elapsed=$$$$(( $$$$(date +%s) - start )); \
	if [ $$$$rc -eq 0 ] && grep -q "DONE (PASS" $(BUILD)/formal/$(1).log; then \
	  echo "PASS $(1) $$$${elapsed}s" | tee $(BUILD)/formal/$(1).result; \
	else \
	  grep -E "summary|Assert failed|ERROR" $(BUILD)/formal/$(1).log | tail -8 || true; \
	  echo "FAIL $(1) rc $$$$rc after $$$${elapsed}s, log in $(BUILD)/formal/$(1).log" | \
	    tee $(BUILD)/formal/$(1).result; \
	  exit 1; \
	fi
endef
$(foreach proof,$(FORMAL_PROOFS),$(eval $(call formal_rule,$(proof))))

.PHONY: formal
formal:
	@status=0; \
	for proof in $(FORMAL_PROOFS); do \
	  $(MAKE) --no-print-directory formal-$$proof || status=1; \
	done; \
	echo "Formal results:"; \
	for proof in $(FORMAL_PROOFS); do \
	  cat $(BUILD)/formal/$$proof.result 2>/dev/null || echo "FAIL $$proof: no result"; \
	done; \
	exit $$status
