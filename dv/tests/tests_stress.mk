# random reconfiguration under traffic on all eight ports
$(eval $(call add_test,stress_1,stress,1,,$(SMALL)))
$(eval $(call add_test,stress_2,stress,2,+LINES=24,$(SMALL)))
$(eval $(call add_test,stress_3,stress,3,+LINES=96 +GAP=1000,-GPF_SETS=16))
$(eval $(call add_test,stress_4,stress,4,+COMMANDS=90 +GAP=800,$(SMALL)))

# design review R43: cache reads from a socket whose removal flush runs
$(eval $(call add_test,removal_grant_during_flush_broadcast,removal_grant_during_flush,1,+MODE=broadcast +WATCHDOG=100000,$(SMALL)))
$(eval $(call add_test,removal_grant_during_flush_warmup,removal_grant_during_flush,1,+MODE=warmup +WATCHDOG=100000,$(SMALL)))

# a socket that never answers its flush-cache probe
$(eval $(call add_test,flush_done_timeout_warmup,flush_done_timeout,1,+KIND=warmup,$(SMALL)))
$(eval $(call add_test,flush_done_timeout_removal_broadcast,flush_done_timeout,1,+KIND=removal +MODE=broadcast,$(SMALL)))
$(eval $(call add_test,flush_done_timeout_removal_directed,flush_done_timeout,1,+KIND=removal +MODE=directed,$(SMALL)))
