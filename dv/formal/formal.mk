# FORMAL PROOFS
# Each dv/formal/<name>.sby runs in $(BUILD)/formal/<name>_<task>. A proof passes
# only when every one of its tasks leaves a status of PASS, so a failed,
# undecided, timed-out or broken run stops the target.
BUILD         ?= build
VERILATOR     ?= verilator
SBY           ?= sby
YOSYS         ?= yosys
SBY_JOBS      ?= 2
FORMAL_LIMIT  ?= 3600
FORMAL_CPU    ?= 900
FORMAL_DIR    := dv/formal
FORMAL_OUT    := $(BUILD)/formal
FORMAL_NAMES  := $(basename $(notdir $(wildcard $(FORMAL_DIR)/*.sby)))
FORMAL_PROPS  := $(wildcard $(FORMAL_DIR)/*_props.sv)
FORMAL_RTL    := $(wildcard rtl/*.sv rtl/*/*.sv)
FORMAL_PASSES := $(foreach n,$(FORMAL_NAMES),$(FORMAL_OUT)/$(n).pass)
FORMAL_CHECKS := $(foreach n,$(basename $(notdir $(wildcard $(FORMAL_DIR)/*.ys))),$(FORMAL_OUT)/$(n).check)
FORMAL_AFTER  ?=
TIMED         ?= time

.PHONY: formal formal-ci formal-lint formal-sim
formal: $(FORMAL_PASSES) $(FORMAL_CHECKS) formal-lint

# Each solver process may use FORMAL_CPU seconds of CPU, and the whole proof
# FORMAL_LIMIT seconds of wall time. The CPU limit is the one that counts, so
# that a busy machine does not fail a proof. A solver stopped by it leaves an
# ERROR status, and a proof stopped by the wall limit leaves none, so both fail
# the loop below.
$(FORMAL_OUT)/%.pass: $(FORMAL_DIR)/%.sby $(FORMAL_DIR)/%_props.sv $(FORMAL_RTL) | $(FORMAL_AFTER)
	rm -rf $@ $(FORMAL_OUT)/$*_*
	mkdir -p $(FORMAL_OUT)
	start=$$(date +%s); \
	ulimit -t $(FORMAL_CPU); \
	$(call TIMED,formal $*) ( cd $(FORMAL_DIR) && TMPDIR=/tmp timeout $(FORMAL_LIMIT) \
	  $(SBY) -f -j $(SBY_JOBS) --prefix $(abspath $(FORMAL_OUT))/$* $*.sby \
	  > $(abspath $(FORMAL_OUT))/$*.log 2>&1 ); \
	status=$$?; \
	echo "formal $* exit $$status after $$(( $$(date +%s) - start )) s"; \
	test $$status -ne 124 || { echo "formal $*: over $(FORMAL_LIMIT) s"; exit 1; }
	ls $(FORMAL_OUT)/$*_*/status > /dev/null
	for status in $(FORMAL_OUT)/$*_*/status; do \
	  grep -q '^PASS' $$status || { echo "$$status: $$(cat $$status)"; exit 1; }; \
	done
	touch $@

# STRUCTURAL CHECKS
# A Yosys script in dv/formal passes when none of its select assertions fails.
$(FORMAL_OUT)/%.check: $(FORMAL_DIR)/%.ys $(FORMAL_RTL) | $(FORMAL_AFTER)
	rm -f $@
	mkdir -p $(FORMAL_OUT)
	$(call TIMED,check $*) ( cd $(FORMAL_DIR) && TMPDIR=/tmp timeout $(FORMAL_LIMIT) \
	  $(YOSYS) -q -l $(abspath $(FORMAL_OUT))/$*.log $*.ys )
	touch $@

# CI RUN
# Every proof and check under the limit and the twins linted against the core.
# The twins are simulated inside the unit testbench builds when
# FORMAL_TWINS_IN_UNITS is 1, and by formal-sim otherwise.
FORMAL_TWINS_IN_UNITS ?= 1
FORMAL_CI_SIM := $(if $(filter 1,$(FORMAL_TWINS_IN_UNITS)),,formal-sim)

formal-ci: $(FORMAL_PASSES) $(FORMAL_CHECKS) formal-lint $(FORMAL_CI_SIM)

# CONCURRENT TWINS
# The props files bind into the whole core, so every twin is elaborated against
# the real instances and parameters.
formal-lint: | $(FORMAL_AFTER)
	$(call TIMED,formal-lint) $(VERILATOR) --lint-only --timing --assert -Wno-lint -Wno-style \
	  -Irtl --top-module fl_tte -f rtl/fl_tte.f $(FORMAL_PROPS)

# The unit testbench builds carry every twin, so make test runs them at no
# extra build. Top-level and cluster builds stay without them. The files go
# after the file list, which is why they are added to RTL_F rather than to
# VSIM_FLAGS: they import the packages it compiles first.
UNIT_BINS ?=
ifeq ($(FORMAL_TWINS_IN_UNITS),1)
$(UNIT_BINS): RTL_F += $(FORMAL_PROPS)
$(UNIT_BINS): $(FORMAL_PROPS)
endif

# A separate build of the same, for running the twins alone.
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
