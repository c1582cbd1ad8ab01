# FORMAL PROOFS
# Each dv/formal/<name>.sby runs in $(BUILD)/formal/<name>_<task>. A proof passes
# only when every one of its tasks leaves a status of PASS, so a failed,
# undecided, timed-out or broken run stops the target.
BUILD         ?= build
VERILATOR     ?= verilator
SBY           ?= sby
SBY_JOBS      ?= 2
FORMAL_DIR    := dv/formal
FORMAL_OUT    := $(BUILD)/formal
FORMAL_NAMES  := $(basename $(notdir $(wildcard $(FORMAL_DIR)/*.sby)))
FORMAL_PROPS  := $(wildcard $(FORMAL_DIR)/*_props.sv)
FORMAL_RTL    := $(wildcard rtl/*.sv rtl/*/*.sv)

.PHONY: formal formal-lint formal-sim
formal: $(foreach n,$(FORMAL_NAMES),$(FORMAL_OUT)/$(n).pass) formal-lint

$(FORMAL_OUT)/%.pass: $(FORMAL_DIR)/%.sby $(FORMAL_DIR)/%_props.sv $(FORMAL_RTL)
	rm -rf $@ $(FORMAL_OUT)/$*_*
	mkdir -p $(FORMAL_OUT)
	cd $(FORMAL_DIR) && TMPDIR=/tmp $(SBY) -f -j $(SBY_JOBS) --prefix $(abspath $(FORMAL_OUT))/$* $*.sby
	for status in $(FORMAL_OUT)/$*_*/status; do \
	  grep -q '^PASS' $$status || { echo "$$status: $$(cat $$status)"; exit 1; }; \
	done
	touch $@

# CONCURRENT TWINS
# The props files bind into the whole core, so every twin is elaborated against
# the real instances and parameters.
formal-lint:
	$(VERILATOR) --lint-only --timing --assert -Wno-lint -Wno-style -Irtl \
	  --top-module fl_tte -f rtl/fl_tte.f $(FORMAL_PROPS)

# The unit testbenches run with every twin bound in. Assertions stop the run.
FORMAL_SIM_UNITS := bufmgr compress protocol
FORMAL_SIM_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                    --x-assign unique --x-initial unique -O2 \
                    -CFLAGS "-O2 -std=c++17" --build-jobs 2 -Irtl

formal-sim: $(foreach u,$(FORMAL_SIM_UNITS),$(FORMAL_OUT)/sim/$(u).pass)

$(FORMAL_OUT)/sim/%.pass: $(FORMAL_PROPS) $(FORMAL_RTL) $(wildcard dv/unit/*/*)
	rm -rf $(FORMAL_OUT)/sim/$* $@
	mkdir -p $(FORMAL_OUT)/sim/$*
	$(VERILATOR) $(FORMAL_SIM_FLAGS) --Mdir $(FORMAL_OUT)/sim/$* --top-module tb_$* -o Vtb_$* \
	  -f rtl/fl_tte.f $(wildcard dv/unit/$*/*.sv) $(wildcard dv/unit/$*/*.c dv/unit/$*/*.cpp) \
	  -Idv/unit/$* $(FORMAL_PROPS)
	set -e; grep -v '^\s*#' dv/unit/$*/tests.txt | grep . | while read -r test args; do \
	  log=$(FORMAL_OUT)/sim/$*/$$test.log; \
	  $(FORMAL_OUT)/sim/$*/Vtb_$* +test=$$test +seed=1 +verilator+seed+1 $$args > $$log 2>&1 || true; \
	  if grep -q '^TEST PASS' $$log && ! grep -qE '%Error|%Fatal|Assertion failed|TEST FAIL' $$log; \
	  then echo "PASS $*/$$test"; else echo "FAIL $*/$$test ($$log)"; exit 1; fi; \
	done
	touch $@
