# RAS: poison of lines whose socket was lost, and a removal that meets a filter error
$(eval $(call add_test,ras2_probe_after_loss,ras2_probe_after_loss,1,,$(SMALL)))
$(eval $(call add_test,ras2_upgrade_lost_after_data,ras2_upgrade_lost_after_data,1,,$(SMALL)))
$(eval $(call add_test,ras2_uerr_broadcast_lost,ras2_uerr_broadcast_lost,1,,$(SMALL)))
$(eval $(call add_test,ras2_removal_grant_uerr,ras2_removal_grant_uerr,1,,$(SMALL)))
# In these two the sweep's poisoned evictions write data slots that nothing has filled since reset,
# and the lines are read back, so the RAMs start from random values as in silicon rather than from X.
$(eval $(call add_test,ras2_loss_sweep_uerr,ras2_loss_sweep_uerr,1,,$(SMALL) $(call SIM_RANDOM_INIT,8)))
$(eval $(call add_test,ras2_loss_uerr_before_sweep,ras2_loss_uerr_before_sweep,1,,$(SMALL) \
  $(call SIM_RANDOM_INIT,9)))
# a lost writer that owed the answer to its own write's probe
$(eval $(call add_test,ras2_lost_writer_owed_full_broadcast,ras2_lost_writer_owed,1,+FULL=1 +MODE=broadcast,$(SMALL)))
$(eval $(call add_test,ras2_lost_writer_owed_partial_broadcast,ras2_lost_writer_owed,1,+FULL=0 +MODE=broadcast,$(SMALL)))
$(eval $(call add_test,ras2_lost_writer_owed_full_directed,ras2_lost_writer_owed,1,+FULL=1 +MODE=directed,$(SMALL)))
# the same with the writer holding nothing, so memory had the line's value before the poisoned write
$(eval $(call add_test,ras2_lost_writer_owed_unheld_broadcast,ras2_lost_writer_owed,1,+FULL=1 +MODE=broadcast +HELD=0,$(SMALL)))
# acknowledgments taken in before a loss and still buffered when it reaches the ingress
$(eval $(call add_test,ras2_lost_acks_buffered,ras2_lost_acks_buffered,1,,$(SMALL)))
# a broadcast target lost before its probe left, with a dirty answer from the line's owner
$(eval $(call add_test,ras2_lost_target_dirty_link,ras2_lost_target_dirty,1,+KIND=link,$(SMALL)))
$(eval $(call add_test,ras2_lost_target_dirty_timeout,ras2_lost_target_dirty,1,+KIND=timeout,$(SMALL)))
# a read that a timed-out owner owed an answer, answered before the timeout is reported
$(eval $(call add_test,ras2_lost_owner_unreported,ras2_lost_owner_unreported,1,,$(SMALL)))
# a write-back picked in the cycles before its socket's link loss takes effect
$(eval $(call add_test,ras2_lost_writeback_pick,ras2_lost_writeback_pick,1,+DELAY=1,$(SMALL)))
$(eval $(call add_test,ras2_lost_writeback_pick_late,ras2_lost_writeback_pick,1,+DELAY=2,$(SMALL)))
# a tracker index taken over by a read whose probes leave in one cycle, with a target lost
$(eval $(call add_test,ras2_probe_index_reuse,ras2_probe_index_reuse,1,,$(SMALL)))
