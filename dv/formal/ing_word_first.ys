# Mutant M24 widens the first flag of the parser's words by one beat. The flag
# reaches only fl_ing_write, through a FIFO that stores it unchanged, so the
# change is equivalent when the writer built for synthesis never reads it.
read_slang -D SYNTHESIS --top fl_ing_write ../../rtl/fl_pkg.sv ../../rtl/common/fl_fifo.sv ../../rtl/common/fl_ram_1r1w.sv ../../rtl/ingress/fl_ing_defs_pkg.sv ../../rtl/ingress/fl_ing_write.sv
prep -flatten -top fl_ing_write
opt_clean
splitnets -ports

# Word bits from the bottom: lookup, has_data, last, first
select -assert-count 1 w:i_word[3]
select -assert-none w:i_word[3] %co1 w:i_word[3] %d

# The same check on the last flag must find its readers
select -assert-any w:i_word[2] %co1 w:i_word[2] %d
