# Integration of the time-sync core with the fronthaul scheduler. Included from the top Makefile.

TS_INT_DIR    := dv/ts_int
TS_INT_BUILD  := $(BUILD)/ts_int
TS_INT_RTL     = $(shell cat $(RTL_F) rtl/mfh_ts_top.f | awk '!seen[$$0]++')
TS_INT_SRCS   := $(TB_DIR)/mfh_top_tb_cfg_pkg.sv $(TB_DIR)/mfh_top_tb_frame_pkg.sv \
                 $(TB_DIR)/mfh_top_tb_model_pkg.sv $(TB_DIR)/mfh_top_tb_ul_model_pkg.sv \
                 $(TB_DIR)/mfh_top_tb_if.sv $(TB_DIR)/mfh_top_tb_env_pkg.sv \
                 dv/ts/mfh_ts_tb_frame_pkg.sv dv/ts/mfh_ts_tb_model_pkg.sv dv/ts/mfh_ts_tb_if.sv \
                 dv/ts/mfh_ts_tb_env_pkg.sv $(TS_INT_DIR)/mfh_ts_int_tb.sv
TS_INT_BIN    := $(TS_INT_BUILD)/Vmfh_ts_int_tb
TS_INT_TESTS  := $(TS_INT_DIR)/tests_int.txt

TEST_TARGETS   += test-ts-int
COVERAGE_EXTRA += $(addprefix $(TS_INT_BUILD)/coverage/,$(addsuffix .dat,$(shell awk '!/^\#/ && NF {print $$1}' $(TS_INT_TESTS))))

# Compiled at -O0 like the unit benches, because its tests run for under a minute each
# and its build is the longest of make test.
$(TS_INT_BIN): $(TS_INT_RTL) $(TS_INT_SRCS) $(TB_DIR)/mfh_top_tb_tests.svh \
               $(TB_DIR)/mfh_top_tb_ul_tests.svh $(TB_DIR)/mfh_top_tb_concurrent_tests.svh \
               dv/ts/mfh_ts_tb_tests.svh dv/ts/mfh_ts_tb_err_tests.svh dv/ts/mfh_ts_tb_probe_tests.svh \
               $(TS_INT_DIR)/mfh_ts_int_sched_reset.svh $(TS_INT_DIR)/ts_int.mk
	+@$(call vl_build,$(TS_INT_BUILD),mfh_ts_int_tb,--assert -O2 -Wno-fatal -Wno-lint -Wno-style \
	  --x-assign unique --x-initial unique $(TOP_GROUPS) $(INC) +incdir+$(TB_DIR) +incdir+dv/ts \
	  +incdir+$(TS_INT_DIR) $(TS_INT_RTL) $(TS_INT_SRCS),$(UNIT_OPT))

.PHONY: test-ts-int
test-ts-int: $(TS_INT_BIN)
	@JOBS=$(JOBS) bash dv/common/run_each.sh $(TS_INT_BIN) "$(TS_INT_TESTS)" $(TS_INT_BUILD) 1200
