[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 14
# The prove task needs about 330 s of CPU at N 6, the longest of the proofs.
timeout 3600

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL --top fl_prot_order -G N=6 -G DW=8 fl_pkg.sv fl_prot_base_pkg.sv fl_prot_order.sv prot_order_props.sv
setundef -undriven -anyconst a:anyconst
setundef -undriven -anyseq a:anyseq
prep -top fl_prot_order

[files]
../../rtl/fl_pkg.sv
../../rtl/protocol/fl_prot_base_pkg.sv
../../rtl/protocol/fl_prot_order.sv
prot_order_props.sv
