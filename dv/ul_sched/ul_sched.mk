# UL scheduler and pacer unit tests. Included from the top Makefile.

UL_SCHED_BUILD  := build/ul_sched
UL_SCHED_RTL    := rtl/mfh_pkg.sv rtl/mfh_ul_sort.sv rtl/mfh_ul_edf.sv rtl/mfh_ul_sched.sv \
                   rtl/mfh_pacer.sv
UL_SCHED_INC    := rtl/mfh_assert.svh
UL_SCHED_TB     := $(UNIT_RESULT_PKG) dv/ul_sched/tb_ul_sched.sv
UL_SCHED_TESTS  := dv/ul_sched/tests_ul_sched.svh
UL_SCHED_SEED   ?= 1
UL_SCHED_VFLAGS := --assert -O2 -Wall -Wno-fatal --x-assign unique --x-initial unique -Irtl -Idv/ul_sched

.PHONY: test-ul-sched

$(UL_SCHED_BUILD)/Vtb_ul_sched: $(UL_SCHED_RTL) $(UL_SCHED_INC) $(UL_SCHED_TB) $(UL_SCHED_TESTS) \
                                dv/ul_sched/ul_sched.mk
	+@$(call vl_build,$(@D),tb_ul_sched,$(UL_SCHED_VFLAGS) -GSEED=$(UL_SCHED_SEED) \
	  $(UL_SCHED_RTL) $(UL_SCHED_TB),$(UNIT_OPT))

$(UL_SCHED_BUILD)/test.log: $(UL_SCHED_BUILD)/Vtb_ul_sched FORCE
	@$(call bench_run,$< +verilator+seed+$(UL_SCHED_SEED) +verilator+rand+reset+2,$@,ul_sched)

test-ul-sched: $(UL_SCHED_BUILD)/test.log
	@$(call bench_total,$^)

TEST_TARGETS += test-ul-sched
COVERAGE_LOGS += $(UL_SCHED_BUILD)/test.log
