[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 8
cover: vcd off
timeout 420

[engines]
smtbmc bitwuzla

[script]
read_slang -U SYNTHESIS -I . vhn_atomic_io.v vhn_aio_formal.sv --top vhn_aio_formal
prep -top vhn_aio_formal

[files]
rtl/include/vhn_msg.vh
rtl/atomic_io/vhn_atomic_io.v
dv/formal/vhn_formal_reset.svh
dv/formal/vhn_aio_formal.sv
