rtl/protocol/fl_prot_base_pkg.sv
rtl/protocol/fl_prot_sum3.sv
rtl/protocol/fl_prot_order.sv
rtl/protocol/fl_prot_permq.sv
rtl/protocol/fl_prot_sched.sv
rtl/protocol/fl_prot_event.sv
rtl/protocol/fl_prot_window.sv
rtl/protocol/fl_prot_clkcmd.sv
rtl/protocol/fl_prot_fsm.sv
rtl/protocol/fl_prot_dispatch.sv
rtl/protocol/fl_protocol.sv
