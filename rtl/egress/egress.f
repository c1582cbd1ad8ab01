rtl/egress/fl_egr_wire.sv
rtl/egress/fl_egr_pcf.sv
rtl/egress/fl_egr_sched.sv
rtl/egress/fl_egr_queues.sv
rtl/egress/fl_egr_release.sv
rtl/egress/fl_egr_tt.sv
rtl/egress/fl_egr_guard.sv
rtl/egress/fl_egr_reader.sv
rtl/egress/fl_egr_port.sv
rtl/egress/fl_egress.sv
