# line and branch coverage of the RTL: the top-level testbench built by Verilator at the reduced
# size, the top-level tests run on it, and the passing runs merged; each figure must reach 90%,
# and every cover property of the bound checkers is reported as hit or not hit

VL_TB_DIR := build/tb_vl
COV_DIR := build/coverage
COV_TARGET := 90
VL_JOBS ?= $(TEST_JOBS)

# each group of tests compiles as a function of its own (run_group_test in dv/tb/tb.sv), and the
# split output lets the compiler take the files in parallel
# the model is compiled without optimization, because at -O1 the largest file took over four times
# as long to compile
VL_OPT ?= -O0
VL_TB_FLAGS := --binary --timing --assert --coverage-line --coverage-user -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
  --output-split 20000 --output-split-cfuncs 2000 -CFLAGS $(VL_OPT) -j $(VL_JOBS)

# every top-level test runs at the reduced size whatever size it asks for, except the performance
# measurements, whose targets hold for the shipped build, the runs from random register values,
# whose start is an option of the other simulator, and the known failing tests, whose runs stop at
# their first error and are never merged
COV_KNOWN := $(shell awk '{ print $$1 }' $(KNOWN_ISSUES))
COV_TESTS := $(filter-out $(PERF_TESTS) $(COV_KNOWN) %_random_start_1 %_random_start_2 %_random_start_3,\
  $(foreach t,$(TEST_ORDER),$(if $($(t)_TOP),,$(t))))

# a test that runs the body of a performance measurement at another size is left out as well,
# because the bound it checks holds only for the pools it asks for (way_disable_full_load did not
# finish its sweep in 400,000 cycles with the reduced pools)
PERF_BODIES := $(foreach t,$(PERF_TESTS),$($(t)_TEST))
COV_TESTS := $(foreach t,$(COV_TESTS),$(if $(filter $(PERF_BODIES),$($(t)_TEST)),,$(t)))

# the removal under load checks first that the other sockets keep the address map busy, which the
# reduced tracker pools cannot do (about 310 picks in 1,000 cycles on the coverage build)
COV_TESTS := $(filter-out remove_load_%,$(COV_TESTS))

# the coverage runs that repeat a run of make test: same testbench, same size, same seed
same_size = $(if $(filter-out $(SMALL),$($(1)_PARAMS))$(filter-out $($(1)_PARAMS),$(SMALL)),,$(1))
COV_REPEATS := $(strip $(foreach t,$(COV_TESTS),$(call same_size,$(t))))

# a test that asks for a smaller filter is told its set count, so that a test whose length grows
# with the filter (order_evict_deadlock, perf_counters) keeps to that many sets of the 512
cov_sets = $(patsubst -GPF_SETS=%,+FILTER_SETS=%,$(filter -GPF_SETS=%,$($(1)_PARAMS)))

.PHONY: tb-verilator coverage $(addprefix cov-,$(COV_TESTS))

tb-verilator:
	@mkdir -p build
	verilator $(VL_TB_FLAGS) dv/tb/tb.vlt dv/tests/coverage.vlt -f $(RTL_F) -f $(TB_F) $(CHECKERS) \
	  --top-module tb $(SMALL) -Mdir $(VL_TB_DIR) >$(VL_TB_DIR).log 2>&1 || { tail -30 $(VL_TB_DIR).log; exit 1; }

# a failing run stops at its first error and writes no coverage
$(addprefix cov-,$(COV_TESTS)): cov-%:
	@mkdir -p $(COV_DIR)
	@rm -f $(COV_DIR)/$*.log $(COV_DIR)/$*.rc $(COV_DIR)/$*.dat
	@echo "coverage run $*"
	@$(VL_TB_DIR)/Vtb +TEST=$($*_TEST) +SEED=$($*_SEED) $($*_ARGS) $(call cov_sets,$*) +verilator+seed+$($*_SEED) \
	  +verilator+coverage+file+$(COV_DIR)/$*.dat >$(COV_DIR)/$*.log 2>&1; echo $$? >$(COV_DIR)/$*.rc

coverage: tb-verilator
	@rm -rf $(COV_DIR)
	@$(MAKE) --no-print-directory -k -j $(TEST_JOBS) $(addprefix cov-,$(COV_TESTS))
	@sh dv/tests/summary.sh $(COV_DIR) $(KNOWN_ISSUES) $(COV_TESTS); echo $$? >$(COV_DIR)/summary.rc
	@verilator_coverage --write $(COV_DIR)/merged.dat $$(for t in $(COV_TESTS); do \
	  if [ "$$(cat $(COV_DIR)/$$t.rc)" = 0 ] && grep -q "^PASS " $(COV_DIR)/$$t.log; then echo $(COV_DIR)/$$t.dat; fi; done)
	@verilator_coverage --annotate $(COV_DIR)/annotated $(COV_DIR)/merged.dat >/dev/null
	@verilator_coverage --report summary $(COV_DIR)/merged.dat | grep -E '^ +(line|branch) ' | tee $(COV_DIR)/summary.txt
	@sh dv/tests/covers.sh $(COV_DIR)/merged.dat >$(COV_DIR)/covers.txt || { cat $(COV_DIR)/covers.txt; exit 1; }
	@grep -v '^hit ' $(COV_DIR)/covers.txt || true
	@awk -v target=$(COV_TARGET) '{ sub("%", "", $$3); if ($$3 + 0 < target) low = 1 } \
	  END { if (NR != 2) { print "coverage: line or branch figure missing"; exit 1 } \
	  if (low) { print "coverage: below " target "%"; exit 1 } }' $(COV_DIR)/summary.txt
	@test "$$(cat $(COV_DIR)/summary.rc)" = 0 || { echo "coverage: a test failed that is not a known issue"; exit 1; }
