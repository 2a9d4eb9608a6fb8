[tasks]
order8
order4
progress
lost
cover
handoff
borrow
borrowcover
line
dwell
work
retire
retirecover

[options]
order8: mode bmc
order8: depth 11
order4: mode bmc
order4: depth 16
progress: mode bmc
progress: depth 16
lost: mode bmc
lost: depth 12
cover: mode cover
cover: depth 16
handoff: mode cover
handoff: depth 16
borrow: mode prove
borrow: depth 4
borrowcover: mode cover
borrowcover: depth 12
line: mode prove
line: depth 8
dwell: mode prove
dwell: depth 10
work: mode prove
work: depth 10
retire: mode prove
retire: depth 4
retirecover: mode cover
retirecover: depth 12
vcd_sim on
timeout 1200

[engines]
order8: smtbmc bitwuzla
order4: smtbmc bitwuzla
progress: smtbmc bitwuzla
lost: smtbmc bitwuzla
cover: smtbmc bitwuzla
handoff: smtbmc bitwuzla
borrow: smtbmc bitwuzla
borrowcover: smtbmc bitwuzla
line: smtbmc bitwuzla
dwell: smtbmc yices
work: smtbmc yices
retire: smtbmc yices
retirecover: smtbmc yices

[script]
order8: read_slang -U SYNTHESIS -I . vhn_rr_arb.v vhn_onehot_enc.v vhn_onehot_mux.v vhn_trk_pick.v vhn_trk_pick_sweep.v vhn_trk_alloc.v vhn_trk_chain.v vhn_trk_fields.v vhn_trk_entry.v vhn_trk_lanes.v vhn_trk_order.v vhn_trk_outcome.v vhn_trk_result.v vhn_trk_rsp.v vhn_tracker.v vhn_tracker_formal.sv --top vhn_tracker_formal -G TRK_N=8 -G TRK_WB_N=2 -G TRK_EV_N=2
order4: read_slang -U SYNTHESIS -I . vhn_rr_arb.v vhn_onehot_enc.v vhn_onehot_mux.v vhn_trk_pick.v vhn_trk_pick_sweep.v vhn_trk_alloc.v vhn_trk_chain.v vhn_trk_fields.v vhn_trk_entry.v vhn_trk_lanes.v vhn_trk_order.v vhn_trk_outcome.v vhn_trk_result.v vhn_trk_rsp.v vhn_tracker.v vhn_tracker_formal.sv --top vhn_tracker_formal -G TRK_N=4 -G TRK_WB_N=1 -G TRK_EV_N=1
handoff: read_slang -U SYNTHESIS -I . vhn_rr_arb.v vhn_onehot_enc.v vhn_onehot_mux.v vhn_trk_pick.v vhn_trk_pick_sweep.v vhn_trk_alloc.v vhn_trk_chain.v vhn_trk_fields.v vhn_trk_entry.v vhn_trk_lanes.v vhn_trk_order.v vhn_trk_outcome.v vhn_trk_result.v vhn_trk_rsp.v vhn_tracker.v vhn_tracker_formal.sv --top vhn_tracker_formal -G TRK_N=4 -G TRK_WB_N=1 -G TRK_EV_N=1
progress: read_slang -U SYNTHESIS -I . vhn_rr_arb.v vhn_onehot_enc.v vhn_onehot_mux.v vhn_trk_pick.v vhn_trk_pick_sweep.v vhn_trk_alloc.v vhn_trk_chain.v vhn_trk_fields.v vhn_trk_entry.v vhn_trk_lanes.v vhn_trk_order.v vhn_trk_outcome.v vhn_trk_result.v vhn_trk_rsp.v vhn_tracker.v vhn_tracker_formal.sv --top vhn_tracker_formal -G TRK_N=4 -G TRK_WB_N=1 -G TRK_EV_N=1 -G ENV_BOUND=1
lost: read_slang -U SYNTHESIS -I . vhn_rr_arb.v vhn_onehot_enc.v vhn_onehot_mux.v vhn_trk_pick.v vhn_trk_pick_sweep.v vhn_trk_alloc.v vhn_trk_chain.v vhn_trk_fields.v vhn_trk_entry.v vhn_trk_lanes.v vhn_trk_order.v vhn_trk_outcome.v vhn_trk_result.v vhn_trk_rsp.v vhn_tracker.v vhn_tracker_formal.sv --top vhn_tracker_formal -G TRK_N=4 -G TRK_WB_N=1 -G TRK_EV_N=1 -G ENV_BOUND=1 -G LOSS=1
cover: read_slang -U SYNTHESIS -I . vhn_rr_arb.v vhn_onehot_enc.v vhn_onehot_mux.v vhn_trk_pick.v vhn_trk_pick_sweep.v vhn_trk_alloc.v vhn_trk_chain.v vhn_trk_fields.v vhn_trk_entry.v vhn_trk_lanes.v vhn_trk_order.v vhn_trk_outcome.v vhn_trk_result.v vhn_trk_rsp.v vhn_tracker.v vhn_tracker_formal.sv --top vhn_tracker_formal -G TRK_N=4 -G TRK_WB_N=1 -G TRK_EV_N=1 -G ENV_BOUND=1 -G LOSS=1
borrow: read_slang -U SYNTHESIS -I . vhn_rr_arb.v vhn_onehot_enc.v vhn_onehot_mux.v vhn_trk_pick.v vhn_trk_pick_sweep.v vhn_trk_alloc.v vhn_trk_chain.v vhn_trk_fields.v vhn_trk_entry.v vhn_trk_lanes.v vhn_trk_order.v vhn_trk_outcome.v vhn_trk_result.v vhn_trk_rsp.v vhn_tracker.v vhn_tracker_formal.sv --top vhn_tracker_formal -G TRK_N=8 -G TRK_WB_N=2 -G TRK_EV_N=2 -G BORROW=1
borrowcover: read_slang -U SYNTHESIS -I . vhn_rr_arb.v vhn_onehot_enc.v vhn_onehot_mux.v vhn_trk_pick.v vhn_trk_pick_sweep.v vhn_trk_alloc.v vhn_trk_chain.v vhn_trk_fields.v vhn_trk_entry.v vhn_trk_lanes.v vhn_trk_order.v vhn_trk_outcome.v vhn_trk_result.v vhn_trk_rsp.v vhn_tracker.v vhn_tracker_formal.sv --top vhn_tracker_formal -G TRK_N=8 -G TRK_WB_N=2 -G TRK_EV_N=2 -G BORROW=1
line: read_slang -U SYNTHESIS -I . vhn_rr_arb.v vhn_onehot_enc.v vhn_onehot_mux.v vhn_trk_pick.v vhn_trk_pick_sweep.v vhn_trk_alloc.v vhn_trk_chain.v vhn_trk_fields.v vhn_trk_entry.v vhn_trk_lanes.v vhn_trk_order.v vhn_trk_outcome.v vhn_trk_result.v vhn_trk_rsp.v vhn_tracker.v vhn_tracker_formal.sv --top vhn_tracker_formal -G TRK_N=4 -G TRK_WB_N=1 -G TRK_EV_N=1 -G LINE=1
dwell: read_slang -U SYNTHESIS -I . vhn_rr_arb.v vhn_onehot_enc.v vhn_onehot_mux.v vhn_trk_pick.v vhn_trk_pick_sweep.v vhn_trk_alloc.v vhn_trk_chain.v vhn_trk_fields.v vhn_trk_entry.v vhn_trk_lanes.v vhn_trk_order.v vhn_trk_outcome.v vhn_trk_result.v vhn_trk_rsp.v vhn_tracker.v vhn_tracker_formal.sv --top vhn_tracker_formal -G TRK_N=4 -G TRK_WB_N=1 -G TRK_EV_N=1 -G LINE=1 -G ENV_BOUND=1
work: read_slang -U SYNTHESIS -I . vhn_rr_arb.v vhn_onehot_enc.v vhn_onehot_mux.v vhn_trk_pick.v vhn_trk_pick_sweep.v vhn_trk_alloc.v vhn_trk_chain.v vhn_trk_fields.v vhn_trk_entry.v vhn_trk_lanes.v vhn_trk_order.v vhn_trk_outcome.v vhn_trk_result.v vhn_trk_rsp.v vhn_tracker.v vhn_tracker_formal.sv --top vhn_tracker_formal -G TRK_N=4 -G TRK_WB_N=1 -G TRK_EV_N=1 -G LINE=1 -G ENV_BOUND=1 -G WORK=1
retire: read_slang -U SYNTHESIS -I . vhn_rr_arb.v vhn_onehot_enc.v vhn_onehot_mux.v vhn_trk_pick.v vhn_trk_pick_sweep.v vhn_trk_alloc.v vhn_trk_chain.v vhn_trk_fields.v vhn_trk_entry.v vhn_trk_lanes.v vhn_trk_order.v vhn_trk_outcome.v vhn_trk_result.v vhn_trk_rsp.v vhn_tracker.v vhn_tracker_formal.sv --top vhn_tracker_formal -G TRK_N=4 -G TRK_WB_N=1 -G TRK_EV_N=1 -G LINE=1 -G ENV_BOUND=1 -G WORK=1 -G RETIRE=1
retirecover: read_slang -U SYNTHESIS -I . vhn_rr_arb.v vhn_onehot_enc.v vhn_onehot_mux.v vhn_trk_pick.v vhn_trk_pick_sweep.v vhn_trk_alloc.v vhn_trk_chain.v vhn_trk_fields.v vhn_trk_entry.v vhn_trk_lanes.v vhn_trk_order.v vhn_trk_outcome.v vhn_trk_result.v vhn_trk_rsp.v vhn_tracker.v vhn_tracker_formal.sv --top vhn_tracker_formal -G TRK_N=4 -G TRK_WB_N=1 -G TRK_EV_N=1 -G LINE=1 -G ENV_BOUND=1 -G WORK=1 -G RETIRE=1
prep -top vhn_tracker_formal
retire: chformal -assert2assume t:$check n:*retire_* %d
retirecover: chformal -assert2assume
retirecover: chformal -cover -remove t:$check n:*retire_* %d

[files]
rtl/include/vhn_msg.vh
rtl/include/vhn_pf.vh
rtl/include/vhn_regs.vh
rtl/include/vhn_trk_state.vh
rtl/common/vhn_rr_arb.v
rtl/common/vhn_onehot_enc.v
rtl/common/vhn_onehot_mux.v
rtl/tracker/vhn_trk_pick.v
rtl/tracker/vhn_trk_pick_sweep.v
rtl/tracker/vhn_trk_alloc.v
rtl/tracker/vhn_trk_chain.v
rtl/tracker/vhn_trk_fields.v
rtl/tracker/vhn_trk_entry.v
rtl/tracker/vhn_trk_lanes.v
rtl/tracker/vhn_trk_order.v
rtl/tracker/vhn_trk_outcome.v
rtl/tracker/vhn_trk_result.v
rtl/tracker/vhn_trk_rsp.v
rtl/tracker/vhn_tracker.v
dv/formal/vhn_formal_reset.svh
dv/formal/vhn_tracker_formal.sv
