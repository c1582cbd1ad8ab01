yosys -import

read_slang --top fl_tte -f rtl/fl_tte.f -D SYNTHESIS
hierarchy -check -top fl_tte
proc
opt_clean
tee -o build/elab/check.txt check
tee -o build/elab/latches.txt select -list {t:$dlatch} {t:$adlatch} {t:$dlatchsr}
stat -top fl_tte
