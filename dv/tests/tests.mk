# top-level tests: make test runs them all, make perf the latency and throughput measurements
# each test sets NAME_TEST (the +TEST name), NAME_SEED, and optionally NAME_ARGS and NAME_PARAMS;
# a unit test also sets NAME_FILES and NAME_TOP in place of the top-level testbench

TEST_DIR := build/test
TB_F := dv/tb/tb.f
CHECKERS := $(wildcard dv/checkers/*.sv)
TEST_JOBS ?= $(shell nproc)
KNOWN_ISSUES := dv/tests/known_issues.txt

# reduced build that the layout flow takes; most tests run on it because it resets quickly
SMALL := -GTRK_N=32 -GTRK_WB_N=2 -GTRK_EV_N=4 -GTRK_SWEEP_N=8 -GPF_SETS=512 -GWB_LINES=16

define add_test
TESTS += $(1)
$(1)_TEST := $(2)
$(1)_SEED := $(3)
$(1)_ARGS := $(4)
$(1)_PARAMS := $(5)
$(1)_FILES := $(6)
$(1)_TOP := $(7)
endef

$(eval $(call add_test,apb,apb,1,,$(SMALL)))
$(eval $(call add_test,apb_decode,apb_decode,1,,$(SMALL)))
$(eval $(call add_test,smoke,smoke,1,,$(SMALL)))
$(eval $(call add_test,coherent_broadcast,coherent_broadcast,1,,$(SMALL)))
$(eval $(call add_test,coherent_warmup,coherent_warmup,1,,$(SMALL)))
$(eval $(call add_test,coherent_directed,coherent_directed,1,,$(SMALL)))
$(eval $(call add_test,writeback,writeback,1,,$(SMALL)))
$(eval $(call add_test,evict_full_set,evict_full_set,1,,-GPF_SETS=16))
$(eval $(call add_test,nc,nc,1,,$(SMALL)))
$(eval $(call add_test,atomics,atomics,1,,$(SMALL)))
$(eval $(call add_test,decode_error,decode_error,1,,$(SMALL)))
$(eval $(call add_test,decode_mmio,decode_mmio,1,,$(SMALL)))
$(eval $(call add_test,mem_errors,mem_errors,1,,$(SMALL)))
$(eval $(call add_test,upgrade_chain,upgrade_chain,1,,$(SMALL)))
$(eval $(call add_test,wb_cross,wb_cross,1,,$(SMALL)))
$(eval $(call add_test,axi_reorder,axi_reorder,1,,$(SMALL)))
$(eval $(call add_test,reset_mid,reset_mid,1,,$(SMALL)))
$(eval $(call add_test,flush_order,flush_order,1,,$(SMALL)))
$(eval $(call add_test,link_down,link_down,1,,$(SMALL)))
$(eval $(call add_test,epoch_switch,epoch_switch,1,,$(SMALL)))
$(eval $(call add_test,one_way,one_way,1,,-GPF_SETS=8 -GTRK_N=32 -GTRK_WB_N=2 -GTRK_EV_N=4 -GTRK_SWEEP_N=8 -GWB_LINES=16))
$(eval $(call add_test,way_disable,way_disable,1,,-GPF_SETS=16))
$(eval $(call add_test,remove_directed,remove_socket,1,+MODE=directed,$(SMALL)))
$(eval $(call add_test,remove_broadcast,remove_socket,2,+MODE=broadcast,$(SMALL)))
$(eval $(call add_test,sweep_alloc_race,sweep_alloc_race,1,,-GPF_SETS=16))
$(eval $(call add_test,sweep_mid_reset,sweep_mid_reset,3,,-GPF_SETS=16))
$(eval $(call add_test,way_disable_shipped,way_disable,1,+SWEEP_POLLS=20000,))
$(eval $(call add_test,way_disable_full,way_disable,2,+LINES=1500 +CACHE_SETS=16 +CACHE_WAYS=4,-GPF_SETS=16))
$(eval $(call add_test,random_broadcast_1,random,1,+MODE=broadcast,$(SMALL)))
$(eval $(call add_test,random_broadcast_2,random,2,+MODE=broadcast +LINES=24,$(SMALL)))
$(eval $(call add_test,random_directed_1,random,1,+MODE=directed,$(SMALL)))
$(eval $(call add_test,random_directed_2,random,2,+MODE=directed +LINES=200,-GPF_SETS=16))
$(eval $(call add_test,random_mixed_1,random,1,+MODE=mixed,$(SMALL)))
$(eval $(call add_test,random_mixed_2,random,2,+MODE=mixed +LINES=16,$(SMALL)))
$(eval $(call add_test,random_directed_3,random,3,+MODE=directed +LINES=400 +CYCLES=30000,-GPF_SETS=8))
$(eval $(call add_test,random_full_1,random,3,+MODE=mixed +CYCLES=10000,))

# the design's registers and RAM words start from random values instead of X
$(eval $(call add_test,smoke_random_start_1,smoke,1,,$(SMALL) $(call SIM_RANDOM_INIT,1)))
$(eval $(call add_test,smoke_random_start_2,smoke,1,,$(SMALL) $(call SIM_RANDOM_INIT,2)))
$(eval $(call add_test,smoke_random_start_3,smoke,1,,$(SMALL) $(call SIM_RANDOM_INIT,3)))
$(eval $(call add_test,random_mixed_random_start_1,random,1,+MODE=mixed,$(SMALL) $(call SIM_RANDOM_INIT,4)))
$(eval $(call add_test,random_mixed_random_start_2,random,1,+MODE=mixed,$(SMALL) $(call SIM_RANDOM_INIT,5)))
$(eval $(call add_test,reset_mid_random_start_1,reset_mid,1,,$(SMALL) $(call SIM_RANDOM_INIT,6)))
$(eval $(call add_test,reset_mid_random_start_2,reset_mid,1,,$(SMALL) $(call SIM_RANDOM_INIT,7)))
$(eval $(call add_test,perf_latency,perf_latency,1,,))
$(eval $(call add_test,perf_throughput,perf_throughput,1,+WATCHDOG=100000,))
$(eval $(call add_test,perf_throughput_2,perf_throughput,2,+WATCHDOG=100000,))
$(eval $(call add_test,perf_throughput_3,perf_throughput,3,+WATCHDOG=100000,))
$(eval $(call add_test,perf_probe,perf_probe,1,,))

# unit testbenches of the probe filter and the tracker
PF_UNIT := -f dv/unit/pf/pf.f
PF_SMALL := -GPF_SETS=16 -GTRK_N=16

$(eval $(call add_test,pf_basic,basic,1,,$(PF_SMALL),$(PF_UNIT),tb_pf))
$(eval $(call add_test,pf_evict,evict,1,,$(PF_SMALL),$(PF_UNIT),tb_pf))
$(eval $(call add_test,pf_clear,clear,1,,-GPF_SETS=32 -GTRK_N=16,$(PF_UNIT),tb_pf))
$(eval $(call add_test,pf_order,order,1,,$(PF_SMALL),$(PF_UNIT),tb_pf))
$(eval $(call add_test,pf_throughput,throughput,1,,-GPF_SETS=32 -GTRK_N=32,$(PF_UNIT),tb_pf))
$(eval $(call add_test,pf_ecc,ecc,1,,$(PF_SMALL),$(PF_UNIT),tb_pf))
$(eval $(call add_test,pf_reset,reset,1,,$(PF_SMALL),$(PF_UNIT),tb_pf))
$(eval $(call add_test,pf_random_1,random,1,,$(PF_SMALL),$(PF_UNIT),tb_pf))
$(eval $(call add_test,pf_random_2,random,2,+WAYS=0ff7,-GPF_SETS=32 -GTRK_N=32,$(PF_UNIT),tb_pf))
$(eval $(call add_test,pf_random_3,random,3,+LINES=40 +OPS=100,-GPF_SETS=16 -GTRK_N=32,$(PF_UNIT),tb_pf))
$(eval $(call add_test,pf_dual_1,dual,1,,-GPF_SETS=32 -GTRK_N=32,$(PF_UNIT),tb_pf))
$(eval $(call add_test,pf_dual_2,dual,2,+ROUNDS=150,-GPF_SETS=32 -GTRK_N=32,$(PF_UNIT),tb_pf))
$(eval $(call add_test,pf_room,room,1,,$(PF_SMALL),$(PF_UNIT),tb_pf))
$(eval $(call add_test,pf_sweep,sweep,1,,-GPF_SETS=32 -GTRK_N=32,$(PF_UNIT),tb_pf))

TRK_UNIT := -f dv/unit/tracker/tracker.f
TRK_SMALL := -GTRK_N=32 -GTRK_WB_N=2 -GTRK_EV_N=4 -GTRK_SWEEP_N=8

$(eval $(call add_test,trk_basic,basic,1,,$(TRK_SMALL),$(TRK_UNIT),tb_tracker))
$(eval $(call add_test,trk_chain,chain,1,,$(TRK_SMALL),$(TRK_UNIT),tb_tracker))
$(eval $(call add_test,trk_errors,errors,1,,$(TRK_SMALL),$(TRK_UNIT),tb_tracker))
$(eval $(call add_test,trk_pools,pools,1,,$(TRK_SMALL),$(TRK_UNIT),tb_tracker))
$(eval $(call add_test,trk_throughput_broadcast,throughput,1,+MODE=broadcast,$(TRK_SMALL),$(TRK_UNIT),tb_tracker))
$(eval $(call add_test,trk_throughput_directed,throughput,1,+MODE=directed,$(TRK_SMALL),$(TRK_UNIT),tb_tracker))
$(eval $(call add_test,trk_random_1,random,1,+COUNT=3000,$(TRK_SMALL),$(TRK_UNIT),tb_tracker))
$(eval $(call add_test,trk_random_2,random,2,+MODE=broadcast,$(TRK_SMALL),$(TRK_UNIT),tb_tracker))
$(eval $(call add_test,trk_random_3,random,3,+EVICT=0,$(TRK_SMALL),$(TRK_UNIT),tb_tracker))
$(eval $(call add_test,trk_random_4,random,4,+EVICT=0,-GTRK_N=16 -GTRK_WB_N=2 -GTRK_EV_N=2 -GTRK_SWEEP_N=2,$(TRK_UNIT),tb_tracker))
$(eval $(call add_test,trk_evict_wait,random,5,+EVICT=30 +WAITER_SUCCESSORS=5,$(TRK_SMALL),$(TRK_UNIT),tb_tracker))
$(eval $(call add_test,trk_evict_noprobe,evict_noprobe,1,,$(TRK_SMALL),$(TRK_UNIT),tb_tracker))
$(eval $(call add_test,trk_evict_broadcast,evict_modes,1,+MODE=broadcast,$(TRK_SMALL),$(TRK_UNIT),tb_tracker))
$(eval $(call add_test,trk_evict_warmup,evict_modes,1,+MODE=warmup,$(TRK_SMALL),$(TRK_UNIT),tb_tracker))
$(eval $(call add_test,trk_random_warmup,random,6,+MODE=warmup +EVICT=30 +NOPROBE=20,$(TRK_SMALL),$(TRK_UNIT),tb_tracker))
$(eval $(call add_test,trk_random_noprobe,random,7,+EVICT=40 +NOPROBE=50 +WAITER_SUCCESSORS=5,$(TRK_SMALL),$(TRK_UNIT),tb_tracker))
$(eval $(call add_test,trk_evict_pool_hang,evict_pool_hang,1,+WATCHDOG=6000,$(TRK_SMALL),$(TRK_UNIT),tb_tracker))
$(eval $(call add_test,trk_handoff_match,handoff_match,1,+WATCHDOG=5000,$(TRK_SMALL),$(TRK_UNIT),tb_tracker))
$(eval $(call add_test,trk_posted_evict,posted_evict,1,+WATCHDOG=6000,$(TRK_SMALL),$(TRK_UNIT),tb_tracker))
$(eval $(call add_test,trk_posted_random_1,random,11,+POSTED=40 +BARRIER=6 +LINES=12 +COUNT=3000 +FLIP=300,$(TRK_SMALL),$(TRK_UNIT),tb_tracker))
$(eval $(call add_test,trk_posted_random_2,random,12,+POSTED=40 +BARRIER=6 +MODE=broadcast,$(TRK_SMALL),$(TRK_UNIT),tb_tracker))
$(eval $(call add_test,trk_posted_random_3,random,13,+POSTED=30 +BARRIER=4 +EVICT=30 +WAITER_SUCCESSORS=3 +FLIP=97,$(TRK_SMALL),$(TRK_UNIT),tb_tracker))
$(eval $(call add_test,trk_posted_evict_late,posted_evict,1,+WATCHDOG=6000 +EV_LATE=1,$(TRK_SMALL),$(TRK_UNIT),tb_tracker))
$(eval $(call add_test,trk_posted_evict_bcast,posted_evict,1,+WATCHDOG=6000 +BCAST=1,$(TRK_SMALL),$(TRK_UNIT),tb_tracker))

PERF_TESTS := perf_latency perf_throughput perf_throughput_2 perf_throughput_3 perf_probe

# further groups of top-level tests; a group may add to PERF_TESTS
-include dv/tests/tests_order.mk dv/tests/tests_sweep.mk dv/tests/tests_model.mk dv/tests/tests_ras.mk dv/tests/tests_ras2.mk dv/tests/tests_stress.mk dv/tests/tests_cover.mk \
  dv/tests/tests_bound.mk dv/tests/tests_flood.mk dv/tests/tests_evict.mk

# the long runs start first, so that none of them is left running alone at the end: the shipped
# and full-load reconfiguration runs, then the other runs at the shipped tracker size
LONG_TESTS := perf_reconfig perf_reconfig_trickle perf_reconfig_trickle_2 perf_reconfig_trickle_3 perf_reconfig_trickle_4 \
  way_disable_full_load way_disable_shipped random_full_1 writeback_stream way_disable_full \
  sweep_mid_reset perf_throughput perf_throughput_2 perf_throughput_3 perf_counters random_directed_3 stress_3 way_disable remove_directed
TEST_ORDER := $(filter $(TESTS),$(LONG_TESTS)) $(filter-out $(LONG_TESTS),$(TESTS))

.PHONY: test perf $(addprefix run-,$(TESTS))

$(addprefix run-,$(TESTS)): run-%:
	@mkdir -p $(TEST_DIR)
	@rm -f $(TEST_DIR)/$*.log $(TEST_DIR)/$*.rc
	@echo "run $*"
	@$(SIM_RUN) $(or $($*_FILES),-f $(RTL_F) -f $(TB_F)) $(CHECKERS) --top $(or $($*_TOP),tb) --seed $($*_SEED) \
	  +SEED=$($*_SEED) +TEST=$($*_TEST) $($*_ARGS) $($*_PARAMS) >$(TEST_DIR)/$*.log 2>&1; \
	  echo $$? >$(TEST_DIR)/$*.rc

# with SKIP_COVERED=1 (as CI runs it) a top-level test that make coverage runs at the same size is
# left to that target, so that no test is simulated twice in one CI run
SKIP_COVERED ?= 0
TEST_RUN = $(if $(filter 1,$(SKIP_COVERED)),$(filter-out $(COV_REPEATS),$(TEST_ORDER)),$(TEST_ORDER))

test:
	@$(MAKE) --no-print-directory -k -j $(TEST_JOBS) $(addprefix run-,$(TEST_RUN))
	@$(if $(filter 1,$(SKIP_COVERED)),echo "$(words $(filter-out $(TEST_RUN),$(TESTS))) top-level tests left to make coverage")
	@sh dv/tests/summary.sh $(TEST_DIR) $(KNOWN_ISSUES) $(filter $(TEST_RUN),$(TESTS))

perf:
	@$(MAKE) --no-print-directory -k -j $(TEST_JOBS) $(addprefix run-,$(PERF_TESTS))
	@grep -h -E '^(latency|throughput|probe traffic|reconfiguration)' $(addprefix $(TEST_DIR)/,$(addsuffix .log,$(PERF_TESTS))) || true
	@sh dv/tests/summary.sh $(TEST_DIR) $(KNOWN_ISSUES) $(PERF_TESTS)

-include dv/tests/coverage.mk
