# Time-sync servo unit tests. Included from the top Makefile.

TS_SERVO_BUILD  := build/ts_servo
TS_SERVO_RTL    := rtl/mfh_ts_pkg.sv rtl/mfh_ts_servo_pkg.sv rtl/mfh_ts_servo_mul.sv \
                   rtl/mfh_ts_servo.sv
TS_SERVO_TB     := $(UNIT_RESULT_PKG) dv/ts_servo/tb_ts_servo.sv
TS_SERVO_SEED   ?= 1
TS_SERVO_VFLAGS := --assert -O2 --timescale 1ns/1ps -Wall -Wno-fatal --x-assign unique --x-initial unique -Irtl \
                   -Idv/ts_servo

.PHONY: test-ts-servo

$(TS_SERVO_BUILD)/sim/Vtb_ts_servo: $(TS_SERVO_RTL) $(TS_SERVO_TB) dv/ts_servo/tests_ts_servo.svh \
                                    rtl/mfh_assert.svh dv/ts_servo/ts_servo.mk
	+@$(call vl_build,$(@D),tb_ts_servo,$(TS_SERVO_VFLAGS) -GSEED=$(TS_SERVO_SEED) \
	  $(TS_SERVO_RTL) $(TS_SERVO_TB),$(UNIT_OPT))

$(TS_SERVO_BUILD)/test.log: $(TS_SERVO_BUILD)/sim/Vtb_ts_servo FORCE
	@$(call bench_run,$< +verilator+seed+$(TS_SERVO_SEED) +verilator+rand+reset+2,$@,ts_servo)

test-ts-servo: $(TS_SERVO_BUILD)/test.log
	@$(call bench_total,$^)

TEST_TARGETS += test-ts-servo
COVERAGE_LOGS += $(TS_SERVO_BUILD)/test.log
