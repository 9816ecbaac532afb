TS_DIR    := dv/ts
TS_BUILD  := $(BUILD)/ts
TS_RTL_F  := rtl/mfh_ts_top.f
TS_SRCS   := $(TS_DIR)/mfh_ts_tb_frame_pkg.sv $(TS_DIR)/mfh_ts_tb_model_pkg.sv \
             $(TS_DIR)/mfh_ts_tb_if.sv $(TS_DIR)/mfh_ts_tb_env_pkg.sv $(TS_DIR)/mfh_ts_tb.sv
TS_BIN    := $(TS_BUILD)/Vmfh_ts_tb
TS_TESTS  := $(TS_DIR)/tests.txt $(TS_DIR)/tests_err.txt

TEST_TARGETS += test-ts
COVERAGE_EXTRA += $(addprefix $(TS_BUILD)/coverage/,$(addsuffix .dat,$(shell cat $(TS_TESTS) 2> /dev/null | awk '!/^\#/ && NF {print $$1}')))

$(TS_BIN): $(shell cat $(TS_RTL_F)) $(TS_SRCS) $(TS_DIR)/mfh_ts_tb_tests.svh \
           $(TS_DIR)/mfh_ts_tb_err_tests.svh $(TS_DIR)/mfh_ts_tb_probe_tests.svh $(TS_DIR)/ts.mk
	+@$(call vl_build,$(TS_BUILD),mfh_ts_tb,--assert -O2 -Wno-fatal -Wno-lint -Wno-style \
	  --x-assign unique --x-initial unique $(TOP_GROUPS) $(INC) +incdir+$(TS_DIR) \
	  $(shell cat $(TS_RTL_F)) $(TS_SRCS),$(TOP_OPT))

.PHONY: test-ts
test-ts: $(TS_BIN)
	@JOBS=$(JOBS) bash dv/common/run_each.sh $(TS_BIN) "$(TS_TESTS)" $(TS_BUILD) 900
