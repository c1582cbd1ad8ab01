rtl/regs/fl_regs_config.sv
rtl/regs/fl_regs_port_drops.sv
rtl/regs/fl_regs_link_drops.sv
rtl/regs/fl_regs.sv
