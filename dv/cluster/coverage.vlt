`verilator_config
coverage_off -file "rtl/bufmgr/*"
coverage_off -file "rtl/common/*"
coverage_off -file "rtl/egress/*"
coverage_off -file "rtl/forward/*"
coverage_off -file "rtl/ingress/*"
coverage_off -file "rtl/regs/*"
coverage_off -file "rtl/fl_tte.sv"
