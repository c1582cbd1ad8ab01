+incdir+dv/tsn/tb
dv/tsn/tb/fl_tsn_tb_if.sv
dv/tsn/tb/fl_tsn_tb_pkg.sv
dv/tsn/tb/fl_tsn_tests.sv
dv/tsn/tb/tb_tsn.sv
