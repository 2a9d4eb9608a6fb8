# RAS: poison, unexpected responses, error log, timeouts, sync flood
$(eval $(call add_test,ras_poison_merge,ras_poison_merge,1,,$(SMALL)))
$(eval $(call add_test,ras_lost_owner_merge,ras_lost_owner_merge,1,,$(SMALL)))
$(eval $(call add_test,ras_unexpected,ras_unexpected,1,,$(SMALL)))
$(eval $(call add_test,ras_error_log,ras_error_log,1,,$(SMALL)))
$(eval $(call add_test,ras_timeout_probe,ras_timeout_probe,1,,$(SMALL)))
$(eval $(call add_test,ras_timeout_pull,ras_timeout_pull,1,,$(SMALL)))
$(eval $(call add_test,ras_timeout_credit,ras_timeout_credit,1,,$(SMALL)))
$(eval $(call add_test,ras_sync_flood,ras_sync_flood,1,,$(SMALL)))
$(eval $(call add_test,ras_flush_timeout,ras_flush_timeout,1,,$(SMALL)))
$(eval $(call add_test,ras_flood_flush_wait,ras_flood_flush_wait,1,,$(SMALL)))
$(eval $(call add_test,ras_upgrade_lost,ras_upgrade_lost,1,,$(SMALL)))

# requesters lost with collected dirty data, before the owner answers or with the data response still in egress
$(eval $(call add_test,ras_lost_dirty_excl_response_link_broadcast,ras_lost_dirty,1,+OP=excl +AT=response +KIND=link +MODE=broadcast,$(SMALL)))
$(eval $(call add_test,ras_lost_dirty_excl_response_timeout_broadcast,ras_lost_dirty,1,+OP=excl +AT=response +KIND=timeout +MODE=broadcast,$(SMALL)))
$(eval $(call add_test,ras_lost_dirty_excl_probe_link_broadcast,ras_lost_dirty,1,+OP=excl +AT=probe +KIND=link +MODE=broadcast,$(SMALL)))
$(eval $(call add_test,ras_lost_dirty_excl_probe_timeout_directed,ras_lost_dirty,1,+OP=excl +AT=probe +KIND=timeout +MODE=directed,$(SMALL)))
$(eval $(call add_test,ras_lost_dirty_excl_response_link_directed,ras_lost_dirty,1,+OP=excl +AT=response +KIND=link +MODE=directed,$(SMALL)))
$(eval $(call add_test,ras_lost_dirty_excl_probe_link_warmup,ras_lost_dirty,1,+OP=excl +AT=probe +KIND=link +MODE=warmup,$(SMALL)))
$(eval $(call add_test,ras_lost_dirty_excl_response_link_warmup,ras_lost_dirty,1,+OP=excl +AT=response +KIND=link +MODE=warmup,$(SMALL)))
$(eval $(call add_test,ras_lost_dirty_shared_response_link_broadcast,ras_lost_dirty,1,+OP=shared +AT=response +KIND=link +MODE=broadcast,$(SMALL)))
$(eval $(call add_test,ras_lost_dirty_shared_probe_link_directed,ras_lost_dirty,1,+OP=shared +AT=probe +KIND=link +MODE=directed,$(SMALL)))
$(eval $(call add_test,ras_lost_dirty_upgrade_response_link_broadcast,ras_lost_dirty,1,+OP=upgrade +AT=response +KIND=link +MODE=broadcast,$(SMALL)))
$(eval $(call add_test,ras_lost_dirty_upgrade_probe_timeout_broadcast,ras_lost_dirty,1,+OP=upgrade +AT=probe +KIND=timeout +MODE=broadcast,$(SMALL)))
$(eval $(call add_test,ras_lost_dirty_upgrade_probe_link_broadcast,ras_lost_dirty,1,+OP=upgrade +AT=probe +KIND=link +MODE=broadcast,$(SMALL)))
$(eval $(call add_test,ras_lost_dirty_upgrade_response_timeout_directed,ras_lost_dirty,1,+OP=upgrade +AT=response +KIND=timeout +MODE=directed,$(SMALL)))
$(eval $(call add_test,ras_lost_dirty_upgrade_probe_link_warmup,ras_lost_dirty,1,+OP=upgrade +AT=probe +KIND=link +MODE=warmup,$(SMALL)))
$(eval $(call add_test,ras_lost_dirty_excl_response_link_owner_lost,ras_lost_dirty,1,+OP=excl +AT=response +KIND=link +MODE=broadcast +OWNER_LOST=1,$(SMALL)))
$(eval $(call add_test,ras_lost_dirty_partial_probe_link_warmup,ras_lost_dirty,1,+OP=partial +AT=probe +KIND=link +MODE=warmup,$(SMALL)))
$(eval $(call add_test,ras_lost_dirty_partial_response_timeout_broadcast,ras_lost_dirty,1,+OP=partial +AT=response +KIND=timeout +MODE=broadcast,$(SMALL)))
$(eval $(call add_test,ras_lost_dirty_atomic_response_link_warmup,ras_lost_dirty,1,+OP=atomic +AT=response +KIND=link +MODE=warmup,$(SMALL)))
$(eval $(call add_test,ras_lost_dirty_atomic_probe_timeout_directed,ras_lost_dirty,1,+OP=atomic +AT=probe +KIND=timeout +MODE=directed,$(SMALL)))
$(eval $(call add_test,ras_lost_dirty_full_probe_timeout_warmup,ras_lost_dirty,1,+OP=full +AT=probe +KIND=timeout +MODE=warmup,$(SMALL)))
$(eval $(call add_test,ras_lost_dirty_evict_probe_link_directed,ras_lost_dirty,1,+OP=evict +AT=probe +KIND=link +MODE=directed,$(SMALL)))
$(eval $(call add_test,ras_lost_dirty_evict_probe_timeout_directed,ras_lost_dirty,1,+OP=evict +AT=probe +KIND=timeout +MODE=directed,$(SMALL)))
$(eval $(call add_test,ras_lost_given_writeback_directed,ras_lost_given_writeback,1,+MODE=directed,$(SMALL)))
$(eval $(call add_test,ras_lost_given_writeback_broadcast,ras_lost_given_writeback,1,+MODE=broadcast,$(SMALL)))

# a lost requester's read that owed its own probe answer, while socket 6 answered keeping the line in E
$(eval $(call add_test,ras_lost_reader_kept_e_broadcast,ras_lost_reader_kept,1,+MODE=broadcast +AT=credit,$(SMALL)))
$(eval $(call add_test,ras_lost_reader_kept_e_broadcast_seen,ras_lost_reader_kept,1,+MODE=broadcast +AT=seen,$(SMALL)))
$(eval $(call add_test,ras_lost_reader_kept_e_broadcast_timeout,ras_lost_reader_kept,1,+MODE=broadcast +AT=credit +KIND=timeout,$(SMALL)))
$(eval $(call add_test,ras_lost_reader_kept_e_warmup,ras_lost_reader_kept,1,+MODE=warmup +AT=credit,$(SMALL)))
$(eval $(call add_test,ras_lost_reader_kept_e_uerr,ras_lost_reader_kept,1,+MODE=uerr,$(SMALL)))
$(eval $(call add_test,ras_lost_reader_kept_e_directed,ras_lost_reader_kept,1,+MODE=directed,$(SMALL)))
# a loss stress seed whose coverage-build run found a fault of the reference model: the probes that one
# cycle sends are split between two records of a reused tracker index, so a dirty answer is missed
$(eval $(call add_test,stress_ras_62,stress_ras,308,+COMMANDS=10 +LINES=48 +GAP=600 +FLOOD=1 +LOSS_FLOW=1,$(SMALL)))

# loss stress seeds whose coverage-build run found a fault of the reference model: a lost socket's read
# is given the record of another port's read, whose probe to the lost socket waited for a credit
$(eval $(call add_test,stress_ras_63,stress_ras,317,+COMMANDS=9 +LINES=24 +GAP=1200,$(SMALL)))
$(eval $(call add_test,stress_ras_64,stress_ras,374,+COMMANDS=12 +LINES=48 +GAP=700 +FLOOD=1 +LOSS_FLOW=1,$(SMALL)))

# a loss stress seed whose coverage-build run found a fault of the reference model: a lost socket's own
# NC_READ outside directed mode, whose probe of the socket itself was never sent, writes its line poisoned
$(eval $(call add_test,stress_ras_65,stress_ras,349,+COMMANDS=9 +LINES=48 +GAP=800,$(SMALL)))

# a loss stress seed whose coverage-build run found a fault of the testbench: every request on a line
# whose dirty answer was lost is expected poisoned, though a full-line write ordered before it ends the poison
$(eval $(call add_test,stress_ras_66,stress_ras,390,+COMMANDS=10 +LINES=24 +GAP=700 +FLOOD=1 +LOSS_FLOW=1,$(SMALL)))

# a loss stress seed whose coverage-build run found a fault of the reference model: a request that takes
# over a tracker index without a lookup of its own sees the kept state of the earlier answers
$(eval $(call add_test,stress_ras_67,stress_ras,400,+COMMANDS=10 +LINES=48 +GAP=1500 +LOSS_FLOW=1,$(SMALL)))

# a loss stress seed whose coverage-build run found a fault of the testbench: a posted write whose data
# reached the home in the last tick period of a timeout is not in the window that leaves its line free
$(eval $(call add_test,stress_ras_68,stress_ras,412,+COMMANDS=11 +LINES=80 +GAP=600 +LOSS_FLOW=1,$(SMALL)))
