# Mevagissey-FH build targets. Every target runs from the repository root.

SHELL      := /bin/bash
BUILD      := build
RTL_F      := rtl/mfh_top.f
RTL_SRCS    = $(shell cat $(RTL_F))
TS_F       := rtl/mfh_ts_top.f
TS_RTL_SRCS = $(shell cat $(TS_F))
INC        := +incdir+rtl
JOBS       ?= $(shell nproc)
export TMPDIR ?= /tmp
export JOBS

.PHONY: all lint lint-verilator lint-slang lint-format elab test model formal synth pnr \
        mutants coverage clean FORCE

all: lint test elab

# VERILATOR BUILDS
# $(call vl_build,folder,top module,arguments,C++ levels) generates the model and
# compiles it in a sub-make, so its C++ files share the job slots of the calling make.
# Call it on a recipe line that starts with +. The C++ levels are make variables of the
# generated makefile (UNIT_OPT in dv/common/common.mk), Verilator's defaults when left
# out. Every $display is flushed, so a mutant run can stop at the first FAIL line in a
# bench log.
#
# The precompiled header of the fast model code is built on its own first. Where the
# slow code has the same level, the compiler cache then returns that header for the
# slow code too, which saves a compile of about 6 CPU-s in every bench build.
VERILATE  = verilator --cc --exe --main --timing --verilate-jobs 1 --autoflush $(COVERAGE_VFLAGS)
vl_build  = mkdir -p $(1) && \
            { $(VERILATE) --top-module $(2) -Mdir $(1) -o V$(2) $(3) && \
              $(MAKE) --no-print-directory -C $(1) -f V$(2).mk $(4) V$(2)__pch.h.fast.gch && \
              $(MAKE) --no-print-directory -C $(1) -f V$(2).mk $(4); } > $(1)/build.log 2>&1 || \
            { tail -40 $(1)/build.log; echo "FAIL $(subst /,_,$(patsubst $(BUILD)/%,%,$(1)))_build see $(1)/build.log"; exit 1; }

# BENCH RUNS
# $(call bench_run,command,log,name) runs one bench. A bench that stops on an error,
# or without its summary line, gets a FAIL line of its own. $(call bench_total,logs)
# prints the results of a target's benches and fails on any FAIL line.
bench_run   = $(1) +verilator+coverage+file+$(basename $(2)).dat > $(2) 2>&1; status=$$?; \
              if [ $$status -ne 0 ] && ! grep -q '^FAIL ' $(2); then \
                echo "FAIL $(3)_bench stopped with status $$status, see $(2)" >> $(2); fi; \
              grep -q -E '^[0-9]+ passed, [0-9]+ failed' $(2) || \
                echo "FAIL $(3)_bench ended without its summary line, see $(2)" >> $(2)
bench_total = cat $(1) | grep -v -E '^[0-9]+ passed, [0-9]+ failed'; \
              echo "$$(cat $(1) | grep -c '^PASS ') passed, $$(cat $(1) | grep -c '^FAIL ') failed"; \
              ! cat $(1) | grep -q '^FAIL '

# Line and branch points in every bench model. Each bench run leaves its coverage
# file beside its log, and make coverage merges them.
COVERAGE_VFLAGS ?= --coverage-line
COVERAGE_DIR    := $(BUILD)/coverage

# The Verilator runtime library and unchanged model files are compiled once.
ifneq ($(shell command -v ccache),)
export OBJCACHE       ?= ccache
export CCACHE_DIR     ?= $(CURDIR)/$(BUILD)/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

# LINT
# Both shipped builds: full size and the 64-PRB layout size.
LINT_SIZES   := 275 64
VERIBLE_ARGS := --column_limit=100 --indentation_spaces=2 --wrap_spaces=4
FORMAT_SRCS   = $(sort $(wildcard rtl/*.sv rtl/*.svh))

lint: lint-verilator lint-slang lint-format

lint-verilator:
	@for prb in $(LINT_SIZES); do \
	  echo "verilator lint, MAX_PRB_P=$$prb"; \
	  verilator --lint-only -Wall --timing $(INC) rtl/lint.vlt -GMAX_PRB_P=$$prb \
	    --top-module mfh_top $(RTL_SRCS) || exit 1; \
	done
	@echo "verilator lint, mfh_ts_top"
	@verilator --lint-only -Wall --timing $(INC) rtl/lint.vlt --top-module mfh_ts_top $(TS_RTL_SRCS)

lint-slang:
	@for prb in $(LINT_SIZES); do \
	  echo "slang, MAX_PRB_P=$$prb"; \
	  slang -q --top mfh_top -I rtl -G MAX_PRB_P=$$prb $(RTL_SRCS) || exit 1; \
	done
	@echo "slang, mfh_ts_top"
	@slang -q --top mfh_ts_top -I rtl $(TS_RTL_SRCS)

# Every RTL file must come out of the formatter unchanged. A parse error fails too.
lint-format:
	@command -v verible-verilog-format > /dev/null || { echo "FAIL verible-verilog-format not found"; exit 1; }
	@status=0; \
	for file in $(FORMAT_SRCS); do \
	  verible-verilog-format $(VERIBLE_ARGS) --verify $$file > /dev/null 2>&1 || { \
	    echo "FAIL $$file is not formatted (verible-verilog-format $(VERIBLE_ARGS))"; status=1; }; \
	done; \
	[ $$status -eq 0 ] && echo "verible format: $(words $(FORMAT_SRCS)) files clean"; \
	exit $$status

# ELAB
# The RAM macros are read as black boxes. Fails on any latch, logic loop,
# undriven or multiply driven net. $(call elab_cmds,file list,top) checks one build.
FLOW_HOME  ?= /opt/orfs/flow
ASAP7_LIB  := $(FLOW_HOME)/platforms/asap7/lib/NLDM
elab_cmds   = read_liberty -lib $(ASAP7_LIB)/fakeram7_2048x39.lib; \
              read_liberty -lib $(ASAP7_LIB)/fakeram7_256x32.lib; \
              read_slang -DSYNTHESIS -I rtl -f $(1) --top $(2); \
              hierarchy -check -top $(2); proc; flatten; opt_clean; \
              select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr; \
              check -assert -initdrv

elab:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/elab.log -p '$(call elab_cmds,$(RTL_F),mfh_top)'
	yosys -q -l $(BUILD)/elab/elab_ts.log -p '$(call elab_cmds,$(TS_F),mfh_ts_top)'
	@echo "elab: clean"

# UNIT, TOP-LEVEL, PROOF AND FLOW RULES
TEST_TARGETS   :=
FORMAL_TARGETS :=
COVERAGE_LOGS  :=
COVERAGE_EXTRA :=

include $(sort $(wildcard dv/*/*.mk))
include $(sort $(wildcard formal/*/*.mk))
include model/model.mk
include syn/syn.mk

# TESTS
# Each test target writes its own log, and make -j runs them side by side. The
# targets with the longest builds start first.
TEST_FIRST := test-top test-ts-int test-timebase test-ts

test:
	@bash dv/run_tests.sh $(filter $(TEST_TARGETS),$(TEST_FIRST)) \
	  $(filter-out $(TEST_FIRST),$(TEST_TARGETS))

$(BUILD)/test/%.log: FORCE
	@mkdir -p $(@D)
	@$(MAKE) --no-print-directory $* > $@ 2>&1; echo $$? > $(BUILD)/test/$*.status

# PROOFS
# The targets whose proofs or covers run for several minutes start first, longest
# first, so that no long task ends alone on one core.
FORMAL_FIRST := formal-playout formal-ts-servo formal-egress formal-ctb

formal:
	@SUMMARY=formal bash dv/run_tests.sh $(filter $(FORMAL_TARGETS),$(FORMAL_FIRST)) \
	  $(filter-out $(FORMAL_FIRST),$(FORMAL_TARGETS))

# COVERAGE
# make test leaves one coverage file per unit bench and per top-level test. A
# file that is missing or older than the RTL fails the report.
COV_TESTS      = $(shell cat $(TB_TESTS) 2> /dev/null | awk '!/^\#/ && NF {print $$1}')
COVERAGE_DATA  = $(COVERAGE_LOGS:.log=.dat) $(addprefix $(TB_BUILD)/coverage/,$(addsuffix .dat,$(COV_TESTS))) \
                 $(COVERAGE_EXTRA)
COVERAGE_COVER = $(addprefix $(TB_BUILD)/logs/,$(addsuffix .log,$(COV_TESTS)))

coverage-report:
	@newest=$$(ls -t $(RTL_SRCS) | head -1); status=0; \
	for file in $(COVERAGE_DATA); do \
	  [ $$file -nt $$newest ] || { echo "FAIL coverage_data $$file is missing or older than $$newest, run make test"; status=1; }; \
	done; exit $$status
	@mkdir -p $(COVERAGE_DIR); rm -f $(COVERAGE_DIR)/merged.dat
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat $(COVERAGE_DATA)
	@python3 dv/coverage/report.py $(COVERAGE_DIR)/merged.dat --exclusions dv/coverage/exclusions.tsv \
	  --uncovered $(COVERAGE_DIR)/uncovered.txt --cover-logs $(COVERAGE_COVER)

coverage:
	@SUMMARY=coverage bash dv/run_tests.sh coverage-report

clean:
	rm -rf $(BUILD)
