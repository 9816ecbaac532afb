# PHC and time-sync register unit tests. Included from the top Makefile.

TS_PHC_BUILD  := build/ts_phc
TS_PHC_RTL    := rtl/mfh_ts_pkg.sv rtl/mfh_ts_phc.sv
TS_REGS_RTL   := rtl/mfh_pkg.sv rtl/mfh_ts_pkg.sv rtl/mfh_counters.sv rtl/mfh_ts_regs.sv
TS_PHC_SEED   ?= 1
TS_PHC_VFLAGS := --assert -O2 -Wall -Wno-fatal --x-assign unique --x-initial unique -Irtl

.PHONY: test-ts-phc

$(TS_PHC_BUILD)/phc/Vtb_ts_phc: $(TS_PHC_RTL) rtl/mfh_assert.svh $(UNIT_RESULT_PKG) \
                                dv/ts_phc/tb_ts_phc.sv dv/ts_phc/ts_phc.mk
	+@$(call vl_build,$(@D),tb_ts_phc,$(TS_PHC_VFLAGS) -GSEED=$(TS_PHC_SEED) $(TS_PHC_RTL) \
	  $(UNIT_RESULT_PKG) dv/ts_phc/tb_ts_phc.sv,$(UNIT_OPT))

$(TS_PHC_BUILD)/regs/Vtb_ts_regs: $(TS_REGS_RTL) rtl/mfh_assert.svh $(UNIT_RESULT_PKG) \
                                  dv/ts_phc/tb_ts_regs.sv dv/ts_phc/ts_phc.mk
	+@$(call vl_build,$(@D),tb_ts_regs,$(TS_PHC_VFLAGS) -GSEED=$(TS_PHC_SEED) $(TS_REGS_RTL) \
	  $(UNIT_RESULT_PKG) dv/ts_phc/tb_ts_regs.sv,$(UNIT_OPT))

# Both benches run side by side, and each runs when the other fails
$(TS_PHC_BUILD)/phc.log: $(TS_PHC_BUILD)/phc/Vtb_ts_phc FORCE
	@$(call bench_run,$< +verilator+seed+$(TS_PHC_SEED) +verilator+rand+reset+2,$@,ts_phc)

$(TS_PHC_BUILD)/regs.log: $(TS_PHC_BUILD)/regs/Vtb_ts_regs FORCE
	@$(call bench_run,$< +verilator+seed+$(TS_PHC_SEED) +verilator+rand+reset+2,$@,ts_regs)

test-ts-phc: $(TS_PHC_BUILD)/phc.log $(TS_PHC_BUILD)/regs.log
	@$(call bench_total,$^)

TEST_TARGETS += test-ts-phc
COVERAGE_LOGS += $(TS_PHC_BUILD)/phc.log $(TS_PHC_BUILD)/regs.log
