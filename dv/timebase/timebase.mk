# Timebase and register unit tests. Included from the top Makefile.

TIMEBASE_BUILD  := build/timebase
TIMEBASE_RTL    := rtl/mfh_pkg.sv rtl/mfh_tb_div.sv rtl/mfh_tb_track.sv rtl/mfh_tb_gen.sv \
                   rtl/mfh_timebase.sv
REGS_RTL        := rtl/mfh_pkg.sv rtl/mfh_cfg_check.sv rtl/mfh_counters.sv rtl/mfh_regs.sv
TIMEBASE_VFLAGS := --binary --timing --assert -O2 -j 2 --timescale 1ns/1ps -Wno-fatal \
                   -Wno-lint -Wno-style -Irtl -CFLAGS -O2

.PHONY: test-timebase

$(TIMEBASE_BUILD)/timebase/Vtb_timebase: $(TIMEBASE_RTL) dv/timebase/tb_timebase.sv \
                                         dv/timebase/tests_timebase.svh
	@mkdir -p $(@D)
	verilator $(TIMEBASE_VFLAGS) -Idv/timebase --top-module tb_timebase \
	  -Mdir $(TIMEBASE_BUILD)/timebase $(TIMEBASE_RTL) dv/timebase/tb_timebase.sv

$(TIMEBASE_BUILD)/regs/Vtb_regs: $(REGS_RTL) dv/regs/tb_regs.sv dv/regs/tests_regs.svh \
                                 dv/regs/check_model.svh
	@mkdir -p $(@D)
	verilator $(TIMEBASE_VFLAGS) -Idv/regs --top-module tb_regs \
	  -Mdir $(TIMEBASE_BUILD)/regs $(REGS_RTL) dv/regs/tb_regs.sv

# Both benches run even when the first fails. A bench that stops without
# naming a failed test (an assertion or the watchdog) is reported as a failure.
test-timebase: $(TIMEBASE_BUILD)/timebase/Vtb_timebase $(TIMEBASE_BUILD)/regs/Vtb_regs
	@status=0; log=$(TIMEBASE_BUILD)/test.log; : > $$log; \
	for bench in timebase regs; do \
	  part=$(TIMEBASE_BUILD)/$$bench.log; \
	  $(TIMEBASE_BUILD)/$$bench/Vtb_$$bench +verilator+seed+1 > $$part 2>&1 || { \
	    status=1; grep -q '^FAIL ' $$part || \
	      echo "FAIL $${bench}_bench stopped, see $$part" >> $$part; }; \
	  grep -v -E '^[0-9]+ passed, [0-9]+ failed' $$part; cat $$part >> $$log; \
	done; \
	echo "$$(grep -c '^PASS ' $$log) passed, $$(grep -c '^FAIL ' $$log) failed"; \
	exit $$status

TEST_TARGETS += test-timebase
