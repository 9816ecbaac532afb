# Ingress and section table unit tests

INGRESS_BUILD := $(BUILD)/ingress
INGRESS_SEED  ?= 1
INGRESS_RTL   := rtl/mfh_pkg.sv rtl/mfh_sram_sp.sv rtl/mfh_sect_table.sv rtl/mfh_ingress.sv
INGRESS_TB    := $(UNIT_RESULT_PKG) dv/ingress/tb_ingress.sv
INGRESS_DEPS  := $(INGRESS_RTL) $(INGRESS_TB) dv/ingress/tests_ingress.svh rtl/mfh_assert.svh \
                 dv/ingress/ingress.mk

TEST_TARGETS += test-ingress
COVERAGE_LOGS += $(INGRESS_BUILD)/test.log

.PHONY: test-ingress

$(INGRESS_BUILD)/Vtb_ingress: $(INGRESS_DEPS)
	+@$(call vl_build,$(@D),tb_ingress,--assert --timescale 1ns/1ps -O2 --x-assign unique \
	  --x-initial unique $(INC) +incdir+dv/ingress $(INGRESS_RTL) $(INGRESS_TB),$(UNIT_OPT))

# Registers start from random values, so no result can lean on a zero reset.
$(INGRESS_BUILD)/test.log: $(INGRESS_BUILD)/Vtb_ingress FORCE
	@$(call bench_run,$< +seed=$(INGRESS_SEED) +verilator+seed+$(INGRESS_SEED) \
	  +verilator+rand+reset+2,$@,ingress)

test-ingress: $(INGRESS_BUILD)/test.log
	@$(call bench_total,$^)
