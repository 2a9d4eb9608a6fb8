# conditions of the bound checkers' cover points that the other tests do not reach
$(eval $(call add_test,cover_other_home,cover_other_home,1,,$(SMALL)))
$(eval $(call add_test,cover_reverse_miss,cover_reverse_miss,1,,$(SMALL)))
$(eval $(call add_test,cover_pf_ecc_log,cover_pf_ecc_log,1,,$(SMALL)))
$(eval $(call add_test,cover_sweep_uerr,cover_sweep_uerr,1,,$(SMALL)))
$(eval $(call add_test,cover_error_sources,cover_error_sources,1,,$(SMALL)))
$(eval $(call add_test,cover_count_saturate,cover_count_saturate,1,,$(SMALL)))
$(eval $(call add_test,cover_apb_back_to_back,cover_apb_back_to_back,1,,$(SMALL)))

# one bank of a full filter kept busy while evictions wait for its room
$(eval $(call add_test,hammer_bank,hammer_bank,1,,-GTRK_N=32 -GTRK_WB_N=2 -GTRK_EV_N=4 -GTRK_SWEEP_N=8 -GPF_SETS=16 -GWB_LINES=16))

# a wait whose age has passed a limit written after it began
$(eval $(call add_test,timeout_limit_late,timeout_limit_late,1,,$(SMALL)))
$(eval $(call add_test,timeout_limit_late_pull,timeout_limit_late_pull,1,,$(SMALL)))

# command status read in the cycle after the command write
$(eval $(call add_test,cmd_status_after_write,cmd_status_after_write,1,,$(SMALL)))

# unexpected flush-done answers on several ports in cycles running
$(eval $(call add_test,flush_done_unexpected_count,flush_done_unexpected_count,1,,$(SMALL)))

# error log and counter reads in the cycle after their clear
$(eval $(call add_test,clear_then_read,clear_then_read,1,,$(SMALL)))

# way and mode reads in the cycle after the command write
$(eval $(call add_test,cmd_effect_after_write,cmd_effect_after_write,1,,$(SMALL)))

# a link that is down when the home leaves reset and comes up later
$(eval $(call add_test,link_up_after_reset,link_up_after_reset,1,,$(SMALL)))

# a socket removed after its link went down, added back before its link comes up
$(eval $(call add_test,link_up_after_remove,link_up_after_remove,1,,$(SMALL)))
