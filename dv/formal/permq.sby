[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 16
timeout 3600

[engines]
smtbmc bitwuzla

[script]
# The queue is proved at PQ_DEPTH 8, with the ordered set of nine entries that follows.
# At the real depth of 32 the base case passes but the induction step did not finish
# in 50 minutes, so 32 is not claimed.
!sed -e 's/PQ_DEPTH = 32;/PQ_DEPTH = 8;/' -e 's/PQ_CNT_W = 6;/PQ_CNT_W = 4;/' fl_pkg.sv > fl_pkg_small.sv
!grep -q 'PQ_DEPTH = 8;' fl_pkg_small.sv
!grep -q 'PQ_CNT_W = 4;' fl_pkg_small.sv
read_slang -D FORMAL --top fl_prot_permq fl_pkg_small.sv fl_rr_arb.sv fl_prot_base_pkg.sv fl_prot_sum3.sv fl_prot_order.sv fl_prot_permq.sv permq_props.sv
setundef -undriven -anyconst a:anyconst
setundef -undriven -anyseq a:anyseq
prep -top fl_prot_permq

[files]
../../rtl/fl_pkg.sv
../../rtl/common/fl_rr_arb.sv
../../rtl/protocol/fl_prot_base_pkg.sv
../../rtl/protocol/fl_prot_sum3.sv
../../rtl/protocol/fl_prot_order.sv
../../rtl/protocol/fl_prot_permq.sv
permq_props.sv
