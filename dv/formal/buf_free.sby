[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 20
timeout 3600

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL --top fl_buf_free fl_pkg.sv fl_ram_1r1w.sv fl_fifo.sv fl_buf_free.sv buf_free_props.sv
setundef -undriven -anyconst a:anyconst
setundef -undriven -anyseq a:anyseq
prep -top fl_buf_free

[files]
../../rtl/fl_pkg.sv
../../rtl/common/fl_ram_1r1w.sv
../../rtl/common/fl_fifo.sv
../../rtl/bufmgr/fl_buf_free.sv
buf_free_props.sv
