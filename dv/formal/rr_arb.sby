[tasks]
prove_n8 n8 prove
prove_n9 n9 prove
prove_n18 n18 prove
cover_n9 n9 cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16
timeout 3600

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
n8: read_slang -D FORMAL --top fl_rr_arb -G N=8 fl_rr_arb.sv rr_arb_props.sv
n9: read_slang -D FORMAL --top fl_rr_arb -G N=9 fl_rr_arb.sv rr_arb_props.sv
n18: read_slang -D FORMAL --top fl_rr_arb -G N=18 fl_rr_arb.sv rr_arb_props.sv
setundef -undriven -anyconst a:anyconst
setundef -undriven -anyseq a:anyseq
prep -top fl_rr_arb

[files]
../../rtl/common/fl_rr_arb.sv
rr_arb_props.sv
