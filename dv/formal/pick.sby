[tasks]
update
lookup
updateroom

[options]
mode prove
update: depth 6
lookup: depth 6
updateroom: depth 12
timeout 420

[engines]
smtbmc bitwuzla

[script]
update: read_slang -U SYNTHESIS -I . vhn_rr_arb.v vhn_onehot_enc.v vhn_trk_pick_sweep.v vhn_pick_formal.sv --top vhn_pick_formal -G LOOKUP=0
lookup: read_slang -U SYNTHESIS -I . vhn_rr_arb.v vhn_onehot_enc.v vhn_trk_pick_sweep.v vhn_pick_formal.sv --top vhn_pick_formal -G LOOKUP=1
updateroom: read_slang -U SYNTHESIS -I . vhn_rr_arb.v vhn_onehot_enc.v vhn_trk_pick_sweep.v vhn_pick_formal.sv --top vhn_pick_formal -G LOOKUP=0 -G ROOM_KEPT=1
prep -top vhn_pick_formal

[files]
rtl/common/vhn_rr_arb.v
rtl/common/vhn_onehot_enc.v
rtl/tracker/vhn_trk_pick_sweep.v
dv/formal/vhn_formal_reset.svh
dv/formal/vhn_pick_formal.sv

