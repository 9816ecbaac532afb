# UL context and combiner intake unit tests

UL_CTX_BUILD  := build/ul_ctx
UL_CTX_SEED   ?= 1
UL_CTX_RTL    := rtl/mfh_pkg.sv rtl/mfh_sram_sp.sv rtl/mfh_rotator.sv rtl/mfh_ctb_addr.sv \
                 rtl/mfh_ctb_ring.sv rtl/mfh_ctb_rdbuf.sv rtl/mfh_ctb.sv rtl/mfh_ul_intake.sv \
                 rtl/mfh_ul_ctx.sv
UL_CTX_TB     := dv/ul_ctx/tb_ul_ctx.sv
UL_CTX_DEPS   := $(UL_CTX_RTL) $(UL_CTX_TB) dv/ul_ctx/tests_ul_ctx.svh rtl/mfh_assert.svh

.PHONY: test-ul-ctx

$(UL_CTX_BUILD)/Vtb_ul_ctx: $(UL_CTX_DEPS)
	@mkdir -p $(UL_CTX_BUILD)
	verilator --binary --timing --assert --timescale 1ns/1ps -O2 -j 2 --build-jobs 2 -Wno-fatal \
	  --x-assign unique --x-initial unique -Irtl -Idv/ul_ctx --top-module tb_ul_ctx \
	  -GSEED=$(UL_CTX_SEED) -Mdir $(UL_CTX_BUILD) -o Vtb_ul_ctx $(UL_CTX_RTL) $(UL_CTX_TB) \
	  > $(UL_CTX_BUILD)/build.log 2>&1 || { tail -40 $(UL_CTX_BUILD)/build.log; exit 1; }

# Registers start from random values. A bench that stops without its summary
# line (an assertion or the watchdog) is reported as a failure.
test-ul-ctx: $(UL_CTX_BUILD)/Vtb_ul_ctx
	@log=$(UL_CTX_BUILD)/test.log; status=0; \
	$(UL_CTX_BUILD)/Vtb_ul_ctx +verilator+seed+$(UL_CTX_SEED) +verilator+rand+reset+2 \
	  > $$log 2>&1 || status=1; \
	grep -q -E '^[0-9]+ passed, [0-9]+ failed' $$log || { \
	  status=1; echo "FAIL ul_ctx_bench stopped, see $$log" >> $$log; }; \
	grep -v -E '^[0-9]+ passed, [0-9]+ failed' $$log; \
	echo "$$(grep -c '^PASS ' $$log) passed, $$(grep -c '^FAIL ' $$log) failed"; \
	grep -q '^FAIL ' $$log && status=1; \
	exit $$status

TEST_TARGETS += test-ul-ctx
