[tasks]
borrow
bound
cover

[options]
borrow: mode prove
borrow: depth 12
bound: mode prove
bound: depth 24
cover: mode cover
cover: depth 40
cover: vcd off
timeout 420

[engines]
borrow: smtbmc bitwuzla
bound: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
borrow: read_slang -U SYNTHESIS -I . vhn_trk_alloc.v vhn_alloc_formal.sv --top vhn_alloc_formal
cover: read_slang -U SYNTHESIS -I . vhn_trk_alloc.v vhn_alloc_formal.sv --top vhn_alloc_formal
bound: read_slang -U SYNTHESIS -I . vhn_trk_alloc.v vhn_alloc_formal.sv --top vhn_alloc_formal -G RETIRE_MAX=6 -G WAIT_LIMIT=17 -G REFUSE_LIMIT=8
prep -top vhn_alloc_formal

[files]
rtl/include/vhn_msg.vh
rtl/include/vhn_pf.vh
rtl/include/vhn_regs.vh
rtl/tracker/vhn_trk_alloc.v
dv/formal/vhn_formal_reset.svh
dv/formal/vhn_alloc_formal.sv
