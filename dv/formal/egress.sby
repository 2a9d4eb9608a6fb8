[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24
cover: vcd off
timeout 420

[engines]
smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS -I . vhn_fifo.v vhn_egress.v vhn_egress_formal.sv --top vhn_egress_formal
prep -top vhn_egress_formal

[files]
rtl/include/vhn_msg.vh
rtl/common/vhn_fifo.v
rtl/egress/vhn_egress.v
dv/formal/vhn_formal_reset.svh
dv/formal/vhn_egress_formal.sv
