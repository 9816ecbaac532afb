# SYNTHESIS AND LAYOUT
# Both targets drive the stock OpenROAD flow in $(FLOW_HOME) from one config.
FLOW_HOME   ?= /opt/orfs/flow
SYN_CONFIG  := $(CURDIR)/syn/config.mk
SYN_TOP     ?= mfh_top
SYN_CORES   ?= 2
SYN_WORK    := $(CURDIR)/build/syn
PNR_WORK    := $(CURDIR)/build/pnr
PNR_PRB     ?= 64

ORFS = TMPDIR=/tmp $(MAKE) --no-print-directory -C $(FLOW_HOME) \
       DESIGN_CONFIG=$(SYN_CONFIG) DESIGN_NAME=$(SYN_TOP) NUM_CORES=$(SYN_CORES)

.PHONY: synth pnr

synth:
	$(ORFS) WORK_HOME=$(SYN_WORK) MAX_PRB=275 synth
	$(ORFS) WORK_HOME=$(SYN_WORK) MAX_PRB=275 run \
	  RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=1_synth_timing
	python3 syn/report.py synth $(SYN_WORK) $(SYN_TOP) $(FLOW_HOME)/platforms/asap7/lib/NLDM

pnr:
	$(ORFS) WORK_HOME=$(PNR_WORK) MAX_PRB=$(PNR_PRB) finish
	$(ORFS) WORK_HOME=$(PNR_WORK) MAX_PRB=$(PNR_PRB) run TIMING_STAGE=6_final \
	  RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=6_final_timing
	python3 syn/report.py pnr $(PNR_WORK) $(SYN_TOP)
