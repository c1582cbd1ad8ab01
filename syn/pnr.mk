# LAYOUT PER UNIT
FLOW_HOME  ?= /opt/orfs/flow
PYTHON     ?= python3
PNR_WORK   ?= $(abspath $(or $(BUILD),build))/pnr
PNR_CORES  ?= 2
PNR_SOURCE ?= $(CURDIR)
PNR_UNITS  := clock forward ingress regs protocol bufmgr compress egress

# Reset is buffered by placement, so its paths are timed in every layout run.
PNR_TERM := $(if $(filter-out dumb,$(TERM)),$(TERM),xterm)
ORFS_PNR  = TMPDIR=/tmp TERM=$(PNR_TERM) FL_TIME_RESET=1 $(MAKE) --no-print-directory \
            -C $(PNR_WORK) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
            WORK_HOME=$(PNR_WORK) NUM_CORES=$(PNR_CORES) SOURCE_DIR=$(PNR_SOURCE)

.PHONY: pnr pnr-check $(addprefix pnr-,$(PNR_UNITS))

pnr: $(addprefix pnr-,$(or $(filter-out tte,$(UNIT)),$(PNR_UNITS)))

# Each unit starts from a clean run because the flow does not track the config or the SDC.
$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	mkdir -p $(PNR_WORK)
	$(ORFS_PNR) UNIT=$* clean_all
	$(ORFS_PNR) UNIT=$* finish
	$(PYTHON) syn/check_pnr.py $(PNR_WORK) $*

pnr-check:
	$(PYTHON) syn/check_pnr.py $(PNR_WORK) $(or $(filter-out tte,$(UNIT)),$(PNR_UNITS))
