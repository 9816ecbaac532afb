# SYNTHESIS AND LAYOUT
# Every target drives the stock OpenROAD flow in $(FLOW_HOME) from one config.
FLOW_HOME   ?= /opt/orfs/flow
SYN_CONFIG  := $(CURDIR)/syn/config.mk
SYN_TOP     ?= mfh_top
SYN_CORES   ?= 2
SYN_WORK    := $(CURDIR)/build/syn
UNITS_WORK  := $(CURDIR)/build/syn_units
PNR_WORK    := $(CURDIR)/build/pnr
PNR_PRB     ?= 64
ASAP7_NLDM  := $(FLOW_HOME)/platforms/asap7/lib/NLDM

ORFS = TMPDIR=/tmp $(MAKE) --no-print-directory -C $(FLOW_HOME) \
       DESIGN_CONFIG=$(SYN_CONFIG) NUM_CORES=$(SYN_CORES)

# LAYOUT UNITS
# The block is too large to lay out whole even at 64 PRBs, because only the
# macros shrink with the carrier. make pnr lays out each of these instances of
# mfh_top alone, as its own top with the parameters it has there. The DL
# buffer stays over 40,000 cells at 64 PRBs, so it is laid out with 8 lanes
# (8 banks per slot, 8 layers). The UL buffer keeps all 16.
PNR_UNITS := u_dl_ctb u_ul_ctb u_timebase u_ingress u_sect_table u_playout u_regs \
             u_check u_ul_ctx u_ul_sched u_pacer u_egress
PNR_REDUCED := u_dl_ctb

# The configuration check alone is about half of the registers, so it is a
# unit of its own inside u_regs. The registers are synthesized with the check
# as a black box whose pins become ports of u_regs (keep_units.tcl), and those
# ports get the same delays as every other port.
PNR_NESTED            := u_check
PNR_PARENT_u_check    := u_regs
PNR_BLACKBOXES_u_regs := mfh_cfg_check
PNR_TOP_UNITS         := $(filter-out $(PNR_NESTED),$(PNR_UNITS))

PNR_MODULE_u_dl_ctb     := mfh_ctb
PNR_PARAMS_u_dl_ctb     := SLOTS 3 WRITE_ROWS 1 LANES_P 8
PNR_MODULE_u_ul_ctb     := mfh_ctb
PNR_PARAMS_u_ul_ctb     := SLOTS 2 WRITE_ROWS 0
PNR_MODULE_u_timebase   := mfh_timebase
PNR_MODULE_u_ingress    := mfh_ingress
PNR_MODULE_u_sect_table := mfh_sect_table
PNR_MODULE_u_playout    := mfh_playout
PNR_MODULE_u_regs       := mfh_regs
PNR_MODULE_u_check      := mfh_cfg_check
PNR_MODULE_u_ul_ctx     := mfh_ul_ctx
PNR_MODULE_u_ul_sched   := mfh_ul_sched
PNR_MODULE_u_pacer      := mfh_pacer
PNR_MODULE_u_egress     := mfh_egress

# The buffers are mostly macros, so their core is sized for the macros and
# their halos with room left for the channels between them.
PNR_FLOOR_u_dl_ctb      := CORE_UTILIZATION=25
PNR_FLOOR_u_ul_ctb      := CORE_UTILIZATION=25

# The registers keep their own 2,800 ports and gain 2,650 towards the check,
# two configuration sets of 1,316 bits each, 5,481 in all. At 40% utilization
# and with pins two tracks apart the die edge has about 3,600 pin slots, so
# the core is made larger and the pins may sit on adjacent tracks.
PNR_FLOOR_u_regs        := CORE_UTILIZATION=25 PLACE_PINS_ARGS="-min_distance 1 -min_distance_in_tracks"

# The UL contexts have 3,387 ports, more than the 3,216 pin slots of a core at
# 40%, so they are placed at 35%.
PNR_FLOOR_u_ul_ctx      := CORE_UTILIZATION=35

# TIME-SYNC CORE LAYOUT UNITS
# The core has 72,004 cells, so each of its units is laid out alone as well.
# Both blocks have a u_regs, so the core's layout units are named ts_<instance>.
# The rules build them from the core's file list, without the carrier
# parameter, and make synth-ts-units strips the prefix to find each instance
# in mfh_ts_top. The reset synchronizer and the counter sums of mfh_ts_top are
# not laid out.
TS_PNR_UNITS := ts_u_phc ts_u_rx ts_u_tx ts_u_proto ts_u_servo ts_u_regs
TS_PNR_SPLIT  = $(patsubst ts_%,%,$(TS_PNR_UNITS))

PNR_MODULE_ts_u_phc   := mfh_ts_phc
PNR_MODULE_ts_u_rx    := mfh_ts_rx
PNR_MODULE_ts_u_tx    := mfh_ts_tx
PNR_MODULE_ts_u_proto := mfh_ts_proto
PNR_MODULE_ts_u_servo := mfh_ts_servo
PNR_MODULE_ts_u_regs  := mfh_ts_regs

# Every unit of the core takes the whole configuration struct (812 bits), so
# each has 1,400 to 2,300 ports. At 40% utilization, with pins two tracks apart
# (about 10 per um of die edge), the merge's 2,267 ports would fill 94% of its
# edge and the RX tap's 1,783 would fill 70%. They are placed at 20% and 35%,
# which brings both to about two thirds, as the other units are at 40%.
PNR_FLOOR_ts_u_tx     := CORE_UTILIZATION=20
PNR_FLOOR_ts_u_rx     := CORE_UTILIZATION=35

PNR_ALL_UNITS := $(PNR_UNITS) $(TS_PNR_UNITS)

PNR_SPLIT = $(foreach unit,$(PNR_UNITS),$(if $(PNR_PARENT_$(unit)),$(PNR_PARENT_$(unit)).)$(unit)$(if \
              $(filter $(unit),$(PNR_REDUCED)),:reduced))
UNIT_ORFS = $(ORFS) DESIGN_NAME=$(PNR_MODULE_$*) WORK_HOME=$(PNR_WORK)/$* MAX_PRB=$(PNR_PRB) \
            UNIT_PARAMS="$(PNR_PARAMS_$*)" SYNTH_BLACKBOXES="$(PNR_BLACKBOXES_$*)" $(PNR_FLOOR_$*) \
            $(if $(filter ts_%,$*),SYN_FILE_LIST=$(TS_F) VERILOG_TOP_PARAMS=)

.PHONY: synth synth-ts synth-ts-units synth-units synth-paths synth-ts-paths pnr $(addprefix pnr-,$(PNR_ALL_UNITS)) \
        $(addprefix pnr-synth-,$(PNR_ALL_UNITS)) $(addprefix pnr-cts-,$(PNR_ALL_UNITS)) \
        $(addprefix pnr-latency-,$(PNR_ALL_UNITS)) pnr-table

synth:
	$(ORFS) DESIGN_NAME=$(SYN_TOP) WORK_HOME=$(SYN_WORK) MAX_PRB=275 synth
	$(ORFS) DESIGN_NAME=$(SYN_TOP) WORK_HOME=$(SYN_WORK) MAX_PRB=275 run \
	  RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=1_synth_timing
	$(ORFS) DESIGN_NAME=$(SYN_TOP) WORK_HOME=$(SYN_WORK) MAX_PRB=275 run \
	  RUN_SCRIPT=$(CURDIR)/syn/paths.tcl RUN_LOG_NAME_STEM=1_synth_paths
	python3 syn/report.py synth $(SYN_WORK) $(SYN_TOP) $(ASAP7_NLDM)

# The time-sync core, whole, timed at both corners
TS_SYN_WORK := $(CURDIR)/build/syn_ts
TS_ORFS      = $(ORFS) DESIGN_NAME=mfh_ts_top WORK_HOME=$(TS_SYN_WORK) SYN_FILE_LIST=rtl/mfh_ts_top.f \
               VERILOG_TOP_PARAMS=

synth-ts:
	$(TS_ORFS) synth
	$(TS_ORFS) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=1_synth_timing
	python3 syn/report.py core $(TS_SYN_WORK) mfh_ts_top $(ASAP7_NLDM)

# The core's unit table, from the netlist of synth-ts, and its split checked
# against it
synth-ts-units:
	$(TS_ORFS) synth
	python3 syn/report.py units $(TS_SYN_WORK) mfh_ts_top $(ASAP7_NLDM) $(TS_PNR_SPLIT)

# The unit table at the layout size, and the split checked against it
synth-units:
	$(ORFS) DESIGN_NAME=$(SYN_TOP) WORK_HOME=$(UNITS_WORK) MAX_PRB=$(PNR_PRB) synth
	python3 syn/report.py units $(UNITS_WORK) $(SYN_TOP) $(ASAP7_NLDM) $(PNR_SPLIT)

# One unit synthesized as make pnr builds it, with its cell count checked
$(addprefix pnr-synth-,$(PNR_ALL_UNITS)): pnr-synth-%:
	$(UNIT_ORFS) synth
	python3 syn/report.py size $(PNR_WORK)/$* $(PNR_MODULE_$*) $(ASAP7_NLDM)

# One unit laid out: pnr-u_ingress and so on
$(addprefix pnr-,$(PNR_ALL_UNITS)): pnr-%:
	$(UNIT_ORFS) finish
	$(UNIT_ORFS) run TIMING_STAGE=6_final \
	  RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=6_final_timing
	$(MAKE) --no-print-directory pnr-latency-$*
	python3 syn/report.py pnr $(PNR_WORK)/$* $(PNR_MODULE_$*) $(ASAP7_NLDM)

# Clock latency at WC of the flop that the port delays refer to, beside the
# smallest and largest of the unit's registers, from the routed design or from
# an earlier stage after clock tree synthesis (LATENCY_STAGE=4_cts)
LATENCY_STAGE ?= 6_final

$(addprefix pnr-latency-,$(PNR_ALL_UNITS)): pnr-latency-%:
	rm -f $(PNR_WORK)/$*/reports/asap7/$(PNR_MODULE_$*)/base/$(LATENCY_STAGE)_latency.rpt
	$(UNIT_ORFS) CORNERS=WC LATENCY_STAGE=$(LATENCY_STAGE) run RUN_SCRIPT=$(CURDIR)/syn/latency.tcl \
	  RUN_LOG_NAME_STEM=$(LATENCY_STAGE)_latency
	python3 syn/report.py latency $(PNR_WORK)/$* $(PNR_MODULE_$*) $(LATENCY_STAGE)

# One unit taken through clock tree synthesis only, to look at its hold repair
$(addprefix pnr-cts-,$(PNR_ALL_UNITS)): pnr-cts-%:
	$(UNIT_ORFS) cts

# The layout figures of every unit that has finished
pnr-table:
	python3 syn/report.py table $(PNR_WORK) $(foreach unit,$(PNR_ALL_UNITS),$(unit):$(PNR_MODULE_$(unit)))

# Every unit of both blocks in turn, one at a time, then one line per unit
pnr:
	@failed=""; \
	for unit in $(PNR_ALL_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || failed="$$failed $$unit"; \
	done; \
	for unit in $(PNR_ALL_UNITS); do \
	  case " $$failed " in *" $$unit "*) echo "pnr $$unit: FAIL" ;; *) echo "pnr $$unit: pass" ;; esac; \
	done; \
	test -z "$$failed"

# PATHS BETWEEN UNITS
# The layout units stay modules of their own and every gate becomes a
# fine-grained cell, so that syn/unit_paths.py can follow each port-to-port
# path of a unit and chain them through the wiring of the top. A nested unit
# is followed as part of the unit around it. make synth-ts-paths does the
# same for the time-sync core.
PATHS_WORK    := $(CURDIR)/build/paths
TS_PATHS_WORK := $(CURDIR)/build/paths_ts

# $(call paths_cmds,file list,top,units,json)
paths_cmds = read_liberty -lib $(ASAP7_NLDM)/fakeram7_2048x39.lib; \
             read_liberty -lib $(ASAP7_NLDM)/fakeram7_256x32.lib; \
             read_slang -DSYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions \
               -I rtl -f $(1) --top $(2); \
             hierarchy -check -top $(2); \
             select -set units $(addprefix $(2)/c:,$(3)); \
             select -assert-count $(words $(3)) @units; \
             setattr -mod -set keep_hierarchy 1 @units %M; \
             proc; flatten; memory; opt -fast; techmap; opt -fast; \
             write_json $(4)

# $(call unit_paths,work folder,file list,top,units)
unit_paths = mkdir -p $(1) && rm -f $(1)/units.json && \
             TMPDIR=/tmp yosys -q -l $(1)/yosys.log -p '$(call paths_cmds,$(2),$(3),$(4),$(1)/units.json)' && \
             python3 syn/unit_paths.py $(1)/units.json --top $(3) --units $(4) --report $(1)/unit_paths.rpt

synth-paths:
	$(call unit_paths,$(PATHS_WORK),$(RTL_F),$(SYN_TOP),$(PNR_TOP_UNITS))

synth-ts-paths:
	$(call unit_paths,$(TS_PATHS_WORK),$(TS_F),mfh_ts_top,$(TS_PNR_SPLIT))
