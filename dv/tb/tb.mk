TB_DIR     := dv/tb
TB_BUILD   := $(BUILD)/tb
TB_SRCS    := $(TB_DIR)/mfh_top_tb_cfg_pkg.sv $(TB_DIR)/mfh_top_tb_frame_pkg.sv \
              $(TB_DIR)/mfh_top_tb_model_pkg.sv $(TB_DIR)/mfh_top_tb_ul_model_pkg.sv \
              $(TB_DIR)/mfh_top_tb_if.sv \
              $(TB_DIR)/mfh_top_tb_env_pkg.sv $(TB_DIR)/mfh_top_tb.sv \
              dv/ctb/ctb_track_checker.sv dv/ctb/ctb_track_monitor.sv dv/ctb/ctb_track_bind.sv \
              formal/playout/playout_checker.sv formal/playout/playout_bind.sv
TB_BIN     := $(TB_BUILD)/Vmfh_top_tb
TB_TESTS   := $(TB_DIR)/tests.txt $(TB_DIR)/tests_ul.txt

TEST_TARGETS += test-top

# The model carries coverage points, and each test writes its own coverage file
$(TB_BIN): $(shell cat $(RTL_F)) $(TB_SRCS) $(TB_DIR)/mfh_top_tb_tests.svh \
            $(TB_DIR)/mfh_top_tb_ul_tests.svh $(TB_DIR)/mfh_top_tb_concurrent_tests.svh $(TB_DIR)/tb.mk
	+@$(call vl_build,$(TB_BUILD),mfh_top_tb,--assert -O2 -Wno-fatal -Wno-lint -Wno-style \
	  --x-assign unique --x-initial unique $(TOP_GROUPS) $(INC) +incdir+$(TB_DIR) $(RTL_SRCS) \
	  $(TB_SRCS),$(TOP_OPT))

.PHONY: test-top
test-top: $(TB_BIN)
	@JOBS=$(JOBS) bash dv/common/run_each.sh $(TB_BIN) "$(TB_TESTS)" $(TB_BUILD) 600 top_cover_points

# The layout size, MAX_PRB_P = 64, built once more for the few tests that need it
TB64_BUILD := $(BUILD)/tb64
TB64_BIN   := $(TB64_BUILD)/Vmfh_top_tb
TB64_TESTS := $(TB_DIR)/tests_64.txt

TEST_TARGETS += test-top-64

$(TB64_BIN): $(shell cat $(RTL_F)) $(TB_SRCS) $(TB_DIR)/mfh_top_tb_tests.svh \
            $(TB_DIR)/mfh_top_tb_ul_tests.svh $(TB_DIR)/mfh_top_tb_concurrent_tests.svh $(TB_DIR)/tb.mk
	+@$(call vl_build,$(TB64_BUILD),mfh_top_tb,--assert -O2 -Wno-fatal -Wno-lint -Wno-style \
	  --x-assign unique --x-initial unique $(TOP_GROUPS) $(INC) +incdir+$(TB_DIR) \
	  +define+MFH_TB_MAX_PRB=64 $(RTL_SRCS) $(TB_SRCS),$(TOP_OPT))

.PHONY: test-top-64
test-top-64: $(TB64_BIN)
	@JOBS=$(JOBS) bash dv/common/run_each.sh $(TB64_BIN) "$(TB64_TESTS)" $(TB64_BUILD) 600
