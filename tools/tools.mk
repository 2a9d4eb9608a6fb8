# tool commands, included by the top Makefile

# simulator: $(SIM_RUN) <sources and options> --top <top> --seed <n>
SIM_RUN = poppy sim --check on
SIM_LINT = poppy sim --lint-only

# synthesis elaboration check
ELAB_CHECK = gatesyn lint --rules chip --no-latches
SYNTH = gatesyn

# router and equivalence
PNR_EXE = laypnr
EQ_CHECK = eqcheck

# tools that the ci targets call
.PHONY: check-tools
check-tools:
	@for tool in poppy gatesyn; do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
