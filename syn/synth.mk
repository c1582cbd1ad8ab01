# SYNTHESIS AND TIMING
FLOW_HOME   ?= /opt/orfs/flow
PYTHON      ?= python3
SYNTH_WORK  ?= $(abspath $(or $(BUILD),build))/synth
SYNTH_CORES ?= 4

# Yosys abc hangs with a long TMPDIR or an unset or dumb TERM.
SYNTH_TERM := $(if $(filter-out dumb,$(TERM)),$(TERM),xterm)
ORFS_SYNTH  = TMPDIR=/tmp TERM=$(SYNTH_TERM) $(MAKE) --no-print-directory -C $(SYNTH_WORK) \
              -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
              WORK_HOME=$(SYNTH_WORK) NUM_CORES=$(SYNTH_CORES)

.PHONY: synth synth-unit

# The flow does not track syn/config.mk or the SDC, so every run starts from a clean synthesis.
synth:
	mkdir -p $(SYNTH_WORK)
	$(ORFS_SYNTH) UNIT=tte clean_synth
	$(ORFS_SYNTH) UNIT=tte synth-report
	$(PYTHON) syn/report_synth.py $(SYNTH_WORK)

synth-unit:
	@test -n "$(UNIT)" || { echo "usage: make synth-unit UNIT=<name>"; exit 1; }
	mkdir -p $(SYNTH_WORK)
	$(ORFS_SYNTH) UNIT=$(UNIT) clean_synth
	$(ORFS_SYNTH) UNIT=$(UNIT) synth-report
	$(PYTHON) syn/report_synth.py $(SYNTH_WORK)
