# formal proofs: each job is one task of a .sby file in dv/formal, named <file>-<task>
# sby exits nonzero on a failed, undecided or timed-out task; a failed job listed in the known issues
# is reported as known and does not fail the target

FORMAL_DIR := build/formal
FORMAL_PAR ?= $(shell nproc)
FORMAL_JOBS := tracker-work tracker-dwell ingress-prove ingress-cover egress-prove egress-cover order-prove order-cover \
  tracker-order8 tracker-order4 tracker-progress tracker-lost tracker-cover tracker-handoff \
  tracker-borrow tracker-borrowcover tracker-line tracker-retire tracker-retirecover \
  sweep-prove sweep-bound sweep-cover alloc-borrow alloc-bound alloc-cover pick-update pick-lookup pick-updateroom bankroom-gap \
  aio-prove aio-cover

.PHONY: formal $(addprefix formal-,$(FORMAL_JOBS))

$(addprefix formal-,$(FORMAL_JOBS)): formal-%:
	@mkdir -p $(FORMAL_DIR)
	@rm -rf $(FORMAL_DIR)/$*
	@echo "formal $*"
	@sby -f -d $(FORMAL_DIR)/$* dv/formal/$(word 1,$(subst -, ,$*)).sby \
	  $(word 2,$(subst -, ,$*)) >$(FORMAL_DIR)/$*.log 2>&1

formal:
	@$(MAKE) --no-print-directory -k -j $(FORMAL_PAR) $(addprefix formal-,$(FORMAL_JOBS)) || true
	@pass=0; fail=0; unexpected=0; \
	for job in $(FORMAL_JOBS); do \
	  status=$$(cut -d' ' -f1 $(FORMAL_DIR)/$$job/status 2>/dev/null); \
	  listed=0; grep -q "^$$job[[:space:]]" $(KNOWN_ISSUES) && listed=1; \
	  if [ "$$status" = PASS ]; then \
	    pass=$$((pass + 1)); \
	    if [ $$listed = 1 ]; then echo "$$job PASS (listed as a known issue: remove it from the list)"; \
	    else echo "$$job PASS"; fi; \
	  else \
	    fail=$$((fail + 1)); \
	    if [ $$listed = 1 ]; then echo "$$job KNOWN $${status:-ERROR}"; \
	    else echo "$$job $${status:-ERROR}"; unexpected=$$((unexpected + 1)); fi; \
	  fi; \
	done; \
	echo "formal: $$pass passed, $$fail failed"; \
	[ $$unexpected -eq 0 ]
