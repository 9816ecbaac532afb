# Timebase and register unit tests. Included from the top Makefile.

TIMEBASE_BUILD  := build/timebase
TIMEBASE_RTL    := rtl/mfh_pkg.sv rtl/mfh_tb_div.sv rtl/mfh_tb_track.sv rtl/mfh_tb_gen.sv \
                   rtl/mfh_timebase.sv
REGS_RTL        := rtl/mfh_pkg.sv rtl/mfh_cfg_check.sv rtl/mfh_counters.sv rtl/mfh_regs.sv
TIMEBASE_VFLAGS := --assert -O2 --timescale 1ns/1ps -Wno-fatal --x-assign unique --x-initial unique -Wno-lint -Wno-style -Irtl
REGS_VFLAGS     := $(TIMEBASE_VFLAGS)

.PHONY: test-timebase

$(TIMEBASE_BUILD)/timebase/Vtb_timebase: $(TIMEBASE_RTL) $(UNIT_RESULT_PKG) dv/timebase/tb_timebase.sv \
                                         dv/timebase/tests_timebase.svh rtl/mfh_assert.svh \
                                         dv/timebase/timebase.mk
	+@$(call vl_build,$(@D),tb_timebase,$(TIMEBASE_VFLAGS) -Idv/timebase $(TIMEBASE_RTL) \
	  $(UNIT_RESULT_PKG) dv/timebase/tb_timebase.sv,$(UNIT_OPT))

$(TIMEBASE_BUILD)/regs/Vtb_regs: $(REGS_RTL) $(UNIT_RESULT_PKG) dv/regs/tb_regs.sv dv/regs/tests_regs.svh \
                                 dv/regs/check_model.svh rtl/mfh_assert.svh \
                                 dv/timebase/timebase.mk
	+@$(call vl_build,$(@D),tb_regs,$(REGS_VFLAGS) -Idv/regs $(REGS_RTL) $(UNIT_RESULT_PKG) \
	  dv/regs/tb_regs.sv,$(UNIT_OPT))

# The register bench again at the layout build's carrier, which bounds the check
$(TIMEBASE_BUILD)/regs64/Vtb_regs: $(REGS_RTL) $(UNIT_RESULT_PKG) dv/regs/tb_regs.sv \
                                   dv/regs/tests_regs.svh dv/regs/check_model.svh \
                                   rtl/mfh_assert.svh dv/timebase/timebase.mk
	+@$(call vl_build,$(@D),tb_regs,$(REGS_VFLAGS) -GMAX_PRB_P=64 -Idv/regs $(REGS_RTL) \
	  $(UNIT_RESULT_PKG) dv/regs/tb_regs.sv,$(UNIT_OPT))

# The benches run side by side, and each runs when another fails
$(TIMEBASE_BUILD)/timebase.log: $(TIMEBASE_BUILD)/timebase/Vtb_timebase FORCE
	@$(call bench_run,$< +verilator+seed+1 +verilator+rand+reset+2,$@,timebase)

$(TIMEBASE_BUILD)/regs.log: $(TIMEBASE_BUILD)/regs/Vtb_regs FORCE
	@$(call bench_run,$< +verilator+seed+1 +verilator+rand+reset+2,$@,regs)

$(TIMEBASE_BUILD)/regs64.log: $(TIMEBASE_BUILD)/regs64/Vtb_regs FORCE
	@$(call bench_run,$< +verilator+seed+1 +verilator+rand+reset+2,$@,regs64)

test-timebase: $(TIMEBASE_BUILD)/timebase.log $(TIMEBASE_BUILD)/regs.log $(TIMEBASE_BUILD)/regs64.log
	@$(call bench_total,$^)

TEST_TARGETS += test-timebase
COVERAGE_LOGS += $(TIMEBASE_BUILD)/timebase.log $(TIMEBASE_BUILD)/regs.log $(TIMEBASE_BUILD)/regs64.log
