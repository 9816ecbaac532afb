# Mevagissey-FH build targets. Every target runs from the repository root.

SHELL      := /bin/bash
BUILD      := build
RTL_F      := rtl/mfh_top.f
RTL_SRCS    = $(shell cat $(RTL_F))
INC        := +incdir+rtl
export TMPDIR ?= /tmp

.PHONY: all lint lint-verilator lint-slang elab test model formal synth pnr mutants clean

all: lint test elab

# LINT
# Both shipped builds: full size and the 64-PRB layout size.
LINT_SIZES := 275 64

lint: lint-verilator lint-slang

lint-verilator:
	@for prb in $(LINT_SIZES); do \
	  echo "verilator lint, MAX_PRB_P=$$prb"; \
	  verilator --lint-only -Wall --timing $(INC) rtl/lint.vlt -GMAX_PRB_P=$$prb \
	    --top-module mfh_top $(RTL_SRCS) || exit 1; \
	done

lint-slang:
	@for prb in $(LINT_SIZES); do \
	  echo "slang, MAX_PRB_P=$$prb"; \
	  slang -q --top mfh_top -I rtl -G MAX_PRB_P=$$prb $(RTL_SRCS) || exit 1; \
	done

# ELAB
# The RAM macros are read as black boxes. Fails on any latch, logic loop,
# undriven or multiply driven net.
FLOW_HOME  ?= /opt/orfs/flow
ASAP7_LIB  := $(FLOW_HOME)/platforms/asap7/lib/NLDM
ELAB_CMDS  := read_liberty -lib $(ASAP7_LIB)/fakeram7_2048x39.lib; \
              read_liberty -lib $(ASAP7_LIB)/fakeram7_256x32.lib; \
              read_slang -DSYNTHESIS -I rtl -f $(RTL_F) --top mfh_top; \
              hierarchy -check -top mfh_top; proc; flatten; opt_clean; \
              select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr; \
              check -assert -initdrv

elab:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/elab.log -p '$(ELAB_CMDS)'
	@echo "elab: clean"

# TESTS
TEST_TARGETS :=

include dv/ctb/ctb.mk
include dv/timebase/timebase.mk
include dv/ingress/ingress.mk
include dv/playout/playout.mk
include dv/tb/tb.mk
include model/model.mk
include syn/syn.mk
include dv/mutants/mutants.mk
include formal/playout/playout_formal.mk

# Proofs, outside CI
FORMAL_TARGETS := formal-ctb formal-playout

formal: $(FORMAL_TARGETS)

test:
	@bash dv/run_tests.sh $(TEST_TARGETS)

clean:
	rm -rf $(BUILD)
