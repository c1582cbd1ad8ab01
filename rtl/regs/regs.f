rtl/regs/fl_regs_config.sv
rtl/regs/fl_regs_port_drops.sv
rtl/regs/fl_regs_drop_queue.sv
rtl/regs/fl_regs_link_bank.sv
rtl/regs/fl_regs_link_drops.sv
rtl/regs/fl_regs.sv
