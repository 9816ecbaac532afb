
CTB_BUILD   := build/ctb
CTB_RTL     := rtl/mfh_pkg.sv rtl/mfh_rotator.sv rtl/mfh_ctb_addr.sv rtl/mfh_sram_sp.sv \
               rtl/mfh_ctb_ring.sv rtl/mfh_ctb_rdbuf.sv rtl/mfh_ctb.sv
CTB_TB      := dv/ctb/ctb_model.sv dv/ctb/tb_ctb.sv
CTB_PROPS   := formal/ctb/ctb_addr_props.sv formal/ctb/ctb_dl_noloss.sv dv/ctb/tb_ctb_props.sv
CTB_VFLAGS  := --binary --timing --assert -O2 -j 2 -Wno-fatal -Irtl -CFLAGS -O2
CTB_SEED    ?= 1

.PHONY: test-ctb formal-ctb lint-ctb elab-ctb

CTB_FORMAL_ADDR := small full_range full_routing full_skew full_address full_injective

$(CTB_BUILD)/dl/Vtb_ctb: $(CTB_RTL) $(CTB_TB)
	@mkdir -p $(@D)
	verilator $(CTB_VFLAGS) --top-module tb_ctb -GWRITE_ROWS=1 -GSEED=$(CTB_SEED) -Mdir $(CTB_BUILD)/dl $(CTB_RTL) $(CTB_TB)

$(CTB_BUILD)/ul/Vtb_ctb: $(CTB_RTL) $(CTB_TB)
	@mkdir -p $(@D)
	verilator $(CTB_VFLAGS) --top-module tb_ctb -GWRITE_ROWS=0 -GSEED=$(CTB_SEED) -Mdir $(CTB_BUILD)/ul $(CTB_RTL) $(CTB_TB)

$(CTB_BUILD)/props/Vtb_ctb_props: $(CTB_RTL) $(CTB_PROPS)
	@mkdir -p $(@D)
	verilator $(CTB_VFLAGS) --top-module tb_ctb_props -GSEED=$(CTB_SEED) -Mdir $(CTB_BUILD)/props \
	  $(CTB_RTL) $(CTB_PROPS)

# Every bench runs even when one fails. A bench that stops without naming a
# failed test (an assertion or the watchdog) is reported as a failure.
test-ctb: $(CTB_BUILD)/dl/Vtb_ctb $(CTB_BUILD)/ul/Vtb_ctb $(CTB_BUILD)/props/Vtb_ctb_props
	@status=0; log=$(CTB_BUILD)/test.log; : > $$log; \
	for bench in dl/Vtb_ctb ul/Vtb_ctb props/Vtb_ctb_props; do \
	  part=$(CTB_BUILD)/$$(dirname $$bench).log; \
	  $(CTB_BUILD)/$$bench +verilator+seed+$(CTB_SEED) > $$part 2>&1 || { \
	    status=1; grep -q '^FAIL ' $$part || \
	      echo "FAIL ctb_$$(dirname $$bench)_bench stopped, see $$part" >> $$part; }; \
	  grep -v -E '^[0-9]+ passed, [0-9]+ failed' $$part; cat $$part >> $$log; \
	done; \
	echo "$$(grep -c '^PASS ' $$log) passed, $$(grep -c '^FAIL ' $$log) failed"; \
	exit $$status

TEST_TARGETS += test-ctb

# Address proofs are combinational, so one step covers every placement. The
# DL element proof is bounded, its depth is set in ctb_dl_noloss.sby.
formal-ctb:
	mkdir -p $(CTB_BUILD)/formal
	cd formal/ctb && for task in $(CTB_FORMAL_ADDR); do \
	  TMPDIR=/tmp sby -f -d ../../$(CTB_BUILD)/formal/addr_$$task ctb_addr.sby $$task || exit 1; \
	done
	cd formal/ctb && TMPDIR=/tmp sby -f -d ../../$(CTB_BUILD)/formal/noloss ctb_dl_noloss.sby bmc

# Lint and elaboration of the buffer alone, for each shipped configuration
CTB_MACRO_LIBS := $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram7_2048x39.lib; \
                  read_liberty -lib $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram7_256x32.lib
CTB_CONFIGS := "-GSLOTS=3 -GWRITE_ROWS=1" "-GSLOTS=2 -GWRITE_ROWS=0" "-GSLOTS=3 -GWRITE_ROWS=1 -GMAX_PRB_P=64"

lint-ctb:
	for config in $(CTB_CONFIGS); do \
	  verilator --lint-only -Wall -Irtl --top-module mfh_ctb $$config dv/ctb/ctb_lint.vlt $(CTB_RTL) || exit 1; \
	  slang -Irtl --top mfh_ctb $$config $(CTB_RTL) || exit 1; \
	done

elab-ctb:
	for config in $(CTB_CONFIGS); do \
	  TMPDIR=/tmp yosys -q -p "read_liberty -lib $(CTB_MACRO_LIBS); read_slang -DSYNTHESIS -Irtl $(CTB_RTL) --top mfh_ctb $$(echo $$config | sed 's/-G/-G /g'); hierarchy -check -top mfh_ctb; proc; flatten; select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; check -assert -initdrv" || exit 1; \
	done
