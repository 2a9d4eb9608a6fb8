# way disable, RAS and performance counters

$(eval $(call add_test,way_disable_directed,way_disable_directed,1,,-GPF_SETS=16))
$(eval $(call add_test,way_disable_warmup,way_disable_warmup,1,,-GPF_SETS=16))
$(eval $(call add_test,way_disable_inflight,way_disable_inflight,1,,-GPF_SETS=16))
$(eval $(call add_test,way_disable_bie,way_disable_bie,1,,-GPF_SETS=16))
$(eval $(call add_test,way_disable_reset,way_disable_reset,1,,$(SMALL)))
$(eval $(call add_test,way_disable_refuse,way_disable_refuse,1,,$(SMALL)))

# full size: the filter is filled first, then the sweep runs under load
$(eval $(call add_test,perf_reconfig,perf_reconfig,1,+WATCHDOG=1500000,))
PERF_TESTS += perf_reconfig
