rtl/clock/fl_clock.sv
