Measured results
================

Synthesis
---------

``make synth`` runs the stock OpenROAD flow scripts on ASAP7 at full size
(``MAX_PRB_P = 275``) from ``syn/config.mk`` and ``syn/constraints.sdc``. Yosys
reads the RTL through slang with ``SYNTHESIS`` defined, and the RAM wrapper
maps every bank to ``fakeram7_2048x39`` macros. The netlist is then timed in
OpenSTA with ideal wires and ideal clocks at the slow (WC) and fast (BC)
corners, and ``syn/report.py`` prints the figures below from the Yosys
statistics, the elaborated design and the timing reports. It fails on a
figure it cannot read, on a rotator share of 15% or more, on negative setup
slack at WC, on a flop array over 4,096 bits and on any latch.

Every unit below ``mfh_top``, the symbol generator, the configuration check
and every ``mfh_rotator`` is kept as a module of its own
(``syn/keep_units.tcl``), so that cells, area and paths can be read per unit.
Yosys therefore optimizes each unit alone, and a constant that the top level
feeds into a unit is not propagated into it. The rotator share is the summed
area of the rotator modules over the standard-cell area of the whole block,
macros excluded.

The constraints have one 320 MHz clock (3,125 ps) with 50 ps of uncertainty.
Every input and output has a maximum delay of 30% of the period. The minimum
input delay is 10% of the period and the minimum output delay is zero.
Before placement the synchronized reset is a single unbuffered net to every
flop, so paths launched by the reset synchronizer are excluded until clock
tree synthesis (``syn/reset_timing.tcl``).

We ran ``make synth`` on a copy of the tree with the uplink units
(``mfh_ul_ctx`` with ``mfh_ul_intake``, ``mfh_ul_sched``, ``mfh_pacer`` and
``mfh_egress``) wired in ``mfh_top``, so all four data rotators and their
four enable rotators are live. Synthesis took 16 minutes on a shared 8-core
machine. ``make synth-units`` ran on an earlier copy of the tree, in which
the uplink units were wired but their RTL was still changing, so its table
differs from the full-size one in those units as well.

.. list-table:: make synth, full size
   :header-rows: 1

   * - figure
     - value
   * - standard cells
     - 260,292
   * - standard-cell area
     - 34,136.1 um2
   * - macro area
     - 537,305.1 um2
   * - rotator instances (four data, four enable)
     - 8
   * - rotator area
     - 1,959.4 um2
   * - rotator share (limit under 15%)
     - 5.74%
   * - worst setup slack at WC
     - +542.9 ps
   * - worst hold slack at WC
     - +17.2 ps
   * - worst setup slack at BC
     - +890.2 ps
   * - worst hold slack at BC
     - -42.6 ps

The worst setup path is the APB read multiplexer from ``paddr_i`` to
``prdata_o``, which sits between the 30% input and output budgets. The worst
path between flops has +644.8 ps. It runs from the scheduler's section-done
register through the egress framer and the UL contexts into the combiner
intake and back into a context's pending bits. The worst hold paths at BC
run from the UL buffer's write data register into its bank macros. Hold
before clock tree synthesis is reported but not checked, because hold is
repaired in layout.

Units
~~~~~

The unit table counts standard cells and their area with every module below
the unit, macros excluded, and the flops among those cells. The largest flop
array is the widest register of the unit as elaborated, counted over all its
fields and unpacked elements, or an inferred memory that the flow maps to
flops. The SRAM banks are macros and do not count. ``make synth`` prints the
table at full size. ``make synth-units`` synthesizes the same block at
``MAX_PRB_P = 64``, prints the table again and checks every layout unit
against 40,000 cells (see Layout). Only the corner-turn buffers depend on the
carrier.

.. list-table:: Units at full size (make synth, ``MAX_PRB_P = 275``)
   :header-rows: 1

   * - unit
     - cells
     - area (um2)
     - flops
     - largest flop array (bits)
   * - ``mfh_ctb`` (``u_dl_ctb``)
     - 45,411
     - 5,589.0
     - 5,241
     - ``u_rdbuf.mem_q``, 3,078
   * - ``mfh_ctb`` (``u_ul_ctb``)
     - 40,039
     - 5,033.5
     - 5,216
     - ``u_rdbuf.mem_q``, 3,078
   * - ``mfh_timebase`` (``u_timebase``)
     - 38,143
     - 4,931.8
     - 5,015
     - ``ring_instant_q``, 2,560
   * - ``mfh_ingress`` (``u_ingress``)
     - 9,651
     - 2,168.7
     - 4,499
     - ``beat_data_q``, 2,076
   * - ``mfh_sect_table`` (``u_sect_table``)
     - 25,941
     - 3,353.2
     - 3,833
     - ``received_q``, 1,728
   * - ``mfh_playout`` (``u_playout``)
     - 3,137
     - 459.0
     - 629
     - ``pre_data_q``, 512
   * - ``mfh_regs`` (``u_regs``)
     - 33,980
     - 4,323.7
     - 4,105
     - ``shadow_q``, 1,316
   * - ``mfh_ul_ctx`` (``u_ul_ctx``)
     - 11,320
     - 1,699.5
     - 2,251
     - ``u_intake.beat_data_q``, 512
   * - ``mfh_ul_sched`` (``u_ul_sched``)
     - 35,626
     - 4,113.0
     - 2,359
     - ``progress_q``, 576
   * - ``mfh_pacer`` (``u_pacer``)
     - 915
     - 105.8
     - 18
     - ``bucket_q``, 18
   * - ``mfh_egress`` (``u_egress``)
     - 16,067
     - 2,351.8
     - 3,275
     - ``out_data_q``, 1,536
   * - ``mfh_top`` own logic
     - 62
     - 7.2
     - 2
     - ``u_rst_sync.sync_q``, 2
   * - whole block
     - 260,292
     - 34,136.1
     - 36,443
     - largest above

.. list-table:: Units at the layout size (make synth-units, ``MAX_PRB_P = 64``)
   :header-rows: 1

   * - unit
     - cells
     - area (um2)
     - flops
     - largest flop array (bits)
   * - ``mfh_ctb`` (``u_dl_ctb``)
     - 44,417
     - 5,529.6
     - 5,153
     - ``u_rdbuf.mem_q``, 3,078
   * - ``mfh_ctb`` (``u_ul_ctb``)
     - 37,757
     - 4,875.1
     - 5,118
     - ``u_rdbuf.mem_q``, 3,078
   * - ``mfh_timebase`` (``u_timebase``)
     - 37,731
     - 4,912.9
     - 5,015
     - ``ring_instant_q``, 2,560
   * - ``mfh_ingress`` (``u_ingress``)
     - 9,772
     - 2,172.6
     - 4,499
     - ``beat_data_q``, 2,076
   * - ``mfh_sect_table`` (``u_sect_table``)
     - 25,746
     - 3,381.2
     - 3,833
     - ``received_q``, 1,728
   * - ``mfh_playout`` (``u_playout``)
     - 3,137
     - 459.0
     - 629
     - ``pre_data_q``, 512
   * - ``mfh_regs`` (``u_regs``)
     - 33,980
     - 4,323.7
     - 4,105
     - ``shadow_q``, 1,316
   * - ``mfh_ul_ctx`` (``u_ul_ctx``)
     - 12,480
     - 1,812.0
     - 2,251
     - ``u_intake.beat_data_q``, 512
   * - ``mfh_ul_sched`` (``u_ul_sched``)
     - 35,718
     - 4,114.1
     - 2,361
     - ``progress_q``, 576
   * - ``mfh_pacer`` (``u_pacer``)
     - 779
     - 89.1
     - 18
     - ``bucket_q``, 18
   * - ``mfh_egress`` (``u_egress``)
     - 16,327
     - 2,348.6
     - 3,263
     - ``out_data_q``, 1,536
   * - ``mfh_top`` own logic
     - 62
     - 7.2
     - 2
     - ``u_rst_sync.sync_q``, 2
   * - whole block
     - 257,906
     - 34,025.1
     - 36,247
     - largest above

Every unit keeps its largest flop array under 4,096 bits. The widest is the
read buffer of each corner-turn buffer (six entries of 513 bits, 3,078 bits).

Flagged paths
~~~~~~~~~~~~~

Two sums were flagged as possibly tight at 320 MHz: the three-term add of
``PLAYOUT_ADVANCE``, ``RX_EARLY`` and the step holdoff into ``align_offset_q``
in the symbol generator, and ``drain_q = 50 x bytes_q`` (three shifted terms)
in the configuration check. ``syn/paths.tcl`` times the worst setup path at
WC into each of these registers, into every flop of the two modules, and
from the operands' registers alone. It also times the worst path between any
two flops of the block, and ``make synth`` prints the results. The flow keeps
register names on the flop instances, which is how the endpoints are found.

.. list-table:: Setup slack at WC after synthesis (make synth)
   :header-rows: 1

   * - endpoint
     - worst path starts at
     - slack
     - margin of 3,125 ps
   * - any flop of ``u_timebase/u_gen`` (``period_less_one_q``)
     - ``u_regs`` pending set
     - +1,904.3 ps
     - 61%
   * - ``u_gen/align_offset_q`` (three-term add)
     - ``u_regs`` active set
     - +2,060.8 ps
     - 66%
   * - ``u_gen/dividend_q``
     - ``u_gen/align_time_q``
     - +2,131.8 ps
     - 68%
   * - any flop of ``u_regs/u_check`` (``term_q``)
     - ``u_check/index_q``
     - +1,842.5 ps
     - 59%
   * - ``u_check/bytes_q``
     - ``u_check/index_q``
     - +1,926.0 ps
     - 62%
   * - ``u_check/drain_q``, any start
     - ``u_check/index_q``
     - +1,851.1 ps
     - 59%
   * - ``u_check/drain_q`` from ``u_check/bytes_q`` (50 x bytes)
     - ``u_check/bytes_q``
     - +1,944.5 ps
     - 62%

Both sums leave about 60% of the period, well above the 10% margin below
which they would have been pipelined, so neither was changed. The three-term
add reaches its register after 980 ps. The worst paths into the
configuration check come from the symbol index through the offset table
multiplexer and the rule compare into the register enables, not from its
sums. These are ideal-wire figures, and placement will add wire delay.

Layout
------

``make pnr`` lays the block out unit by unit at ``MAX_PRB_P = 64``, from the
same ``syn/config.mk`` and ``syn/constraints.sdc`` as ``make synth``. The whole
block has 257,906 cells at 64 PRBs (``make synth-units``), because only the
macros shrink with the carrier, and a layout is held to 40,000 cells. Every
instance in ``PNR_UNITS`` (``syn/syn.mk``) is laid out alone as its own top,
with the parameters it has in ``mfh_top``, in a work folder of its own
(``build/pnr/<instance>``). ``make pnr-<instance>`` runs one unit and ``make
pnr`` runs them all, one at a time, and prints one line per unit. For each
unit ``syn/report.py`` checks the synthesized cell count against 40,000, the
router's DRC count, that every signal net has wires, and the setup and hold
slack at both corners with extracted parasitics. ``make synth-units`` fails
when a unit of the block is in no layout unit, or when a unit laid out at
the block's own size has 40,000 cells or more.

The downlink buffer keeps 44,417 cells at 64 PRBs, because its bank
multiplexers, pipeline registers and read buffer do not depend on the
carrier. It is therefore laid out with ``LANES_P = 8`` (8 banks per slot and
8 layers, 72 macros), where it has 21,855 cells (``make
pnr-synth-u_dl_ctb``). The uplink buffer is the same module and is laid out
with all 16 lanes, so the 16-lane rotators and bank paths are still covered.

.. list-table:: Layout units at 64 PRBs
   :header-rows: 1

   * - instance
     - module and parameters
     - cells
     - measured by
   * - ``u_dl_ctb``
     - ``mfh_ctb``, ``SLOTS = 3``, ``WRITE_ROWS = 1``, ``LANES_P = 8``
     - 21,855
     - ``make pnr-synth-u_dl_ctb``
   * - ``u_ul_ctb``
     - ``mfh_ctb``, ``SLOTS = 2``, ``WRITE_ROWS = 0``
     - 37,757
     - ``make synth-units``
   * - ``u_timebase``
     - ``mfh_timebase``
     - 37,731
     - ``make synth-units``
   * - ``u_ingress``
     - ``mfh_ingress``
     - 9,772
     - ``make synth-units``
   * - ``u_sect_table``
     - ``mfh_sect_table``
     - 25,746
     - ``make synth-units``
   * - ``u_playout``
     - ``mfh_playout``
     - 3,137
     - ``make synth-units``
   * - ``u_regs``
     - ``mfh_regs``
     - 33,980
     - ``make synth-units``
   * - ``u_ul_ctx``
     - ``mfh_ul_ctx``
     - 12,480
     - ``make synth-units``
   * - ``u_ul_sched``
     - ``mfh_ul_sched``
     - 35,718
     - ``make synth-units``
   * - ``u_pacer``
     - ``mfh_pacer``
     - 779
     - ``make synth-units``
   * - ``u_egress``
     - ``mfh_egress``
     - 16,327
     - ``make synth-units``

The top level's own logic (the reset synchronizer and 62 cells in all) is
not laid out. Paths between units are timed in a unit's layout only against
the port budgets of the shared constraints, 30% of the period on each side,
so a path that crosses a unit combinationally gets 40% of the period there.
The worst path between flops in ``make synth`` crosses the egress framer and
the UL contexts that way. The gate-level run of the netlist from X in Icarus
has not been run.

Floorplan
~~~~~~~~~

Every unit is placed at 40% core utilization with a square core, except the
two buffers, which are placed at 25% (``PNR_FLOOR_<instance>`` in
``syn/syn.mk``) because their area is mostly macros and the halos around
them. Macros are placed by the flow's macro placer with a 5 um halo
(``MACRO_PLACE_HALO``). The platform starts the standard-cell rows 2 um from
every macro, so a 5 um halo leaves 6 um of rows in each channel between two
banks.

Hold at clock tree synthesis
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The first layout of the downlink buffer at ``LANES_P = 8`` (72
``fakeram7_256x32`` macros) stopped in clock tree synthesis in the same way
as the earlier 16-lane run. Hold repair reached its buffer limit after 5,545
buffers with -469.4 ps left. Before repair 2,479 endpoints failed hold, the
worst by -541.2 ps at BC, and 2,051 of the failing endpoints at BC were
macro input pins.

The cause was the floorplan, not the constraints. With a 2 um halo the macro
placer packed the banks 4 um apart, and because the rows stop 2 um short of
every macro, there was no row between two banks. The clock tree builds a
separate tree for the macro clock pins, and detailed placement after clock
tree synthesis had to move its leaf buffers out of the macro arrays, up to
183 um. The clock then reached the inner macros over long unbuffered wires
(1,185 ps slew), at up to 998 ps at BC, while the flops that drive the bank
pins were clocked at about 390 ps. The path from those flops to the macro
pins is a register and one gate (about 140 ps), against the macros' 50 ps
hold time and 50 ps of clock uncertainty, so it passes when the two clocks
are balanced but fails by the skew when they are not.

We widened the macro halo from 2 um to 5 um and lowered the buffers' core
utilization from 40% to 25% so that the wider channels fit. No cell then moved
more than 7.1 um in detailed placement after clock tree synthesis. Before
repair the worst macro pin was at -84.3 ps at BC, and the remaining failures
were mostly input paths. Laid out alone, a unit's clock port is the root of
its own tree, and its flops are clocked 468 to 607 ps after it at BC and 680
to 864 ps at WC (after repair, with placement parasitics), which is more than
the 312.5 ps minimum input delay. Inside ``mfh_top`` the neighbour that drives
the port shares the clock tree, so these violations are pessimistic. We kept
the minimum input delays as they are and let hold repair fix them. Repair at
clock tree synthesis fixed all 1,137 failing endpoints with 3,996 buffers
(worst hold after repair +0.04 ps), so the input paths of each unit carry hold
buffers that the block would not need. Setup slack after clock tree synthesis
was +224.8 ps.

The timebase has no macros. Its clock tree has 185 to 217 ps of latency at
BC, and repair fixed 549 hold endpoints on its input paths (worst -47.8 ps
before repair) with 783 buffers.

Results
~~~~~~~

``make pnr-<instance>`` prints one line for its unit, and ``make pnr-table``
prints the same line for every unit that has finished and fails while any unit
has not. Both take the figures from ``6_final_timing.rpt`` (written by
``syn/timing.tcl`` from the routed design with extracted parasitics and the
propagated clock) and the router's DRC count, and fail on a missing report or
section and on an unparsed summary line. Cells are the standard cells without
fillers, decaps and tap cells. Utilization is the area of those cells and the
macros over the core area. A unit passes with no router DRC violation, no
unrouted net and no negative setup or hold slack at WC and BC.

No unit has finished layout yet. The table gives where each run stands and
the figures of its last completed stage, from the flow's own metrics with
placement or global-route parasitics. They are not the release figures,
which come from the routed design.

.. list-table:: Layout runs at 64 PRBs
   :header-rows: 1

   * - instance
     - make target
     - commit
     - last completed stage
     - core (um2)
     - setup / hold slack at that stage
     - hold buffers (CTS, global route)
   * - ``u_timebase``
     - ``make pnr-u_timebase``
     - 2c17b4c (report script 62483e8)
     - global route, detailed route running
     - 12,206.7
     - +860.2 / +0.2 ps
     - 783, 6
   * - ``u_dl_ctb``
     - ``make pnr-u_dl_ctb``
     - 240c6c9
     - global route, detailed route stopped
     - 112,127.2
     - +314.4 / +0.2 ps
     - 3,996, 67
   * - ``u_ul_ctb``
     - ``make pnr-u_ul_ctb``
     - 4117ebe
     - started
     -
     -
     -

The slack at a stage is the worst over both corners. We stopped the detailed
route of the downlink buffer after 35 minutes, at 9.0 GB and rising, because
it and the timebase's route (11.1 GB) left 2 GB free on the shared machine.
It resumes from global route with ``make pnr-u_dl_ctb``. The other units
(``u_sect_table``, ``u_regs``, ``u_ingress``, ``u_ul_ctx``, ``u_playout``,
``u_pacer``, ``u_ul_sched`` and ``u_egress``) have not been laid out.

Mutation testing
----------------

``dv/mutants/mutants.tsv`` holds 30 deliberate one-line faults, 5 per unit and
15 each in control logic and datapath. ``dv/mutants/draw.py`` drew the lines
once, with one seeded ``shuf`` over every candidate line of the units, and
picked each fault from a fixed list of operators:

- invert a condition
- swap ``==`` and ``!=``, or ``<`` and ``<=``
- turn ``+ 1`` into ``- 1`` and back
- drop one term of an ``&&`` or ``||``
- replace a constant
- swap the two low bits of a part select, or reverse the bits of a copied value
- hold an enable at all zeros or all ones

Candidate lines are the simulated design logic. Assertions, parameter checks,
reset conditions, reset values of data registers, initial blocks and code
under ``SYNTHESIS`` are left out. A line counts as control when it is a
condition or when the name it assigns ends in a control word (``valid``,
``state``, ``count`` and the like), and as datapath otherwise. Every drawn
fault was linted at ``mfh_top`` before it was accepted.

``dv/mutants/run.py`` applies each fault to a copy of the repository in
``build/mutants/<id>/`` and runs the unit's own test target there, with the
testbench C++ built at ``-O0``, because the build is nearly all of a run
and the tests simulate for seconds. A mutant is killed when a test that
passes without it fails, or when the simulation stops on an assertion or the cycle
watchdog. A build error, a wall-clock time-out or a missing line is never a
kill. The unmutated copy runs first, and a unit whose tests fail there has
its mutants reported as not run. ``make mutants`` runs the units listed in
``MUTANT_UNITS`` and fails on any survivor that is not waived in
``dv/mutants/waivers.tsv`` (two at most, each with a reason).

.. list-table:: Mutant runs (``python3 dv/mutants/run.py --jobs 2 --units ...``)
   :header-rows: 1

   * - unit
     - rows
     - test target
     - outcome
     - caught by
   * - playout
     - m21 to m25
     - ``test-playout``
     - 5 killed
     - m21, m23 and m25 by failing tests (11 to 15 of them each), m22 by the
       ``OnePlayout`` assertion and m24 by ``ReadPlayingSlot``
   * - ingress
     - m11 to m15
     - ``test-ingress``
     - 5 killed
     - m11 to m14 by failing tests (5 to 15 each), m15 by the
       ``LanesInPacket`` assertion
   * - section table
     - m16 to m20
     - ``test-ingress``
     - 5 killed
     - m16, m17, m18 and m20 by failing tests (2 to 15 each), m19 by the
       ``ReceivedWithinCount`` assertion
   * - corner-turn buffer
     - m01 to m05
     - ``test-ctb``
     - 5 killed
     - m01 and m02 by failing tests (13 and 7 of them), m03 by the
       ``AdvanceFromFill`` assertion, m04 by ``PointerInRange`` and m05 by
       the RAM wrapper's ``AddrInRange``
   * - timebase
     - m06 to m10
     - ``test-timebase``
     - 5 killed
     - m07 to m10 by failing tests, m06 by the divider's
       ``DivRemainderBelowDivisor`` assertion
   * - registers
     - m26 to m30
     - ``test-timebase``
     - 4 killed, 1 equivalent
     - m26, m27 and m28 by configuration-check assertions
       (``CheckMulOverlap``, ``CheckDivOwner``,
       ``CheckDivIdleCount``), m30 by ``regs_reset_values`` and
       ``regs_read_write``. m29 survived and is proved equivalent, see below.

Mutant m29 sets the default of the multiplier operand ``mul_a`` in
``mfh_cfg_check`` to all ones. The operand register takes ``mul_a`` only when
``mul_start`` is set, and every sequencer state that sets ``mul_start`` also
assigns ``mul_a``, so the default never reaches a register.
``dv/mutants/equivalent/m29.eqy`` proves this with eqy (sby strategy, depth 2,
on partitions cut at the matched registers, with ``mul_a`` and ``mul_start``
left unmatched). ``run.py`` runs the proof for a survivor that has one and
reports it as equivalent only when eqy passes. No mutant is waived.

Each run builds the testbench once for the unmutated copy and once per
mutant, and the build is nearly all of its time. With two runs at once the
rows took 2 minutes for the play-out, 3.5 minutes for the ingress and section
table, 9 minutes for the corner-turn buffer and 11.5 minutes for the timebase
and registers, plus 3.5 minutes for the m29 proof.
