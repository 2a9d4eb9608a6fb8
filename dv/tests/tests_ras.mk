# RAS: poison, unexpected responses, error log, timeouts, sync flood
$(eval $(call add_test,ras_poison_merge,ras_poison_merge,1,,$(SMALL)))
$(eval $(call add_test,ras_unexpected,ras_unexpected,1,,$(SMALL)))
$(eval $(call add_test,ras_error_log,ras_error_log,1,,$(SMALL)))
$(eval $(call add_test,ras_timeout_probe,ras_timeout_probe,1,,$(SMALL)))
$(eval $(call add_test,ras_timeout_pull,ras_timeout_pull,1,,$(SMALL)))
$(eval $(call add_test,ras_timeout_credit,ras_timeout_credit,1,,$(SMALL)))
$(eval $(call add_test,ras_sync_flood,ras_sync_flood,1,,$(SMALL)))
$(eval $(call add_test,ras_flush_timeout,ras_flush_timeout,1,,$(SMALL)))
