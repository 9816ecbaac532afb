# GATE-LEVEL RUN
# make gls runs the gate-level testbench in Icarus on the netlist of make
# synth-units (64 PRBs), with the ASAP7 cell models and our own RAM models.
# make gls-rtl runs the same testbench on the RTL in Verilator. Neither is in CI.
GLS_DIR      := dv/gls
GLS_BUILD    := $(BUILD)/gls
GLS_TB       := $(GLS_DIR)/mfh_gls_tb.sv
GLS_MODELS   := $(GLS_DIR)/fakeram_models.v
GLS_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS    := $(sort $(wildcard $(GLS_CELL_DIR)/*RVT*.v)) $(wildcard $(GLS_CELL_DIR)/empty.v)
GLS_TEST     := gls_one_symbol

# The netlist that the flow reads into 1_synth.odb. UNITS_WORK comes from syn/syn.mk,
# so the path is only expanded in recipes.
GLS_NETLIST   = $(UNITS_WORK)/results/asap7/$(SYN_TOP)/base/1_2_yosys.v

# $(call gls_result,log) prints the result line and fails without a PASS line.
gls_result = grep -E '^(PASS|FAIL) ' $(1) || echo "FAIL $(GLS_TEST) ended without its result line, see $(1)"; \
             grep -q '^PASS $(GLS_TEST)' $(1)

.PHONY: gls gls-rtl

gls:
	@mkdir -p $(GLS_BUILD)
	@for file in $(GLS_NETLIST) $(GLS_MODELS) $(GLS_TB) $(GLS_CELL_DIR)/empty.v; do \
	  [ -f $$file ] || { echo "FAIL $(GLS_TEST) missing $$file (run make synth-units for the netlist)"; exit 1; }; \
	done
	@stale=$$(find rtl -newer $(GLS_NETLIST) -name '*.sv*' | head -3 | tr '\n' ' '); [ -z "$$stale" ] || \
	  { echo "FAIL $(GLS_TEST) netlist older than $$stale (run make synth-units again)"; exit 1; }
	@[ $(words $(GLS_CELLS)) -eq 6 ] || { echo "FAIL $(GLS_TEST) expected five RVT cell models and empty.v in $(GLS_CELL_DIR)"; exit 1; }
	@start=$$(date +%s); \
	iverilog -g2012 -DGLS -I $(GLS_DIR) -s mfh_gls_tb -o $(GLS_BUILD)/gls.vvp $(GLS_TB) $(GLS_MODELS) \
	  $(GLS_NETLIST) $(GLS_CELLS) > $(GLS_BUILD)/build.log 2>&1 || \
	  { grep -v sorry $(GLS_BUILD)/build.log | tail -20; echo "FAIL $(GLS_TEST) does not build, see $(GLS_BUILD)/build.log"; exit 1; }; \
	echo "gls: netlist built in $$(( $$(date +%s) - start )) s"; \
	vvp -n $(GLS_BUILD)/gls.vvp > $(GLS_BUILD)/gls.log 2>&1; \
	echo "gls: run took $$(( $$(date +%s) - start )) s in all, log $(GLS_BUILD)/gls.log"; \
	$(call gls_result,$(GLS_BUILD)/gls.log)

GLS_RTL_BUILD := $(GLS_BUILD)/rtl
GLS_RTL_BIN   := $(GLS_RTL_BUILD)/Vmfh_gls_tb

$(GLS_RTL_BIN): COVERAGE_VFLAGS :=
$(GLS_RTL_BIN): $(shell cat $(RTL_F)) $(GLS_TB) $(GLS_DIR)/gls_apb_master.svh $(GLS_DIR)/gls.mk
	+@$(call vl_build,$(GLS_RTL_BUILD),mfh_gls_tb,--assert -O2 -Wno-fatal -Wno-lint -Wno-style \
	  $(INC) +incdir+$(GLS_DIR) $(RTL_SRCS) $(GLS_TB))

gls-rtl: $(GLS_RTL_BIN)
	@$(GLS_RTL_BIN) > $(GLS_RTL_BUILD)/gls.log 2>&1; $(call gls_result,$(GLS_RTL_BUILD)/gls.log)
