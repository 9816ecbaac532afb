# Exchange unit tests. Included from the top Makefile.

TS_PROTO_BUILD  := build/ts_proto
TS_PROTO_RTL    := rtl/mfh_ts_pkg.sv rtl/mfh_ts_proto.sv
TS_PROTO_TB     := $(UNIT_RESULT_PKG) formal/ts_proto/ts_proto_report_checker.sv \
                   dv/ts_proto/tb_ts_proto.sv
TS_PROTO_SEED   ?= 1
TS_PROTO_VFLAGS := --assert -O2 -Wall -Wno-fatal --x-assign unique --x-initial unique -Irtl \
                   -Idv/ts_proto

.PHONY: test-ts-proto

$(TS_PROTO_BUILD)/sim/Vtb_ts_proto: $(TS_PROTO_RTL) rtl/mfh_assert.svh $(TS_PROTO_TB) \
                                    dv/ts_proto/tests_ts_proto.svh dv/ts_proto/ts_proto.mk
	+@$(call vl_build,$(@D),tb_ts_proto,$(TS_PROTO_VFLAGS) -GSEED=$(TS_PROTO_SEED) \
	  $(TS_PROTO_RTL) $(TS_PROTO_TB),$(UNIT_OPT))

$(TS_PROTO_BUILD)/test.log: $(TS_PROTO_BUILD)/sim/Vtb_ts_proto FORCE
	@$(call bench_run,$< +verilator+seed+$(TS_PROTO_SEED) +verilator+rand+reset+2,$@,ts_proto)

test-ts-proto: $(TS_PROTO_BUILD)/test.log
	@$(call bench_total,$^)

TEST_TARGETS += test-ts-proto
COVERAGE_LOGS += $(TS_PROTO_BUILD)/test.log
