[tasks]
prove
bound
cover

[options]
prove: mode prove
prove: depth 4
bound: mode prove
cover: mode cover
cover: depth 48
cover: vcd off
prove: timeout 420
bound: timeout 1200
cover: timeout 420

[engines]
prove: smtbmc bitwuzla
bound: abc pdr
cover: smtbmc bitwuzla

[script]
prove: read_slang -U SYNTHESIS -I . vhn_rcfg_sweep.v vhn_sweep_formal.sv --top vhn_sweep_formal
bound: read_slang -U SYNTHESIS -I . vhn_rcfg_sweep.v vhn_sweep_formal.sv --top vhn_sweep_formal -G ENV_BOUND=1 -G PF_SETS=2
cover: read_slang -U SYNTHESIS -I . vhn_rcfg_sweep.v vhn_sweep_formal.sv --top vhn_sweep_formal -G ENV_BOUND=1 -G PF_SETS=2
prep -top vhn_sweep_formal
bound: flatten
bound: techmap
bound: setundef -anyseq

[files]
rtl/include/vhn_msg.vh
rtl/include/vhn_pf.vh
rtl/reconfig/vhn_rcfg_sweep.v
dv/formal/vhn_formal_reset.svh
dv/formal/vhn_sweep_formal.sv
