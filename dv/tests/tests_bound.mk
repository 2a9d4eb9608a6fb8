# waits that the interface specification leaves unbounded, a read that waits behind five probe
# timeouts, and a request flit in the cycle in which reset is asserted
$(eval $(call add_test,dwell_slow_memory,dwell_slow_memory,1,,$(SMALL)))
$(eval $(call add_test,progress_slow_memory,progress_slow_memory,1,,$(SMALL)))
$(eval $(call add_test,progress_slow_memory_shipped,progress_slow_memory,1,,))
$(eval $(call add_test,dwell_flood_posted,dwell_flood_posted,1,,$(SMALL)))
$(eval $(call add_test,dwell_sweep_two_ways,dwell_sweep_two_ways,2,,))
$(eval $(call add_test,reset_flit,reset_flit,1,,$(SMALL)))
$(eval $(call add_test,evict_wait_silent,evict_wait_silent,1,+WATCHDOG=600000,$(SMALL)))
$(eval $(call add_test,evict_wait_silent_shipped,evict_wait_silent,1,+WATCHDOG=600000,))
