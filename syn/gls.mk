# GATE-LEVEL SIMULATION (outside CI)
IVERILOG     ?= iverilog
VVP          ?= vvp
GLS_NETLIST  ?= $(abspath $(or $(BUILD),build))/synth/results/asap7/foula_tte/base/1_2_yosys.v
GLS_DIR      := $(abspath $(or $(BUILD),build))/gls
GLS_TEST     ?= tt_basic

# Long enough to pass the 4,096-cycle RAM sweep and INIT_DONE
GLS_X_CYCLES ?= 6000

# Functional cell models come from the slow-corner RVT liberty files, the set the netlist
# was mapped to, and are written into the build folder. The Icarus set has its flops mapped
# to fl_gls_dff.
GLS_LIB_DIR   = $(or $(FLOW_HOME),/opt/orfs/flow)/platforms/asap7/lib/NLDM
GLS_CELL_LIBS = $(addprefix $(GLS_LIB_DIR)/asap7sc7p5t_, SIMPLE_RVT_SS_nldm_211120.lib.gz \
                  AO_RVT_SS_nldm_211120.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
                  INVBUF_RVT_SS_nldm_220122.lib.gz SEQ_RVT_SS_nldm_220123.lib)
GLS_MODELS    = $(GLS_DIR)/cells.v dv/gls/fl_gls_macros.v
GLS_X_MODELS  = $(GLS_DIR)/cells_icarus.v dv/gls/fl_gls_dff.v dv/gls/fl_gls_macros.v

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

$(GLS_DIR)/cells.v: $(GLS_CELL_LIBS) dv/gls/fl_gls_dff_map.v
	mkdir -p $(@D)
	TMPDIR=/tmp $(YOSYS) -q -l $(GLS_DIR)/cells.log -p "read_liberty -ignore_miss_func \
	  -ignore_miss_dir $(GLS_CELL_LIBS); opt_clean; write_verilog -noattr $@.tmp; \
	  techmap -map dv/gls/fl_gls_dff_map.v; opt_clean; write_verilog -noattr $(GLS_DIR)/cells_icarus.v"
	mv $@.tmp $@

$(GLS_DIR)/cells_icarus.v: $(GLS_DIR)/cells.v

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
gls-x: gls-netlist $(GLS_X_MODELS)
	mkdir -p $(GLS_DIR)/x
	/usr/bin/time -f "gls-x compile: %U s user, %e s wall, %M kB" \
	  $(IVERILOG) -g2012 -o $(GLS_DIR)/x/tb_gls_x.vvp -s tb_gls_x \
	  $(GLS_X_MODELS) $(GLS_NETLIST) dv/gls/tb_gls_x.sv
	/usr/bin/time -f "gls-x run: %U s user, %e s wall, %M kB" \
	  $(VVP) -n $(GLS_DIR)/x/tb_gls_x.vvp +check_cycles=$(GLS_X_CYCLES) 2>&1 | tee $(GLS_DIR)/x/gls_x.log
	@$(call GLS_VERDICT,$(GLS_DIR)/x/gls_x.log) || { echo "FAIL gls-x"; exit 1; }

# ONE TOP-LEVEL TEST
# The top-level testbench runs unchanged with the netlist in place of the RTL of fl_tte.
# Verilator takes time that grows with the square of the cell instances per module to inline
# them (over three minutes for the 71,000 cells of the compression sorter alone), so Yosys
# flattens the cell models into each module first. The module hierarchy and macros stay.
# Yosys needs about 12 GB here and Verilator more than 20 GB, so run it on a machine of its own.
$(GLS_DIR)/test/netlist.v: $(GLS_NETLIST) $(GLS_DIR)/cells.v dv/gls/fl_gls_macros.v
	mkdir -p $(@D)
	/usr/bin/time -f "gls-test flatten: %U s user, %e s wall, %M kB" \
	  env TMPDIR=/tmp $(YOSYS) -q -l $(@D)/flatten.log -p "read_verilog -sv -lib dv/gls/fl_gls_macros.v; \
	  read_verilog $(GLS_DIR)/cells.v; proc; read_verilog $(GLS_NETLIST); hierarchy -top fl_tte; \
	  flatten; opt_clean; write_verilog -noattr $@.tmp"
	mv $@.tmp $@

$(GLS_DIR)/test/Vtb_top: $(GLS_DIR)/test/netlist.v dv/gls/fl_gls_macros.v $(TOP_SV) dv/tb/tb_top.f \
                         $(MODEL_C) $(wildcard dv/model/*.h dv/tb/*.c)
	mkdir -p $(@D)
	/usr/bin/time -f "gls-test verilate: %U s user, %e s wall, %M kB" \
	  $(VERILATOR) $(VSIM_BASE) --Mdir $(@D) --top-module tb_top -o Vtb_top \
	  rtl/fl_pkg.sv dv/gls/fl_gls_macros.v $(GLS_DIR)/test/netlist.v -f dv/tb/tb_top.f \
	  $(MODEL_C) $(wildcard dv/tb/*.c)
	/usr/bin/time -f "gls-test compile: %U s user, %e s wall, %M kB" $(VSIM_CXX)

gls-test: gls-netlist $(GLS_DIR)/test/Vtb_top
	/usr/bin/time -f "gls-test run: %U s user, %e s wall, %M kB" \
	  $(GLS_DIR)/test/Vtb_top +test=$(GLS_TEST) +seed=$(SEED) +verilator+seed+$(SEED) \
	  +verilator+rand+reset+2 2>&1 | tee $(GLS_DIR)/test/$(GLS_TEST).log
	@$(call GLS_VERDICT,$(GLS_DIR)/test/$(GLS_TEST).log) || { echo "FAIL gls-test $(GLS_TEST)"; exit 1; }
