rtl/ingress/fl_ing_defs_pkg.sv
rtl/ingress/fl_ing_stage.sv
rtl/ingress/fl_ing_parse.sv
rtl/ingress/fl_ing_write.sv
rtl/ingress/fl_ing_tail.sv
rtl/ingress/fl_ingress.sv
