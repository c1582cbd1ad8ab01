rtl/fl_pkg.sv
rtl/common/fl_ram_sp.sv
rtl/common/fl_ram_1r1w.sv
rtl/common/fl_fifo.sv
rtl/common/fl_rr_arb.sv
-f rtl/clock/clock.f
-f rtl/regs/regs.f
-f rtl/ingress/ingress.f
-f rtl/forward/forward.f
-f rtl/bufmgr/bufmgr.f
-f rtl/egress/egress.f
-f rtl/compress/compress.f
-f rtl/protocol/protocol.f
rtl/fl_tte.sv
