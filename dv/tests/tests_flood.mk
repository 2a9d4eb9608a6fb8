# sync flood: probes held back by the flood are not timed, so their sockets stay enabled
$(eval $(call add_test,flood_held_probe,flood_held_probe,1,,$(SMALL)))
$(eval $(call add_test,flood_held_probe_shipped,flood_held_probe,1,,))
$(eval $(call add_test,flood_held_probe_traffic,flood_held_probe_traffic,1,,$(SMALL)))
$(eval $(call add_test,flood_held_probe_traffic_2,flood_held_probe_traffic,2,,$(SMALL)))
$(eval $(call add_test,flood_held_probe_traffic_3,flood_held_probe_traffic,3,,$(SMALL)))
# the same with throttled credits, slow links and memory, and delayed probe answers
$(eval $(call add_test,flood_held_probe_traffic_harsh_1,flood_held_probe_traffic,1,+HARSH,$(SMALL)))
$(eval $(call add_test,flood_held_probe_traffic_harsh_4,flood_held_probe_traffic,4,+HARSH,$(SMALL)))
# reserved bits of TIMEOUT
$(eval $(call add_test,timeout_reserved_bits,timeout_reserved_bits,1,,$(SMALL)))
# a sync flood held for 90,000 cycles over posted writes, then a reset
$(eval $(call add_test,flood_long_hold,flood_long_hold,1,,$(SMALL)))
$(eval $(call add_test,flood_long_hold_shipped,flood_long_hold,1,,))
