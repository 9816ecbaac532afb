# Egress framer unit tests. Included from the top Makefile.

EGRESS_BUILD  := build/egress
EGRESS_RTL    := rtl/mfh_pkg.sv rtl/mfh_egress.sv
EGRESS_INC    := rtl/mfh_assert.svh
EGRESS_TB     := $(UNIT_RESULT_PKG) dv/egress/tb_egress.sv
EGRESS_SEED   ?= 1
EGRESS_VFLAGS := --assert -O2 -Wall -Wno-fatal --x-assign unique --x-initial unique -Irtl

.PHONY: test-egress

$(EGRESS_BUILD)/sim/Vtb_egress: $(EGRESS_RTL) $(EGRESS_INC) $(EGRESS_TB) dv/egress/egress.mk
	+@$(call vl_build,$(@D),tb_egress,$(EGRESS_VFLAGS) -GSEED=$(EGRESS_SEED) $(EGRESS_RTL) \
	  $(EGRESS_TB),$(UNIT_OPT))

$(EGRESS_BUILD)/test.log: $(EGRESS_BUILD)/sim/Vtb_egress FORCE
	@$(call bench_run,$< +verilator+seed+$(EGRESS_SEED) +verilator+rand+reset+2,$@,egress)

test-egress: $(EGRESS_BUILD)/test.log
	@$(call bench_total,$^)

TEST_TARGETS += test-egress
COVERAGE_LOGS += $(EGRESS_BUILD)/test.log
