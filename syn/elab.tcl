yosys -import

read_slang --top fl_tte -f rtl/fl_tte.f -D SYNTHESIS
yosys hierarchy -check -top fl_tte
yosys proc
yosys opt_clean
tee -o build/elab/check.txt check
tee -o build/elab/latches.txt select -list {t:$dlatch} {t:$adlatch} {t:$dlatchsr}
yosys stat -top fl_tte
