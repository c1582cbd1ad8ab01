[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 10
cover: vcd off
# The cover task needs about 290 s of CPU to reach step 9, and the prove task 180 s.
timeout 3600

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL --top fl_buf_release fl_pkg.sv fl_ram_1r1w.sv fl_fifo.sv fl_rr_arb.sv fl_buf_release.sv buf_release_props.sv
setundef -undriven -anyconst a:anyconst
setundef -undriven -anyseq a:anyseq
prep -top fl_buf_release

[files]
../../rtl/fl_pkg.sv
../../rtl/common/fl_ram_1r1w.sv
../../rtl/common/fl_fifo.sv
../../rtl/common/fl_rr_arb.sv
../../rtl/bufmgr/fl_buf_release.sv
buf_release_props.sv
