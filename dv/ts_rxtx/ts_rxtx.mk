# Time-sync RX tap and TX merge unit tests. Included from the top Makefile.

TS_RXTX_BUILD  := build/ts_rxtx
TS_RXTX_RTL    := rtl/mfh_ts_pkg.sv rtl/mfh_ts_interp.sv rtl/mfh_ts_rx.sv rtl/mfh_ts_tx.sv
TS_RXTX_INC    := rtl/mfh_assert.svh
TS_RXTX_TB     := $(UNIT_RESULT_PKG) formal/ts_tx/ts_tx_order_check.sv dv/ts_rxtx/tb_ts_rxtx.sv
TS_RXTX_DEPS   := $(TS_RXTX_RTL) $(TS_RXTX_INC) $(TS_RXTX_TB) dv/ts_rxtx/tests_ts_rxtx.svh \
                  dv/ts_rxtx/ts_rxtx.mk
TS_RXTX_SEED   ?= 1
TS_RXTX_VFLAGS := --assert -O2 -Wall -Wno-fatal --x-assign unique --x-initial unique -Irtl \
                  -Idv/ts_rxtx

.PHONY: test-ts-rxtx

$(TS_RXTX_BUILD)/sim/Vtb_ts_rxtx: $(TS_RXTX_DEPS)
	+@$(call vl_build,$(@D),tb_ts_rxtx,$(TS_RXTX_VFLAGS) -GSEED=$(TS_RXTX_SEED) $(TS_RXTX_RTL) \
	  $(TS_RXTX_TB),$(UNIT_OPT))

$(TS_RXTX_BUILD)/test.log: $(TS_RXTX_BUILD)/sim/Vtb_ts_rxtx FORCE
	@$(call bench_run,$< +verilator+seed+$(TS_RXTX_SEED) +verilator+rand+reset+2,$@,ts_rxtx)

test-ts-rxtx: $(TS_RXTX_BUILD)/test.log
	@$(call bench_total,$^)

TEST_TARGETS += test-ts-rxtx
COVERAGE_LOGS += $(TS_RXTX_BUILD)/test.log
