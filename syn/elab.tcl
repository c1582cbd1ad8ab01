yosys -import

set out $::env(FL_ELAB_DIR)

read_slang --top fl_tte -f rtl/fl_tte.f -D SYNTHESIS
yosys hierarchy -check -top fl_tte
yosys proc
yosys opt_clean
tee -o $out/check.txt check
tee -o $out/latches.txt select -list {t:$dlatch} {t:$adlatch} {t:$dlatchsr}
yosys stat -top fl_tte
