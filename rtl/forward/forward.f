rtl/forward/fl_fwd_lookup.sv
rtl/forward/fl_fwd_police.sv
rtl/forward/fl_fwd_check.sv
rtl/forward/fl_forward.sv
