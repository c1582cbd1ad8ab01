[tasks]
prove_d4 d4 prove
prove_d3 d3 prove
cover_d4 d4 cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12
timeout 3600

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
d4: read_slang -D FORMAL --top fl_fifo -G DEPTH=4 -G WIDTH=8 fl_fifo.sv fifo_props.sv
d3: read_slang -D FORMAL --top fl_fifo -G DEPTH=3 -G WIDTH=8 fl_fifo.sv fifo_props.sv
setundef -undriven -anyconst a:anyconst
setundef -undriven -anyseq a:anyseq
prep -top fl_fifo

[files]
../../rtl/common/fl_fifo.sv
fifo_props.sv
