[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24
cover: vcd off
prove: timeout 1200
cover: timeout 420

[engines]
smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS -I . vhn_rr_arb.v vhn_trk_order.v vhn_order_formal.sv --top vhn_order_formal -G TRK_N=4
prep -top vhn_order_formal

[files]
rtl/include/vhn_msg.vh
rtl/common/vhn_rr_arb.v
rtl/tracker/vhn_trk_order.v
dv/formal/vhn_formal_reset.svh
dv/formal/vhn_order_formal.sv
