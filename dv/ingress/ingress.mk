# Ingress and section table unit tests

INGRESS_BUILD := $(BUILD)/ingress
INGRESS_SEED  ?= 1
INGRESS_RTL   := rtl/mfh_pkg.sv rtl/mfh_sram_sp.sv rtl/mfh_sect_table.sv rtl/mfh_ingress.sv
INGRESS_TB    := dv/ingress/tb_ingress.sv
INGRESS_DEPS  := $(INGRESS_RTL) $(INGRESS_TB) dv/ingress/tests_ingress.svh rtl/mfh_assert.svh

TEST_TARGETS += test-ingress

.PHONY: test-ingress

$(INGRESS_BUILD)/Vtb_ingress: $(INGRESS_DEPS)
	@mkdir -p $(INGRESS_BUILD)
	verilator --binary --timing --assert --timescale 1ns/1ps -O2 -j 2 --x-assign unique --x-initial unique \
	  $(INC) +incdir+dv/ingress --top-module tb_ingress -Mdir $(INGRESS_BUILD) -o Vtb_ingress \
	  $(INGRESS_RTL) $(INGRESS_TB) > $(INGRESS_BUILD)/build.log 2>&1 \
	  || { tail -40 $(INGRESS_BUILD)/build.log; exit 1; }

# Registers start from random values, so no result can lean on a zero reset.
test-ingress: $(INGRESS_BUILD)/Vtb_ingress
	$(INGRESS_BUILD)/Vtb_ingress +seed=$(INGRESS_SEED) +verilator+seed+$(INGRESS_SEED) \
	  +verilator+rand+reset+2
