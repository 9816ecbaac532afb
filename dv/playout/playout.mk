# Play-out unit tests. Included from the top Makefile.

PLAYOUT_BUILD  := build/playout
PLAYOUT_RTL    := rtl/mfh_pkg.sv rtl/mfh_playout.sv
PLAYOUT_INC    := rtl/mfh_assert.svh
PLAYOUT_TB     := dv/playout/tb_playout.sv
PLAYOUT_SEED   ?= 1
PLAYOUT_VFLAGS := --binary --timing --assert -O2 -j 2 -Wall -Wno-fatal -Irtl -CFLAGS -O2

.PHONY: test-playout

$(PLAYOUT_BUILD)/Vtb_playout: $(PLAYOUT_RTL) $(PLAYOUT_INC) $(PLAYOUT_TB)
	@mkdir -p $(PLAYOUT_BUILD)
	verilator $(PLAYOUT_VFLAGS) --top-module tb_playout -GSEED=$(PLAYOUT_SEED) \
	  -Mdir $(PLAYOUT_BUILD) $(PLAYOUT_RTL) $(PLAYOUT_TB) > $(PLAYOUT_BUILD)/build.log 2>&1 || \
	  { cat $(PLAYOUT_BUILD)/build.log; exit 1; }

# A bench that stops without its summary line (an assertion or the
# watchdog) is reported as a failure
test-playout: $(PLAYOUT_BUILD)/Vtb_playout
	@log=$(PLAYOUT_BUILD)/test.log; status=0; \
	$(PLAYOUT_BUILD)/Vtb_playout +verilator+seed+$(PLAYOUT_SEED) > $$log 2>&1 || status=1; \
	grep -q -E '^[0-9]+ passed, [0-9]+ failed' $$log || { \
	  status=1; echo "FAIL playout_bench stopped, see $$log" >> $$log; }; \
	grep -v -E '^[0-9]+ passed, [0-9]+ failed' $$log; \
	echo "$$(grep -c '^PASS ' $$log) passed, $$(grep -c '^FAIL ' $$log) failed"; \
	grep -q '^FAIL ' $$log && status=1; \
	exit $$status

TEST_TARGETS += test-playout
