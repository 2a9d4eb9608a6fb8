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
read_slang -U SYNTHESIS -I . vhn_fifo.v vhn_ram_sp.v vhn_rr_arb.v vhn_ingress_rsp_buf.v vhn_ingress.v vhn_ingress_formal.sv --top vhn_ingress_formal
prep -top vhn_ingress_formal

[files]
rtl/include/vhn_msg.vh
rtl/common/vhn_fifo.v
rtl/common/vhn_ram_sp.v
rtl/common/vhn_rr_arb.v
rtl/ingress/vhn_ingress_rsp_buf.v
rtl/ingress/vhn_ingress.v
dv/formal/vhn_formal_reset.svh
dv/formal/vhn_ingress_formal.sv
