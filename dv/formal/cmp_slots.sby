[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 14
timeout 3600

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL --top fl_compress --blackboxed-module fl_cmp_sorter --blackboxed-module fl_cmp_fta fl_pkg.sv fl_cmp_sorter.sv fl_cmp_fta.sv fl_compress.sv cmp_slots_props.sv
setundef -undriven -anyconst a:anyconst
setundef -undriven -anyseq a:anyseq
cutpoint -blackbox
prep -top fl_compress

[files]
../../rtl/fl_pkg.sv
../../rtl/compress/fl_cmp_sorter.sv
../../rtl/compress/fl_cmp_fta.sv
../../rtl/compress/fl_compress.sv
cmp_slots_props.sv
