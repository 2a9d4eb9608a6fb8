[tasks]
gap

[options]
mode prove
depth 14
timeout 420

[engines]
smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS -I . vhn_rr_arb.v vhn_ram_sp.v vhn_secded_enc.v vhn_secded_dec.v vhn_onehot_enc.v vhn_onehot_mux.v vhn_pf_pend.v vhn_pf_room.v vhn_bie_victim.v vhn_pf.v vhn_bankroom_formal.sv --top vhn_bankroom_formal
prep -top vhn_bankroom_formal
memory_map
opt -fast

[files]
rtl/include/vhn_msg.vh
rtl/include/vhn_pf.vh
rtl/common/vhn_rr_arb.v
rtl/common/vhn_ram_sp.v
rtl/common/vhn_secded_enc.v
rtl/common/vhn_secded_dec.v
rtl/common/vhn_onehot_enc.v
rtl/common/vhn_onehot_mux.v
rtl/pf/vhn_pf_pend.v
rtl/pf/vhn_pf_room.v
rtl/bie/vhn_bie_victim.v
rtl/pf/vhn_pf.v
dv/formal/vhn_formal_reset.svh
dv/formal/vhn_bankroom_formal.sv
