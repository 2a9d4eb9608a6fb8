# requests that wait for a victim's eviction behind sockets that answer no probe: a full eviction
# pool, entries allocated after the request ahead of its eviction, chain and order waits behind the
# request, and links that go down during the wait
$(eval $(call add_test,evict_room,evict_room,1,,$(SMALL)))
$(eval $(call add_test,evict_younger,evict_younger,1,,$(SMALL)))
$(eval $(call add_test,evict_pile,evict_pile,1,,$(SMALL)))
$(eval $(call add_test,evict_link_down,evict_link_down,1,,$(SMALL)))
