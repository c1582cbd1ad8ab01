dv/tb/fl_tb_pkg.sv
dv/tb/fl_tb_tests.sv
dv/tb/fl_tb_tests_iso.sv
dv/tb/fl_tb_tests_stress.sv
dv/tb/fl_tb_tests_regs.sv
dv/tb/fl_tb_tests_cover.sv
dv/tb/fl_tb_tests_sign.sv
dv/tb/fl_tb_tests_carry.sv
dv/tb/fl_tb_tests_sync.sv
dv/tb/fl_tb_tests_bank.sv
dv/tb/fl_tb_backdoor.sv
dv/tb/tb_top.sv
