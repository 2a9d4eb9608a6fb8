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

# random reconfiguration with link loss, timeouts of every kind and departing sockets that keep sending
$(eval $(call add_test,stress_ras_1,stress_ras,11,,$(SMALL)))
$(eval $(call add_test,stress_ras_2,stress_ras,12,+FLOOD=1,$(SMALL)))
$(eval $(call add_test,stress_ras_3,stress_ras,13,+LINES=32,$(SMALL)))
$(eval $(call add_test,stress_ras_4,stress_ras,14,+FLOOD=1 +LINES=96 +GAP=1000,-GPF_SETS=16))

# a socket lost while its non-coherent write and atomic hold other sockets' dirty data
$(eval $(call add_test,lost_writer_dirty_link_broadcast,lost_writer_dirty,1,+KIND=link +MODE=broadcast,$(SMALL)))
$(eval $(call add_test,lost_writer_dirty_probe_link_broadcast,lost_writer_dirty,1,+KIND=link +WAIT=probe +MODE=broadcast,$(SMALL)))
$(eval $(call add_test,lost_writer_dirty_probe_timeout_directed,lost_writer_dirty,1,+KIND=timeout +WAIT=probe +MODE=directed,$(SMALL)))
$(eval $(call add_test,lost_writer_dirty_owner_link_directed,lost_writer_dirty,1,+KIND=link +WAIT=owner +MODE=directed,$(SMALL)))
$(eval $(call add_test,lost_writer_posted_owner_link_directed,lost_writer_dirty,1,+KIND=link +WAIT=owner +MODE=directed +POSTED=1,$(SMALL)))
$(eval $(call add_test,lost_writer_full_owner_link_directed,lost_writer_dirty,1,+KIND=link +WAIT=owner +MODE=directed +FULL=1,$(SMALL)))
$(eval $(call add_test,lost_writer_full_pull_link_broadcast,lost_writer_dirty,1,+KIND=link +WAIT=pull +MODE=broadcast +FULL=1,$(SMALL)))
$(eval $(call add_test,lost_writer_full_pull_timeout_directed,lost_writer_dirty,1,+KIND=timeout +WAIT=pull +MODE=directed +FULL=1,$(SMALL)))
$(eval $(call add_test,lost_writer_offsets,lost_writer_offsets,1,,$(SMALL)))

# seeds of the loss stress that found model faults
$(eval $(call add_test,stress_ras_5,stress_ras,111,+COMMANDS=10 +LINES=64 +GAP=800,$(SMALL)))
$(eval $(call add_test,stress_ras_6,stress_ras,112,+COMMANDS=10 +LINES=64 +GAP=800 +FLOOD=1,$(SMALL)))
$(eval $(call add_test,stress_ras_7,stress_ras,113,+COMMANDS=12 +LINES=24 +GAP=1000,$(SMALL)))

# seeds of the loss stress that found design faults (design review R63, R66 and R93) and model faults
# (R77, R94); seed 110 once read wrong data after a sync-flood reset, which was not traced or seen again
$(eval $(call add_test,stress_ras_8,stress_ras,103,+COMMANDS=10 +LINES=64 +GAP=1000,$(SMALL)))
$(eval $(call add_test,stress_ras_9,stress_ras,110,+COMMANDS=10 +LINES=32 +GAP=1200 +FLOOD=1,$(SMALL)))
$(eval $(call add_test,stress_ras_10,stress_ras,107,+COMMANDS=10 +LINES=48 +GAP=700,$(SMALL)))
$(eval $(call add_test,stress_ras_11,stress_ras,119,+COMMANDS=10 +LINES=32 +GAP=600,$(SMALL)))
$(eval $(call add_test,stress_ras_12,stress_ras,120,+COMMANDS=10 +LINES=32 +GAP=600 +FLOOD=1,$(SMALL)))

# further seeds of the loss stress that found model faults
$(eval $(call add_test,stress_ras_13,stress_ras,121,+COMMANDS=8 +LINES=24 +GAP=600,$(SMALL)))
$(eval $(call add_test,stress_ras_14,stress_ras,127,+COMMANDS=8 +LINES=32 +GAP=700,$(SMALL)))
$(eval $(call add_test,stress_ras_15,stress_ras,134,+COMMANDS=11 +LINES=64 +GAP=1400 +FLOOD=1 +LOSS_FLOW=1,$(SMALL)))
$(eval $(call add_test,stress_ras_16,stress_ras,138,+COMMANDS=10 +LINES=80 +GAP=1000 +FLOOD=1 +LOSS_FLOW=1,$(SMALL)))

# seeds of the loss stress that found model faults after the tracker changes (design review R78 to
# R80, R87) and the design's poisoned write of a lost write-back whose data a probe had taken (R82)
$(eval $(call add_test,stress_ras_17,stress_ras,122,+COMMANDS=10 +LINES=32 +GAP=800 +FLOOD=1,$(SMALL)))
$(eval $(call add_test,stress_ras_18,stress_ras,123,+COMMANDS=12 +LINES=48 +GAP=1000,$(SMALL)))
$(eval $(call add_test,stress_ras_19,stress_ras,132,+COMMANDS=12 +LINES=48 +GAP=700 +FLOOD=1 +LOSS_FLOW=1,$(SMALL)))
$(eval $(call add_test,stress_ras_20,stress_ras,135,+COMMANDS=9 +LINES=96 +GAP=800 +LOSS_FLOW=1,-GPF_SETS=16))

# further seeds of the loss stress that found faults of the model or the loss stress outside CI
$(eval $(call add_test,stress_ras_21,stress_ras,150,+COMMANDS=12 +LINES=48 +GAP=700 +LOSS_FLOW=1,$(SMALL)))
$(eval $(call add_test,stress_ras_22,stress_ras,151,+COMMANDS=8 +LINES=80 +GAP=700 +LOSS_FLOW=1,$(SMALL)))
$(eval $(call add_test,stress_ras_23,stress_ras,145,+LINES=80 +GAP=700 +FLOOD=1 +LOSS_FLOW=1,$(SMALL)))
$(eval $(call add_test,stress_ras_24,stress_ras,143,+COMMANDS=9 +LINES=24 +GAP=1500 +FLOOD=1,$(SMALL)))

# seeds of the loss stress from 201 on that found a design fault (design review R100)
$(eval $(call add_test,stress_ras_30,stress_ras,259,+LOSS_FLOW=1,$(SMALL)))
$(eval $(call add_test,stress_ras_41,stress_ras,354,+LINES=80 +GAP=700,$(SMALL)))
$(eval $(call add_test,stress_ras_44,stress_ras,378,,$(SMALL)))

# a seed of the loss stress that found a case the specification leaves open (design review R100)
$(eval $(call add_test,stress_ras_36,stress_ras,324,+COMMANDS=40 +LINES=48 +GAP=900,$(SMALL)))

# seeds of the loss stress from 201 on that found model faults (design review R97 and R98)
$(eval $(call add_test,stress_ras_25,stress_ras,216,+COMMANDS=10 +LINES=64 +GAP=800,$(SMALL)))
$(eval $(call add_test,stress_ras_26,stress_ras,207,+FLOOD=1,$(SMALL)))
$(eval $(call add_test,stress_ras_27,stress_ras,208,+FLOOD=1,$(SMALL)))
$(eval $(call add_test,stress_ras_32,stress_ras,268,+COMMANDS=10 +LINES=32 +GAP=600 +FLOOD=1,$(SMALL)))
$(eval $(call add_test,stress_ras_33,stress_ras,277,,$(SMALL)))
$(eval $(call add_test,stress_ras_35,stress_ras,320,+COMMANDS=9 +LINES=24 +GAP=1500,$(SMALL)))
$(eval $(call add_test,stress_ras_37,stress_ras,334,+FLOOD=1 +LOSS_FLOW=1,$(SMALL)))
$(eval $(call add_test,stress_ras_38,stress_ras,351,+COMMANDS=10 +LINES=32 +GAP=600,$(SMALL)))
$(eval $(call add_test,stress_ras_39,stress_ras,355,+COMMANDS=40 +LINES=32 +GAP=600 +LOSS_FLOW=1,$(SMALL)))
$(eval $(call add_test,stress_ras_42,stress_ras,367,+COMMANDS=40 +LINES=32 +GAP=600 +LOSS_FLOW=1,$(SMALL)))
$(eval $(call add_test,stress_ras_43,stress_ras,372,+LOSS_FLOW=1,$(SMALL)))
$(eval $(call add_test,stress_ras_45,stress_ras,387,+FLOOD=1,$(SMALL)))
$(eval $(call add_test,stress_ras_46,stress_ras,388,+LOSS_FLOW=1,$(SMALL)))
$(eval $(call add_test,stress_ras_47,stress_ras,390,+LINES=32,$(SMALL)))
$(eval $(call add_test,stress_ras_48,stress_ras,396,+LOSS_FLOW=1,$(SMALL)))
$(eval $(call add_test,stress_ras_49,stress_ras,402,,$(SMALL)))
$(eval $(call add_test,stress_ras_50,stress_ras,348,+COMMANDS=40 +LINES=48 +GAP=900,$(SMALL)))
$(eval $(call add_test,stress_ras_51,stress_ras,413,+COMMANDS=40 +LINES=32 +GAP=600 +FLOOD=1,$(SMALL)))
$(eval $(call add_test,stress_ras_52,stress_ras,414,+COMMANDS=12 +LINES=24 +GAP=1000 +LOSS_FLOW=1,$(SMALL)))
$(eval $(call add_test,stress_ras_53,stress_ras,417,,$(SMALL)))
$(eval $(call add_test,stress_ras_55,stress_ras,424,+LOSS_FLOW=1,$(SMALL)))
$(eval $(call add_test,stress_ras_56,stress_ras,433,+LINES=96 +GAP=900,$(SMALL)))
$(eval $(call add_test,stress_ras_57,stress_ras,435,,$(SMALL)))
$(eval $(call add_test,stress_ras_58,stress_ras,450,+FLOOD=1 +LINES=48,$(SMALL)))
$(eval $(call add_test,stress_ras_59,stress_ras,455,+COMMANDS=10 +LINES=64 +GAP=800 +LOSS_FLOW=1,$(SMALL)))
$(eval $(call add_test,stress_ras_60,stress_ras,456,+COMMANDS=40 +LINES=64 +GAP=1000,$(SMALL)))
$(eval $(call add_test,stress_ras_61,stress_ras,458,+FLOOD=1 +LINES=48,$(SMALL)))

# seeds of the loss stress from 201 on that found faults of its own checks after a timeout (design review R99)
$(eval $(call add_test,stress_ras_28,stress_ras,232,+COMMANDS=12 +LINES=48 +GAP=700 +LOSS_FLOW=1,$(SMALL)))
$(eval $(call add_test,stress_ras_29,stress_ras,249,+LINES=32,$(SMALL)))
$(eval $(call add_test,stress_ras_31,stress_ras,264,+LINES=32,$(SMALL)))
$(eval $(call add_test,stress_ras_34,stress_ras,312,+COMMANDS=40 +LINES=48 +GAP=900,$(SMALL)))
$(eval $(call add_test,stress_ras_40,stress_ras,363,+COMMANDS=10 +LINES=32 +GAP=600,$(SMALL)))
$(eval $(call add_test,stress_ras_54,stress_ras,421,+LINES=96 +GAP=900,$(SMALL)))

# seeds of the link loss in broadcast mode from 201 on that found a model fault (design review R97)
$(eval $(call add_test,link_down_broadcast_2,link_down_broadcast,201,,$(SMALL)))
$(eval $(call add_test,link_down_broadcast_3,link_down_broadcast,209,,$(SMALL)))

# a lost owner's line rewritten between the loss and its report, and posted writes sent just before a timeout
$(eval $(call add_test,lost_owner_rewritten_write,lost_owner_rewritten,1,+KIND=write,$(SMALL)))
$(eval $(call add_test,lost_owner_rewritten_upgrade,lost_owner_rewritten,1,+KIND=upgrade,$(SMALL)))
$(eval $(call add_test,lost_writer_offsets_posted,lost_writer_offsets,1,+POSTED=1,$(SMALL)))
