# way disable, RAS and performance counters

$(eval $(call add_test,way_disable_directed,way_disable_directed,1,,-GPF_SETS=16))
$(eval $(call add_test,way_disable_warmup,way_disable_warmup,1,,-GPF_SETS=16))
$(eval $(call add_test,way_disable_inflight,way_disable_inflight,1,,-GPF_SETS=16))
$(eval $(call add_test,way_disable_swap,way_disable_swap,1,,-GPF_SETS=16))
$(eval $(call add_test,way_disable_bie,way_disable_bie,1,,-GPF_SETS=16))
$(eval $(call add_test,way_disable_reset,way_disable_reset,1,,$(SMALL)))
$(eval $(call add_test,way_disable_refuse,way_disable_refuse,1,,$(SMALL)))
$(eval $(call add_test,way_disable_miss_evict,way_disable_miss_evict,1,,-GPF_SETS=16))
$(eval $(call add_test,way_disable_link_down,way_disable_link_down,1,,-GPF_SETS=16))

# full size: the filter is filled first, then the sweep runs under load
$(eval $(call add_test,perf_reconfig,perf_reconfig,1,+WATCHDOG=1500000,))
PERF_TESTS += perf_reconfig

# the same sweep on a quarter of the filter, with all eight ports reading and a memory that takes one read in 8 cycles
$(eval $(call add_test,perf_reconfig_trickle,perf_reconfig_trickle,1,+WATCHDOG=600000,))
$(eval $(call add_test,perf_reconfig_trickle_2,perf_reconfig_trickle,2,+WATCHDOG=600000,))
$(eval $(call add_test,perf_reconfig_trickle_3,perf_reconfig_trickle,3,+WATCHDOG=600000,))
$(eval $(call add_test,perf_reconfig_trickle_4,perf_reconfig_trickle,4,+WATCHDOG=600000,))
PERF_TESTS += perf_reconfig_trickle perf_reconfig_trickle_2 perf_reconfig_trickle_3 perf_reconfig_trickle_4

$(eval $(call add_test,link_down_broadcast,link_down_broadcast,1,,$(SMALL)))
$(eval $(call add_test,link_down_directed,link_down_directed,1,,$(SMALL)))
$(eval $(call add_test,link_down_directed_2,link_down_directed,3,,$(SMALL)))
$(eval $(call add_test,link_down_warmup,link_down_warmup,1,,$(SMALL)))
$(eval $(call add_test,link_down_warmup_atomics,link_down_warmup_atomics,1,,$(SMALL)))
$(eval $(call add_test,link_down_pending_broadcast,link_down_pending,1,+MODE=broadcast,$(SMALL)))
$(eval $(call add_test,link_down_pending_directed,link_down_pending,1,+MODE=directed,$(SMALL)))

# removal while every other socket reads at the full rate; a removal that never ends meets the watchdog
$(eval $(call add_test,remove_load_broadcast,remove_load,1,+MODE=broadcast +WATCHDOG=100000,-GPF_SETS=512))
$(eval $(call add_test,remove_load_directed,remove_load,1,+MODE=directed +WATCHDOG=100000,-GPF_SETS=512))
$(eval $(call add_test,remove_load_lost_broadcast,remove_load,1,+MODE=broadcast +KIND=lost +WATCHDOG=100000,-GPF_SETS=512))
$(eval $(call add_test,remove_load_lost_directed,remove_load,1,+MODE=directed +KIND=lost +WATCHDOG=100000,-GPF_SETS=512))

$(eval $(call add_test,sync_flood_on,sync_flood,1,+FLOOD=1,$(SMALL)))
$(eval $(call add_test,sync_flood_off,sync_flood,1,+FLOOD=0,$(SMALL)))
$(eval $(call add_test,sync_flood_off_2,sync_flood,23,+FLOOD=0,$(SMALL)))
$(eval $(call add_test,unexpected_responses,unexpected_responses,1,,$(SMALL)))
$(eval $(call add_test,timeout_probe,timeout,1,+KIND=probe,$(SMALL)))
$(eval $(call add_test,timeout_pull,timeout,1,+KIND=pull,$(SMALL)))
$(eval $(call add_test,timeout_credit,timeout,1,+KIND=credit,$(SMALL)))
$(eval $(call add_test,timeout_credit_directed,timeout,1,+KIND=credit_directed,$(SMALL)))
$(eval $(call add_test,timeout_ack,timeout,1,+KIND=ack +PRESCALE=2 +LIMIT=3,$(SMALL)))
$(eval $(call add_test,error_log,error_log,1,,$(SMALL)))
$(eval $(call add_test,error_clear_race,error_clear_race,1,,$(SMALL)))
$(eval $(call add_test,poison_paths,poison_paths,1,,$(SMALL)))
$(eval $(call add_test,perf_counters,perf_counters,1,,-GPF_SETS=16))
$(eval $(call add_test,perf_counters_mix,perf_counters_mix,1,,$(SMALL)))

# the measured sweep on a smaller filter, with the general pool and eviction pool at their shipped sizes
$(eval $(call add_test,way_disable_full_load,perf_reconfig,1,+WATCHDOG=600000,-GPF_SETS=512))

# the same sweep at the reduced pools, where the ingress takes nearly every freed general entry
$(eval $(call add_test,way_disable_small_pools,perf_reconfig,1,+WATCHDOG=600000,$(SMALL)))

# a departing socket's read picked at each offset around the refusal, and its last request just before the hold
$(eval $(call add_test,remove_edge_broadcast,remove_edge,1,+MODE=broadcast,$(SMALL)))
$(eval $(call add_test,remove_edge_directed,remove_edge,1,+MODE=directed,$(SMALL)))
# way-disable and removal sweeps while four ports keep the general pool full, with the memory taking
# reads at one line per cycle and at one read in 8 cycles, where entries free one at a time
$(eval $(call add_test,sweep_tracker_full,sweep_tracker_full,1,,$(SMALL)))
$(eval $(call add_test,sweep_tracker_full_trickle,sweep_tracker_full,1,+AR_PERIOD=8,$(SMALL)))
