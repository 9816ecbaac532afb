
CTB_BUILD   := build/ctb
CTB_RTL     := rtl/mfh_pkg.sv rtl/mfh_rotator.sv rtl/mfh_ctb_addr.sv rtl/mfh_sram_sp.sv \
               rtl/mfh_ctb_ring.sv rtl/mfh_ctb_rdbuf.sv rtl/mfh_ctb.sv
CTB_TRACK   := dv/ctb/ctb_track_checker.sv dv/ctb/ctb_track_monitor.sv
CTB_TB      := $(UNIT_RESULT_PKG) dv/ctb/ctb_model.sv dv/ctb/tb_ctb.sv $(CTB_TRACK) dv/ctb/ctb_track_bind.sv
CTB_PROPS   := formal/ctb/ctb_addr_props.sv dv/ctb/ctb_track_checker.sv formal/ctb/ctb_dl_noloss.sv \
               dv/ctb/tb_ctb_props.sv
CTB_VFLAGS  := --assert -O2 -Wno-fatal --x-assign unique --x-initial unique -Irtl
CTB_SEED    ?= 1
# Cheapest first, because a mutant row runs them in this order and stops at its first failure
CTB_BENCHES := props ul dl

.PHONY: test-ctb formal-ctb lint-ctb elab-ctb

CTB_FORMAL_ADDR := small full_range full_routing full_skew full_address full_injective

$(CTB_BUILD)/dl/Vtb_ctb: $(CTB_RTL) $(CTB_TB) rtl/mfh_assert.svh dv/ctb/ctb.mk
	+@$(call vl_build,$(@D),tb_ctb,$(CTB_VFLAGS) -GWRITE_ROWS=1 -GSEED=$(CTB_SEED) $(CTB_RTL) \
	  $(CTB_TB),$(BUFFER_OPT))

$(CTB_BUILD)/ul/Vtb_ctb: $(CTB_RTL) $(CTB_TB) rtl/mfh_assert.svh dv/ctb/ctb.mk
	+@$(call vl_build,$(@D),tb_ctb,$(CTB_VFLAGS) -GWRITE_ROWS=0 -GSEED=$(CTB_SEED) $(CTB_RTL) \
	  $(CTB_TB),$(BUFFER_OPT))

$(CTB_BUILD)/props/Vtb_ctb_props: $(CTB_RTL) $(CTB_PROPS) rtl/mfh_assert.svh dv/ctb/ctb.mk
	+@$(call vl_build,$(@D),tb_ctb_props,$(CTB_VFLAGS) -GSEED=$(CTB_SEED) $(CTB_RTL) \
	  $(CTB_PROPS),$(BUFFER_OPT))

# The three benches run side by side under make -j, and every one runs when another fails
$(CTB_BUILD)/dl.log $(CTB_BUILD)/ul.log: $(CTB_BUILD)/%.log: $(CTB_BUILD)/%/Vtb_ctb FORCE
	@$(call bench_run,$< +verilator+seed+$(CTB_SEED) +verilator+rand+reset+2,$@,ctb_$*)

$(CTB_BUILD)/props.log: $(CTB_BUILD)/props/Vtb_ctb_props FORCE
	@$(call bench_run,$< +verilator+seed+$(CTB_SEED) +verilator+rand+reset+2,$@,ctb_props)

test-ctb: $(addprefix $(CTB_BUILD)/,$(addsuffix .log,$(CTB_BENCHES)))
	@$(call bench_total,$^)

TEST_TARGETS += test-ctb
COVERAGE_LOGS += $(addprefix $(CTB_BUILD)/,$(addsuffix .log,$(CTB_BENCHES)))

# Address proofs are combinational, so one step covers every placement. The
# DL element proof is unbounded (k-induction), and its cover run shows a slot
# reused after its clear. Each task runs on its own, so make -j runs them side
# by side.
CTB_PROOFS := $(addprefix addr_,$(CTB_FORMAL_ADDR)) noloss_prove noloss_cover

$(CTB_BUILD)/formal/%.result: FORCE
	@mkdir -p $(@D)
	@proof=$*; sby_file=ctb_addr.sby; [ $${proof%%_*} = noloss ] && sby_file=ctb_dl_noloss.sby; \
	log=$(@D)/$*.log; start=$$(date +%s); \
	if (cd formal/ctb && TMPDIR=/tmp sby -f -d $(CURDIR)/$(@D)/$* $$sby_file $${proof#*_}) \
	     > $$log 2>&1 && grep -q "DONE (PASS" $$log; then \
	  echo "PASS ctb_$* $$(( $$(date +%s) - start )) s" > $@; \
	else \
	  echo "FAIL ctb_$* see $$log" > $@; \
	fi

formal-ctb: $(addprefix $(CTB_BUILD)/formal/,$(addsuffix .result,$(CTB_PROOFS)))
	@cat $^; ! grep -q '^FAIL ' $^

FORMAL_TARGETS += formal-ctb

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
