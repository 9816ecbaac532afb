TB_DIR     := dv/tb
TB_BUILD   := $(BUILD)/tb
TB_SRCS    := $(TB_DIR)/mfh_top_tb_cfg_pkg.sv $(TB_DIR)/mfh_top_tb_frame_pkg.sv \
              $(TB_DIR)/mfh_top_tb_model_pkg.sv $(TB_DIR)/mfh_top_tb_ul_model_pkg.sv \
              $(TB_DIR)/mfh_top_tb_if.sv \
              $(TB_DIR)/mfh_top_tb_env_pkg.sv $(TB_DIR)/mfh_top_tb.sv
TB_BIN     := $(TB_BUILD)/Vmfh_top_tb
TB_TESTS   := $(TB_DIR)/tests.txt $(TB_DIR)/tests_ul.txt

TEST_TARGETS += test-top

$(TB_BIN): $(shell cat $(RTL_F)) $(TB_SRCS) $(TB_DIR)/mfh_top_tb_tests.svh \
            $(TB_DIR)/mfh_top_tb_ul_tests.svh $(TB_DIR)/tb.mk
	@mkdir -p $(TB_BUILD)
	verilator --binary --timing --assert -O2 -j 2 --build-jobs 2 -Wno-fatal -Wno-lint -Wno-style \
	  --x-assign unique --x-initial unique \
	  $(INC) +incdir+$(TB_DIR) --top-module mfh_top_tb -Mdir $(TB_BUILD)/obj \
	  -o ../Vmfh_top_tb $(RTL_SRCS) $(TB_SRCS) > $(TB_BUILD)/build.log 2>&1 \
	  || { tail -40 $(TB_BUILD)/build.log; echo "FAIL top_build verilator build failed"; \
	       echo "0 passed, 1 failed"; exit 1; }

.PHONY: test-top
test-top: $(TB_BIN)
	@bash $(TB_DIR)/run_top.sh $(TB_BIN) "$(TB_TESTS)" $(TB_BUILD)
