# GATE-LEVEL SIMULATION (outside CI)
IVERILOG     ?= iverilog
VVP          ?= vvp
GLS_NETLIST  ?= $(abspath $(or $(BUILD),build))/synth/results/asap7/foula_tte/base/1_2_yosys.v
GLS_DIR      := $(abspath $(or $(BUILD),build))/gls
GLS_TEST     ?= tt_basic

# Long enough to pass the 4,096-cycle RAM sweep and INIT_DONE
GLS_X_CYCLES ?= 6000

# Every netlist step runs under this virtual memory limit, so a step that outgrows its share
# of a shared machine fails instead of pushing other jobs out.
GLS_MEM_KB   ?= 9500000
GLS_LIMIT     = ulimit -v $(GLS_MEM_KB) &&

# Cell functions come from the slow-corner RVT liberty files, the set the netlist was mapped
# to. They are only read by the netlist rewrite, which folds every cell into an assignment.
GLS_LIB_DIR   = $(or $(FLOW_HOME),/opt/orfs/flow)/platforms/asap7/lib/NLDM
GLS_CELL_LIBS = $(addprefix $(GLS_LIB_DIR)/asap7sc7p5t_, SIMPLE_RVT_SS_nldm_211120.lib.gz \
                  AO_RVT_SS_nldm_211120.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
                  INVBUF_RVT_SS_nldm_220122.lib.gz SEQ_RVT_SS_nldm_220123.lib)
GLS_REWRITE   = $(PYTHON) dv/gls/fl_gls_netlist.py --cells $(GLS_DIR)/cells.v --netlist $(GLS_NETLIST)

# Same pass and fail marks as dv/run_tests.py
GLS_VERDICT   = grep -q '^TEST PASS' $(1) && ! grep -qE '%Error|%Fatal|Assertion failed|TEST FAIL' $(1)

.PHONY: gls gls-rams gls-x gls-test gls-netlist

# One step at a time, because the netlist runs need most of the memory of a shared machine
gls:
	$(MAKE) --no-print-directory gls-rams
	$(MAKE) --no-print-directory gls-x
	$(MAKE) --no-print-directory gls-test

gls-netlist:
	@test -s $(GLS_NETLIST) || { echo "FAIL gls: no netlist at $(GLS_NETLIST), run make synth"; exit 1; }
	@grep -q '^module fl_tte(' $(GLS_NETLIST) || { echo "FAIL gls: no fl_tte module in $(GLS_NETLIST)"; exit 1; }

$(GLS_DIR)/cells.v: $(GLS_CELL_LIBS)
	mkdir -p $(@D)
	TMPDIR=/tmp $(YOSYS) -q -l $(GLS_DIR)/cells.log -p "read_liberty -ignore_miss_func \
	  -ignore_miss_dir $(GLS_CELL_LIBS); opt_clean; write_verilog -noattr $@.tmp"
	mv $@.tmp $@

# NETLIST REWRITE
# Each module of the netlist goes to a file of its own, found through -y, with its cells as
# assignments and its flops in one always block, so the clock has one waiter per module
# rather than one per flop. Verilator gets the flops packed into 1,024-bit registers. Icarus
# gets one-bit registers, because it wakes every reader of a vector when any bit changes.
# A cell without a plain function fails the rewrite.
$(GLS_DIR)/test/netlist/rewrite.log $(GLS_DIR)/x/netlist/rewrite.log: \
  $(GLS_DIR)/%/netlist/rewrite.log: $(GLS_NETLIST) $(GLS_DIR)/cells.v dv/gls/fl_gls_netlist.py
	mkdir -p $(@D)
	$(GLS_REWRITE) --out $(@D) --flop-width $(if $(filter test,$*),1024,1) > $@.tmp
	mv $@.tmp $@

# RAM MODELS
# The wrappers in rtl/common drive the macro models against a reference of their own contract.
$(GLS_DIR)/rams/Vtb_gls_rams: dv/gls/fl_gls_macros.v dv/gls/tb_gls_rams.sv rtl/common/fl_ram_sp.sv \
                              rtl/common/fl_ram_1r1w.sv
	mkdir -p $(@D)
	$(VERILATOR) --cc --exe --main --timing -Wno-fatal -Wno-lint -Wno-style -DFL_ASAP7_MACROS \
	  --Mdir $(@D) --top-module tb_gls_rams -o Vtb_gls_rams $^
	$(VSIM_CXX)

gls-rams: $(GLS_DIR)/rams/Vtb_gls_rams
	$< +seed=$(SEED) 2>&1 | tee $(GLS_DIR)/rams/gls_rams.log
	@$(call GLS_VERDICT,$(GLS_DIR)/rams/gls_rams.log) || { echo "FAIL gls-rams"; exit 1; }

# RESET FROM X
# Icarus keeps every net and register at X until it is driven, so the run starts from X.
# On the 944,861-cell netlist the compile peaked at 5.3 GB and took 15 minutes (358 CPU-s),
# where the cells as modules had needed 10.7 GB. The 6,000 checked cycles ran in 9 minutes
# (358 CPU-s, 1.4 GB).
gls-x: gls-netlist $(GLS_DIR)/x/netlist/rewrite.log
	$(GLS_LIMIT) /usr/bin/time -f "gls-x compile: %U s user, %e s wall, %M kB" \
	  $(IVERILOG) -g2012 -o $(GLS_DIR)/x/tb_gls_x.vvp -s tb_gls_x -y $(GLS_DIR)/x/netlist \
	  dv/gls/fl_gls_macros.v dv/gls/tb_gls_x.sv
	$(GLS_LIMIT) /usr/bin/time -f "gls-x run: %U s user, %e s wall, %M kB" \
	  $(VVP) -n $(GLS_DIR)/x/tb_gls_x.vvp +check_cycles=$(GLS_X_CYCLES) 2>&1 | tee $(GLS_DIR)/x/gls_x.log
	@$(call GLS_VERDICT,$(GLS_DIR)/x/gls_x.log) || { echo "FAIL gls-x"; exit 1; }

# ONE TOP-LEVEL TEST
# The top-level testbench runs unchanged with the netlist in place of the RTL of fl_tte. The
# backdoor is left out because it writes RTL registers the netlist does not have, and a test
# that needs it fails. The netlist folder comes first on the search path, ahead of rtl.
# Verilator writes about 380 MB of C++ for the netlist, and every file includes an 11 MB
# class header, so the files are made eight times larger than usual and built at -O0.
# On the previous landing's netlist (935,108 cells) with the machine at a load of about 20:
# Verilator 7.1 GB peak and 15 minutes (554 CPU-s), C++ 27 minutes with two jobs (882 CPU-s,
# under 1 GB a job), and tt_basic passed in 33 minutes (1,236 CPU-s for 225 us, 66 MB).
GLS_TB_SV = $(filter-out dv/tb/fl_tb_backdoor.sv,$(TOP_SV))

$(GLS_DIR)/test/Vtb_top: VSIM_OPT_FAST = -O0
$(GLS_DIR)/test/Vtb_top: $(GLS_DIR)/test/netlist/rewrite.log dv/gls/fl_gls_macros.v $(GLS_TB_SV) \
                         rtl/fl_pkg.sv $(MODEL_C) $(wildcard dv/model/*.h dv/tb/*.c)
	$(GLS_LIMIT) /usr/bin/time -f "gls-test verilate: %U s user, %e s wall, %M kB" \
	  $(VERILATOR) -y $(GLS_DIR)/test/netlist $(VSIM_BASE) --output-split 160000 --Mdir $(@D) \
	  --top-module tb_top -o Vtb_top rtl/fl_pkg.sv dv/gls/fl_gls_macros.v $(GLS_TB_SV) \
	  $(MODEL_C) $(wildcard dv/tb/*.c)
	$(GLS_LIMIT) /usr/bin/time -f "gls-test compile: %U s user, %e s wall, %M kB" $(VSIM_CXX)

gls-test: gls-netlist $(GLS_DIR)/test/Vtb_top
	$(GLS_LIMIT) /usr/bin/time -f "gls-test run: %U s user, %e s wall, %M kB" \
	  $(GLS_DIR)/test/Vtb_top +test=$(GLS_TEST) +seed=$(SEED) +verilator+seed+$(SEED) \
	  +verilator+rand+reset+2 2>&1 | tee $(GLS_DIR)/test/$(GLS_TEST).log
	@$(call GLS_VERDICT,$(GLS_DIR)/test/$(GLS_TEST).log) || { echo "FAIL gls-test $(GLS_TEST)"; exit 1; }
