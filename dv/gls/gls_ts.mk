# GATE-LEVEL RUN OF THE TIME-SYNC CORE
# make gls-ts runs its gate-level testbench in Icarus on the netlist of make
# synth-ts, with the ASAP7 cell models of dv/gls/gls.mk. The core has no
# macros. make gls-ts-rtl runs the same testbench on the RTL in Verilator.
# Neither is in CI.
GLS_TS_BUILD   := $(GLS_BUILD)/ts
GLS_TS_TB      := $(GLS_DIR)/mfh_gls_ts_tb.sv
GLS_TS_TEST    := gls_ts_one_exchange

# TS_SYN_WORK comes from syn/syn.mk, so the path is only expanded in recipes.
GLS_TS_NETLIST  = $(TS_SYN_WORK)/results/asap7/mfh_ts_top/base/1_2_yosys.v

gls_ts_result = grep -E '^(PASS|FAIL) ' $(1) || echo "FAIL $(GLS_TS_TEST) ended without its result line, see $(1)"; \
                grep -q '^PASS $(GLS_TS_TEST)' $(1)

.PHONY: gls-ts gls-ts-rtl

gls-ts:
	@mkdir -p $(GLS_TS_BUILD)
	@for file in $(GLS_TS_NETLIST) $(GLS_TS_TB) $(GLS_CELL_DIR)/empty.v; do \
	  [ -f $$file ] || { echo "FAIL $(GLS_TS_TEST) missing $$file (run make synth-ts for the netlist)"; exit 1; }; \
	done
	@stale=$$(find rtl -newer $(GLS_TS_NETLIST) -name '*.sv*' | head -3 | tr '\n' ' '); [ -z "$$stale" ] || \
	  { echo "FAIL $(GLS_TS_TEST) netlist older than $$stale (run make synth-ts again)"; exit 1; }
	@[ $(words $(GLS_CELLS)) -eq 6 ] || { echo "FAIL $(GLS_TS_TEST) expected five RVT cell models and empty.v in $(GLS_CELL_DIR)"; exit 1; }
	@start=$$(date +%s); \
	iverilog -g2012 -DGLS -I $(GLS_DIR) -s mfh_gls_ts_tb -o $(GLS_TS_BUILD)/gls.vvp $(GLS_TS_TB) \
	  $(GLS_TS_NETLIST) $(GLS_CELLS) > $(GLS_TS_BUILD)/build.log 2>&1 || \
	  { grep -v sorry $(GLS_TS_BUILD)/build.log | tail -20; echo "FAIL $(GLS_TS_TEST) does not build, see $(GLS_TS_BUILD)/build.log"; exit 1; }; \
	echo "gls-ts: netlist built in $$(( $$(date +%s) - start )) s"; \
	vvp -n $(GLS_TS_BUILD)/gls.vvp > $(GLS_TS_BUILD)/gls.log 2>&1; \
	echo "gls-ts: run took $$(( $$(date +%s) - start )) s in all, log $(GLS_TS_BUILD)/gls.log"; \
	$(call gls_ts_result,$(GLS_TS_BUILD)/gls.log)

GLS_TS_RTL_BUILD := $(GLS_TS_BUILD)/rtl
GLS_TS_RTL_BIN   := $(GLS_TS_RTL_BUILD)/Vmfh_gls_ts_tb

$(GLS_TS_RTL_BIN): COVERAGE_VFLAGS :=
$(GLS_TS_RTL_BIN): $(shell cat $(TS_F)) $(GLS_TS_TB) $(GLS_DIR)/gls_apb_master.svh $(GLS_DIR)/gls_ts.mk
	+@$(call vl_build,$(GLS_TS_RTL_BUILD),mfh_gls_ts_tb,--assert -O2 -Wno-fatal -Wno-lint -Wno-style \
	  $(INC) +incdir+$(GLS_DIR) $(TS_RTL_SRCS) $(GLS_TS_TB))

gls-ts-rtl: $(GLS_TS_RTL_BIN)
	@$(GLS_TS_RTL_BIN) > $(GLS_TS_RTL_BUILD)/gls.log 2>&1; $(call gls_ts_result,$(GLS_TS_RTL_BUILD)/gls.log)
