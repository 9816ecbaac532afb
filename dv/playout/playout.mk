# Play-out unit tests. Included from the top Makefile.

PLAYOUT_BUILD  := build/playout
PLAYOUT_RTL    := rtl/mfh_pkg.sv rtl/mfh_playout.sv
PLAYOUT_INC    := rtl/mfh_assert.svh
PLAYOUT_TB     := $(UNIT_RESULT_PKG) dv/playout/tb_playout.sv formal/playout/playout_checker.sv formal/playout/playout_bind.sv
PLAYOUT_SEED   ?= 1
PLAYOUT_VFLAGS := --assert -O2 -Wall -Wno-fatal --x-assign unique --x-initial unique -Irtl

.PHONY: test-playout

$(PLAYOUT_BUILD)/Vtb_playout: $(PLAYOUT_RTL) $(PLAYOUT_INC) $(PLAYOUT_TB) dv/playout/playout.mk
	+@$(call vl_build,$(@D),tb_playout,$(PLAYOUT_VFLAGS) -GSEED=$(PLAYOUT_SEED) $(PLAYOUT_RTL) \
	  $(PLAYOUT_TB),$(UNIT_OPT))

$(PLAYOUT_BUILD)/test.log: $(PLAYOUT_BUILD)/Vtb_playout FORCE
	@$(call bench_run,$< +verilator+seed+$(PLAYOUT_SEED) +verilator+rand+reset+2,$@,playout)

test-playout: $(PLAYOUT_BUILD)/test.log
	@$(call bench_total,$^)

TEST_TARGETS += test-playout
COVERAGE_LOGS += $(PLAYOUT_BUILD)/test.log
