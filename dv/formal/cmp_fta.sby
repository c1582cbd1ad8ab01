[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 7
cover: mode cover
cover: depth 10
timeout 3600

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL --top fl_cmp_fta fl_pkg.sv fl_cmp_fta.sv cmp_fta_props.sv
setundef -undriven -anyconst a:anyconst
setundef -undriven -anyseq a:anyseq
prep -top fl_cmp_fta

[files]
../../rtl/fl_pkg.sv
../../rtl/compress/fl_cmp_fta.sv
cmp_fta_props.sv
