# formal proofs: each job is one task of a .sby file in dv/formal, named <file>-<task>
# sby exits nonzero on a failed, undecided or timed-out task

FORMAL_DIR := build/formal
FORMAL_PAR ?= $(shell nproc)
FORMAL_JOBS := ingress-prove ingress-cover egress-prove egress-cover order-prove order-cover \
  tracker-order8 tracker-order4 tracker-progress tracker-lost tracker-cover tracker-handoff \
  tracker-borrow tracker-borrowcover \
  sweep-prove sweep-bound sweep-cover pick-update pick-lookup pick-updateroom

.PHONY: formal $(addprefix formal-,$(FORMAL_JOBS))

$(addprefix formal-,$(FORMAL_JOBS)): formal-%:
	@mkdir -p $(FORMAL_DIR)
	@rm -rf $(FORMAL_DIR)/$*
	@echo "formal $*"
	@sby -f -d $(FORMAL_DIR)/$* dv/formal/$(word 1,$(subst -, ,$*)).sby \
	  $(word 2,$(subst -, ,$*)) >$(FORMAL_DIR)/$*.log 2>&1

formal:
	@$(MAKE) --no-print-directory -k -j $(FORMAL_PAR) $(addprefix formal-,$(FORMAL_JOBS)) || true
	@pass=0; fail=0; \
	for job in $(FORMAL_JOBS); do \
	  status=$$(cut -d' ' -f1 $(FORMAL_DIR)/$$job/status 2>/dev/null); \
	  echo "$$job $${status:-ERROR}"; \
	  if [ "$$status" = PASS ]; then pass=$$((pass + 1)); else fail=$$((fail + 1)); fi; \
	done; \
	echo "formal: $$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]
