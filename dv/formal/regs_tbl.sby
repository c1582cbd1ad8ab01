[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12
timeout 3600

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL --top fl_regs --blackboxed-module fl_regs_link_drops fl_pkg.sv fl_ram_sp.sv fl_ram_1r1w.sv fl_fifo.sv fl_rr_arb.sv fl_regs_config.sv fl_regs_port_drops.sv fl_regs_drop_queue.sv fl_regs_link_bank.sv fl_regs_link_drops.sv fl_regs.sv regs_tbl_props.sv
setundef -undriven -anyconst a:anyconst
setundef -undriven -anyseq a:anyseq
cutpoint -blackbox
prep -top fl_regs

[files]
../../rtl/fl_pkg.sv
../../rtl/common/fl_ram_sp.sv
../../rtl/common/fl_ram_1r1w.sv
../../rtl/common/fl_fifo.sv
../../rtl/common/fl_rr_arb.sv
../../rtl/regs/fl_regs_config.sv
../../rtl/regs/fl_regs_port_drops.sv
../../rtl/regs/fl_regs_drop_queue.sv
../../rtl/regs/fl_regs_link_bank.sv
../../rtl/regs/fl_regs_link_drops.sv
../../rtl/regs/fl_regs.sv
regs_tbl_props.sv
