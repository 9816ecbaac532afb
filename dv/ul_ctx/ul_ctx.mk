# UL context and combiner intake unit tests. Included from the top Makefile.

UL_CTX_BUILD  := build/ul_ctx
UL_CTX_SEED   ?= 1
UL_CTX_RTL    := rtl/mfh_pkg.sv rtl/mfh_sram_sp.sv rtl/mfh_rotator.sv rtl/mfh_ctb_addr.sv \
                 rtl/mfh_ctb_ring.sv rtl/mfh_ctb_rdbuf.sv rtl/mfh_ctb.sv rtl/mfh_ul_intake.sv \
                 rtl/mfh_ul_ctx.sv
UL_CTX_TB     := $(UNIT_RESULT_PKG) dv/ul_ctx/tb_ul_ctx.sv
UL_CTX_DEPS   := $(UL_CTX_RTL) $(UL_CTX_TB) dv/ul_ctx/tests_ul_ctx.svh rtl/mfh_assert.svh \
                 dv/ul_ctx/ul_ctx.mk
UL_CTX_VFLAGS := --assert --timescale 1ns/1ps -O2 -Wno-fatal --x-assign unique --x-initial unique \
                 -Irtl -Idv/ul_ctx

.PHONY: test-ul-ctx

$(UL_CTX_BUILD)/Vtb_ul_ctx: $(UL_CTX_DEPS)
	+@$(call vl_build,$(@D),tb_ul_ctx,$(UL_CTX_VFLAGS) -GSEED=$(UL_CTX_SEED) $(UL_CTX_RTL) \
	  $(UL_CTX_TB),$(UNIT_OPT))

# Registers start from random values
$(UL_CTX_BUILD)/test.log: $(UL_CTX_BUILD)/Vtb_ul_ctx FORCE
	@$(call bench_run,$< +verilator+seed+$(UL_CTX_SEED) +verilator+rand+reset+2,$@,ul_ctx)

test-ul-ctx: $(UL_CTX_BUILD)/test.log
	@$(call bench_total,$^)

TEST_TARGETS += test-ul-ctx
COVERAGE_LOGS += $(UL_CTX_BUILD)/test.log
