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
input delay is 30 ps, the fastest launch of a neighbour's flop (Port hold,
under Layout), and the minimum output delay is zero.
Before placement the synchronized reset is a single unbuffered net to every
flop, so paths launched by the reset synchronizer are excluded until clock
tree synthesis (``syn/reset_timing.tcl``).

We ran ``make synth`` on the release RTL with every unit wired in
``mfh_top``, so all four data rotators and their four enable rotators are
live. The whole target took about 20 minutes on 2 cores of a machine shared
with two layout runs. ``make synth-units`` ran on the same RTL.

.. list-table:: make synth, full size
   :header-rows: 1

   * - figure
     - value
   * - standard cells
     - 263,987
   * - standard-cell area
     - 34,635.9 um2
   * - macro area
     - 537,305.1 um2
   * - rotator instances (four data, four enable)
     - 8
   * - rotator area
     - 1,956.7 um2
   * - rotator share (limit under 15%)
     - 5.65%
   * - worst setup slack at WC
     - +542.9 ps
   * - worst hold slack at WC
     - -4.7 ps
   * - worst setup slack at BC
     - +890.2 ps
   * - worst hold slack at BC
     - -12.6 ps

The worst setup path is the APB read multiplexer from ``paddr_i`` to
``prdata_o``, which sits between the 30% input and output budgets. The worst
path between flops has +1,599.0 ps and starts in the scheduler's deadline
sorter (``u_sort.index_q``). The worst hold paths at BC run from the UL
buffer's write data register into its bank macros. Hold before clock tree
synthesis is reported but not checked, because hold is repaired in layout.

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
carrier. In the table at the layout size the configuration check has a row of
its own, because it is laid out as a unit of its own, and the registers' row
leaves it out.

.. list-table:: Units at full size (make synth, ``MAX_PRB_P = 275``)
   :header-rows: 1

   * - unit
     - cells
     - area (um2)
     - flops
     - largest flop array (bits)
   * - ``mfh_ctb`` (``u_dl_ctb``)
     - 45,260
     - 5,577.1
     - 5,241
     - ``u_rdbuf.mem_q``, 3,078
   * - ``mfh_ctb`` (``u_ul_ctb``)
     - 39,908
     - 5,025.7
     - 5,216
     - ``u_rdbuf.mem_q``, 3,078
   * - ``mfh_timebase`` (``u_timebase``)
     - 38,208
     - 4,940.9
     - 5,015
     - ``ring_instant_q``, 2,560
   * - ``mfh_ingress`` (``u_ingress``)
     - 9,665
     - 2,166.7
     - 4,499
     - ``beat_data_q``, 2,076
   * - ``mfh_sect_table`` (``u_sect_table``)
     - 25,871
     - 3,344.9
     - 3,833
     - ``received_q``, 1,728
   * - ``mfh_playout`` (``u_playout``)
     - 3,507
     - 509.1
     - 682
     - ``pre_data_q``, 512
   * - ``mfh_regs`` (``u_regs``)
     - 41,475
     - 5,133.1
     - 4,373
     - ``shadow_q``, 1,316
   * - ``mfh_ul_ctx`` (``u_ul_ctx``)
     - 13,926
     - 2,013.0
     - 2,523
     - ``u_intake.beat_data_q``, 512
   * - ``mfh_ul_sched`` (``u_ul_sched``)
     - 27,879
     - 3,420.4
     - 2,457
     - ``progress_q``, 576
   * - ``mfh_pacer`` (``u_pacer``)
     - 1,010
     - 121.5
     - 36
     - ``kept_q``, 18
   * - ``mfh_egress`` (``u_egress``)
     - 17,209
     - 2,375.8
     - 3,141
     - ``out_data_q``, 1,536
   * - ``mfh_top`` own logic
     - 69
     - 7.6
     - 2
     - ``u_rst_sync.sync_q``, 2
   * - whole block
     - 263,987
     - 34,635.9
     - 37,018
     - largest above

.. list-table:: Units at the layout size (make synth-units, ``MAX_PRB_P = 64``)
   :header-rows: 1

   * - unit
     - cells
     - area (um2)
     - flops
     - largest flop array (bits)
   * - ``mfh_ctb`` (``u_dl_ctb``)
     - 44,570
     - 5,538.1
     - 5,153
     - ``u_rdbuf.mem_q``, 3,078
   * - ``mfh_ctb`` (``u_ul_ctb``)
     - 37,860
     - 4,880.8
     - 5,118
     - ``u_rdbuf.mem_q``, 3,078
   * - ``mfh_timebase`` (``u_timebase``)
     - 38,208
     - 4,940.9
     - 5,015
     - ``ring_instant_q``, 2,560
   * - ``mfh_ingress`` (``u_ingress``)
     - 9,665
     - 2,166.7
     - 4,499
     - ``beat_data_q``, 2,076
   * - ``mfh_sect_table`` (``u_sect_table``)
     - 25,871
     - 3,344.9
     - 3,833
     - ``received_q``, 1,728
   * - ``mfh_playout`` (``u_playout``)
     - 3,507
     - 509.1
     - 682
     - ``pre_data_q``, 512
   * - ``mfh_regs`` (``u_regs``), without the check
     - 20,595
     - 2,778.6
     - 3,374
     - ``shadow_q``, 1,316
   * - ``mfh_cfg_check`` (``u_check``, inside ``u_regs``)
     - 20,007
     - 2,264.0
     - 999
     - ``span_q``, 99
   * - ``mfh_ul_ctx`` (``u_ul_ctx``)
     - 13,926
     - 2,013.0
     - 2,523
     - ``u_intake.beat_data_q``, 512
   * - ``mfh_ul_sched`` (``u_ul_sched``)
     - 28,177
     - 3,425.3
     - 2,457
     - ``progress_q``, 576
   * - ``mfh_pacer`` (``u_pacer``)
     - 1,010
     - 121.5
     - 36
     - ``kept_q``, 18
   * - ``mfh_egress`` (``u_egress``)
     - 17,209
     - 2,375.8
     - 3,141
     - ``out_data_q``, 1,536
   * - ``mfh_top`` own logic
     - 69
     - 7.6
     - 2
     - ``u_rst_sync.sync_q``, 2
   * - whole block
     - 260,674
     - 34,366.3
     - 36,832
     - largest above

Every unit keeps its largest flop array under 4,096 bits. The widest is the
read buffer of each corner-turn buffer (six entries of 513 bits, 3,078 bits).

Flagged paths
~~~~~~~~~~~~~

Two sums were flagged as possibly tight at 320 MHz: the three-term add of
``PLAYOUT_ADVANCE``, ``RX_EARLY`` and the step holdoff into ``align_offset_q``
in the symbol generator, and ``drain_q``, 25 x ``bytes_q`` in three shifted
terms, in the configuration check. ``syn/paths.tcl`` times the worst setup path at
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
   * - any flop of ``u_timebase/u_gen``
     - ``u_regs`` pending set
     - +1,896.1 ps
     - 61%
   * - ``u_gen/align_offset_q`` (three-term add)
     - ``u_regs`` active set
     - +1,931.0 ps
     - 62%
   * - ``u_gen/dividend_q``
     - ``u_gen/slot_start_q``
     - +2,018.4 ps
     - 65%
   * - any flop of ``u_regs/u_check``
     - ``u_check/index_q``
     - +1,706.1 ps
     - 55%
   * - ``u_check/bytes_q``
     - ``u_check/overhead_bytes_q``
     - +1,827.2 ps
     - 58%
   * - ``u_check/drain_q``, any start
     - ``u_check/bytes_q``
     - +1,839.7 ps
     - 59%
   * - ``u_check/drain_q`` from ``u_check/bytes_q`` (25 x bytes)
     - ``u_check/bytes_q``
     - +1,839.7 ps
     - 59%

Both sums leave more than half of the period, well above the 10% margin
below which they would have been pipelined, so neither was changed. The
drain sum takes 25 x bytes in one cycle and multiplies by 513 in the next,
for the check's cycle of 3.125 x 513 / 512 ns. The worst path into the
configuration check runs from the symbol index through the offset table
multiplexer into the span registers, not through its sums. These are
ideal-wire figures, and placement will add wire delay.

Paths between units
~~~~~~~~~~~~~~~~~~~

``make pnr`` lays out each unit alone with 30% of the period budgeted on
every port, which holds only while no path between flops runs
combinationally through a unit from one neighbour to another, or back to
the same one. ``make synth-paths`` finds every such path on the RTL. Yosys
reads the design through slang with ``SYNTHESIS`` defined and the RAM
macros as black boxes, keeps each instance in ``PNR_UNITS`` as a module of
its own with everything below it flattened, maps every gate to a
fine-grained cell and writes the netlist as JSON. ``syn/unit_paths.py`` then
finds, bit by bit, which outputs of each unit depend combinationally on
which of its inputs, and chains these feed-throughs through the wiring of
``mfh_top``. A path is counted when it leaves a unit output driven by a flop
or a macro, passes at least one feed-through of another unit and ends at an
input that reaches a flop or a macro. Paths that start or end at the
block's own ports are not counted. The target prints one line per
feed-through with the units on either side, writes every path to
``build/paths/unit_paths.rpt`` and fails on any path, and on a netlist it
cannot read (an unknown cell type, a combinational loop, a missing unit).
It takes about two minutes and 1 GB.

.. list-table:: make synth-paths
   :header-rows: 1

   * - tree
     - feed-throughs between units
     - paths through two or more boundaries
   * - before the changes below
     - 95
     - 198
   * - after the uplink changes
     - 39
     - 65
   * - now, after the downlink changes
     - 0
     - 0

The first run found these feed-throughs, listed by unit and input.

.. list-table:: Feed-throughs found by the first run
   :header-rows: 1

   * - unit
     - input
     - outputs
     - driven by
     - loads
     - now
   * - ``u_ul_sched``
     - ``pace_ok_i``, ``pkt_ready_i``, ``ctx_i``, ``block_time_i``,
       ``cfg_active_i``, ``cfg_derived_i``
     - ``pkt_valid_o``, ``pkt_o``, ``sect_done_o``, ``pace_take_o``,
       ``late_o``
     - pacer, egress, UL contexts, timebase, registers
     - egress, pacer, UL contexts, registers
     - registered
   * - ``u_pacer``
     - ``frame_bytes_i``, ``rate_i``, ``overhead_i``
     - ``ok_o``
     - scheduler, registers
     - scheduler
     - registered
   * - ``u_egress``
     - ``pkt_valid_i``, ``pkt_i``, ``ctx_i``, ``rd_ready_i``,
       ``rd_data_valid_i``
     - ``busy_o``, ``pkt_ready_o``, ``rd_valid_o``
     - scheduler, UL contexts, UL buffer
     - UL contexts, scheduler, UL buffer
     - registered
   * - ``u_ul_ctx``
     - ``busy_i``
     - ring release and advance
     - scheduler, egress
     - UL buffer
     - registered
   * - ``u_ul_ctx``
     - ``st_req_i``
     - ``desc_rd_ready_o``
     - ingress
     - scheduler
     - removed
   * - ``u_ul_ctx``
     - ``ring_alloc_slot_i``, ``slot_state_i``, ``ev_abandon_i``
     - ring requests, column writes, ``ring_abandon_o``
     - UL buffer, timebase
     - UL buffer
     - removed
   * - ``u_timebase``
     - ``enable_i``
     - every ``ev_*`` output
     - registers
     - DL and UL buffers, section table, play-out, UL contexts,
       registers
     - moved to ``mfh_top``
   * - ``u_dl_ctb``
     - ``alloc_i``, ``abandon_i``
     - ``alloc_ok_o``, ``abandoned_o``
     - timebase
     - section table, UL contexts, registers
     - removed
   * - ``u_sect_table``
     - ``slot_state_i``
     - ``dl_ctx_o``
     - DL buffer
     - ingress
     - removed
   * - ``u_playout``
     - ``ev_prefetch_i``, ``ev_playout_i``, ``ev_abandon_i``,
       ``slot_state_i``, ``slot_symbol_i``, ``rd_data_valid_i``
     - ring advance and release, ``play_start_o``, ``rd_data_ready_o``,
       ``abandoned_o``
     - timebase, DL buffer
     - DL buffer, section table, registers
     - registered

The uplink paths were removed as follows. The rules are in the uplink
unit interfaces of ``doc/interface.rst``.

- The scheduler decides a start from its registered inputs and reports
  it, the end of a section, a drop and the pacer's take in the next cycle,
  all from registers. It never starts in the cycle after a start.
- The pacer keeps the bucket for both outcomes of the offered packet and
  gives the scheduler the registered bucket. The scheduler makes the
  comparison with the charge itself.
- The egress gives a registered ready, issues the first read two cycles
  after the start and writes each beat straight into its output entries,
  so the first beat still leaves on ``t + 8``. It checks a frame's slot
  one cycle late. The buffer drops the one read that can follow a
  release and returns zero for it.
- The UL contexts register the busy bits, acknowledge a held descriptor
  read from a register, follow the ring's pointer, take a slot's FULL state
  from their own contexts and no longer hold ring requests back for an
  abandon. The UL ring takes the abandon as the DL ring does, not through
  the contexts.

Two downlink feed-throughs were removed without changing any cycle. The DL
ring gives whether an allocation would be taken and how many slots an
abandon would take from its registers, and ``mfh_top`` combines these with
the timebase's events as the ring does. The ingress applies the slot state
to the section table's contexts itself.

With these changes ``make test-top`` still drains the full UL symbol in
5,319 cycles at MTU 9,000 and 5,618 at MTU 1,500 (limit 5,677), and the
fullest 1 us window of the pacer tests is 99.9% of its limit.

The downlink paths were removed as follows, and no cycle seen at the ports
has moved. The rules are in the downlink unit interfaces of
``doc/interface.rst``.

- The timebase gives its events and its abandon from its registers without
  the stop. ``mfh_top`` forms the stop as the timebase's running flag and
  not ``CTRL.ENABLE``, raises the abandon with it and clears the valid of
  the window-open and window-close events, so the abandon cycle of a stop
  is still ``w + 2``.
- The prefetch and play-out trackers of the timebase compare the block time
  one cycle further ahead and announce their events two cycles before the
  instant. Their hold is that of the next cycle. The other trackers and the
  generator are unchanged, and the early trackers never hold more entries
  than the start tracker (``EarlyWithinStart``), so the schedule ring fills
  as before.
- The play-out decides its ring requests, the section table's start, its
  refusal count and the read buffer's pop one cycle ahead, from its own
  next state, the announced events and the ring state, and drives them
  from registers. From its play-out instant a symbol takes a beat in every
  cycle (``BeatFeed``), so its last load and the release of its slot are
  known a cycle ahead. A slot that is RECEIVING with the prefetched symbol
  cannot change between the lookup and the prefetch event, except by the
  play-out itself or by an abandon, which cancels the decision.
- A cleared ``CTRL.ENABLE`` is known only in the cycle in which it
  abandons, so it can meet a request decided the cycle before. The ring
  already ignores requests while ``ev_abandon`` is seen. ``mfh_top`` drops
  the section table's start and the refusal count in that cycle, and the
  play-out drops a first beat that it popped for a play-out start cancelled
  that way.

The glue that ``mfh_top`` keeps between units is the stop (an AND, an OR and
two ANDs on the event valids), the DL allocation answer and abandon count, and
the masking of the start and the refusal count (two ANDs), about a dozen gates
besides the abandon-count adder that was already there. It is not in any
layout unit, and it lies on paths that start at a flop of the timebase, the
registers or the play-out and end at a flop of the next unit.

With these changes ``make synth-paths`` finds no feed-through between units
and no path through two or more boundaries, and passes. ``make test JOBS=2``
passed (265 tests, 81 of them top-level) and so did ``make formal JOBS=2``
(12 tasks), the play-out proof with the harness changes given under Formal
proofs. Registering the play-out's decisions costs it 53 flops, and ``make
synth`` (Synthesis, above) still shows +542.9 ps of setup slack at WC.

Time-sync core
~~~~~~~~~~~~~~

``make synth-ts`` synthesizes ``mfh_ts_top`` whole, from ``rtl/mfh_ts_top.f``
and the same ``syn/config.mk`` and ``syn/constraints.sdc``, and times it at
both corners with ``syn/timing.tcl``. ``syn/report.py core`` prints the unit
table and the figures below, and fails on negative setup slack at WC, a flop
array over 4,096 bits, a latch or a figure it cannot read. The core has no
macros. Its units are kept as modules of their own, as in ``mfh_top``.

We ran ``make synth-ts SYN_CORES=2`` on the release RTL of the core, with
the merge's close of a cut frame and the servo's enable rule, beside two
layout runs and several test runs. The figures below are from that run.
Hold is reported with ideal clocks and is repaired in layout.

.. list-table:: make synth-ts
   :header-rows: 1

   * - figure
     - value
   * - standard cells
     - 72,476
   * - standard-cell area
     - 10,404.3 um2
   * - flops
     - 11,900
   * - worst setup slack at WC
     - +612.3 ps
   * - worst hold slack at WC
     - -15.4 ps
   * - worst setup slack at BC
     - +923.2 ps
   * - worst hold slack at BC
     - -5.9 ps

.. list-table:: Units of the time-sync core (make synth-ts)
   :header-rows: 1

   * - unit
     - cells
     - area (um2)
     - flops
     - largest flop array (bits)
   * - ``mfh_ts_phc`` (``u_phc``)
     - 8,625
     - 1,081.0
     - 629
     - ``group_q``, 192
   * - ``mfh_ts_proto`` (``u_proto``)
     - 7,106
     - 1,349.4
     - 2,389
     - ``sample_q``, 354
   * - ``mfh_ts_regs`` (``u_regs``)
     - 14,017
     - 1,949.6
     - 2,327
     - ``cfg_q``, 812
   * - ``mfh_ts_rx`` (``u_rx``)
     - 9,869
     - 1,492.2
     - 1,989
     - ``record_hdr_q``, 480
   * - ``mfh_ts_servo`` (``u_servo``)
     - 23,697
     - 3,167.8
     - 2,861
     - ``queue_q``, 708
   * - ``mfh_ts_tx`` (``u_tx``)
     - 8,747
     - 1,315.0
     - 1,699
     - ``out_data_q``, 512
   * - ``mfh_ts_top`` (own logic)
     - 415
     - 49.4
     - 6
     - ``u_rst_sync.sync_q``, 2

As in ``mfh_top``, the worst setup path is the APB read multiplexer of the
registers, from ``paddr_i`` to ``prdata_o`` between the 30% port budgets. The
PHC's count and step loop, with the epoch and ``STEP_EN`` checks of the
servo's step in its step select, closes on its own with +1,372.8 ps into the
seconds and +1,475.4 ps into the nanoseconds at WC. We read these two
figures with a one-off OpenSTA query, which is not part of the target, from
the netlist of an earlier run whose PHC RTL is the same.

Layout
------

``make pnr`` lays the block out unit by unit at ``MAX_PRB_P = 64``, from the
same ``syn/config.mk`` and ``syn/constraints.sdc`` as ``make synth``. The whole
block has 260,674 cells at 64 PRBs (``make synth-units``), because only the
macros shrink with the carrier, and a layout is held to 40,000 cells. Every
instance in ``PNR_UNITS`` (``syn/syn.mk``) is laid out alone as its own top,
with the parameters it has in ``mfh_top``, in a work folder of its own
(``build/pnr/<instance>``). ``make pnr-<instance>`` runs one unit and ``make
pnr`` runs them all, one at a time, and prints one line per unit. For each
unit ``syn/report.py`` checks the synthesized cell count against 40,000, the
router's DRC count, that every signal net has wires, and the setup and hold
slack at both corners with extracted parasitics. ``make synth-units`` fails
when a unit of the block is in no layout unit, or when a unit laid out at
the block's own size has 40,000 cells or more. A layout unit can also sit
inside another (``PNR_NESTED`` in ``syn/syn.mk``), which is how the
configuration check is laid out apart from the registers (below).

The downlink buffer keeps 44,570 cells at 64 PRBs, because its bank
multiplexers, pipeline registers and read buffer do not depend on the
carrier. It is therefore laid out with ``LANES_P = 8`` (8 banks per slot and
8 layers, 72 macros), where it had 21,855 cells (``make
pnr-synth-u_dl_ctb``, not run again since a change of the ring's
allocation answer). The uplink buffer is the same module and is laid out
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
     - ``make pnr-synth-u_dl_ctb``, before the last ring change
   * - ``u_ul_ctb``
     - ``mfh_ctb``, ``SLOTS = 2``, ``WRITE_ROWS = 0``
     - 37,860
     - ``make synth-units``
   * - ``u_timebase``
     - ``mfh_timebase``
     - 38,208
     - ``make synth-units``
   * - ``u_ingress``
     - ``mfh_ingress``
     - 9,665
     - ``make synth-units``
   * - ``u_sect_table``
     - ``mfh_sect_table``
     - 25,871
     - ``make synth-units``
   * - ``u_playout``
     - ``mfh_playout``
     - 3,507
     - ``make synth-units``
   * - ``u_regs``
     - ``mfh_regs``, ``mfh_cfg_check`` as a black box
     - 23,207
     - ``make pnr-synth-u_regs``
   * - ``u_check``
     - ``mfh_cfg_check`` (``u_regs.u_check``)
     - 21,076
     - ``make pnr-synth-u_check``
   * - ``u_ul_ctx``
     - ``mfh_ul_ctx``
     - 13,926
     - ``make synth-units``
   * - ``u_ul_sched``
     - ``mfh_ul_sched``
     - 28,092
     - ``make pnr-synth-u_ul_sched``
   * - ``u_pacer``
     - ``mfh_pacer``
     - 1,010
     - ``make synth-units``
   * - ``u_egress``
     - ``mfh_egress``
     - 17,209
     - ``make synth-units``

The registers have 40,602 cells at 64 PRBs, and about half of them are the
configuration check, so the check is laid out as a unit of its own. ``make
synth-units`` counts it in its own row (20,007 cells) and takes it out of the
registers' row (20,595 cells). It passes with every layout unit under 40,000
cells.

The registers are laid out with the check as a black box. ``make pnr-u_regs``
passes ``SYNTH_BLACKBOXES = mfh_cfg_check`` to the flow, which hands it to
slang as ``--blackboxed-module``. ``syn/keep_units.tcl`` then removes the
black box and turns each of its pins into a port of ``u_regs`` named
``u_check_<pin>`` (Yosys ``expose -evert``). The clock and reset pins are
dropped, because the block's clock tree and reset reach the check directly.
The new ports are constrained like every other port of a unit, with 30% of
the period on the far side, referred to the unit's reference flop, and the
check is laid out alone as ``mfh_cfg_check`` under the same rule. A path
between the registers and the check is thus budgeted as one between any two
units.

The registers gain 2,648 ports this way (the two configuration sets of 1,316
bits, the start, the running flag and the result), 5,481 in all. At 40%
utilization with the pins two tracks apart the die edge has about 3,600 pin
slots, so ``u_regs`` is placed at 25% with pins allowed on adjacent tracks
(``PNR_FLOOR_u_regs``). Alone it has 23,207 cells against 20,595 in the
block, because the active and shadow sets now each drive two ports, and the
flow buffers one of each pair.

The check's result code depends combinationally on its running input (code
14 is given only while the timebase runs), and the registers pass
``tb_running_i`` to it unregistered. The path from the timebase's
``running_q`` into the registers' flops therefore leaves and enters the
registers through the check, and each layout times only its own part of it
against the port budgets. The gates on it are a multiplexer in the check and
the apply logic in the registers. ``make synth-paths`` treats the check as
part of the registers and does not report this path.

The top level's own logic (the reset synchronizer, the schedule stop, the
DL allocation answer and the masking of the play-out's requests, a few
gates in all) is not laid out. Paths between units are timed in a unit's
layout only against the port budgets of the shared constraints, 30% of the
period on each side, so a path that crosses a unit combinationally would
get 40% of the period there. No path does so any more (Paths between
units). The gate-level run is described in the test plan (``make gls``).

Floorplan
~~~~~~~~~

Every unit is placed at 40% core utilization with a square core, except the
two buffers, which are placed at 25% (``PNR_FLOOR_<instance>`` in
``syn/syn.mk``) because their area is mostly macros and the halos around
them. Three units are placed lower because of their ports. The registers
(25%, pins on adjacent tracks) are described above. The UL contexts have
3,387 ports against 3,216 pin slots on the edge of a core at 40%, so they
are placed at 35%, and the core's merge and RX tap at 20% and 35% (Time-sync
core). Macros are placed by the flow's macro placer with a 5 um halo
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

At the macro pins the cause was the floorplan. With a 2 um halo the macro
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
the minimum input delay of 312.5 ps used then. Inside ``mfh_top`` the neighbour that drives
the port shares the clock tree, so these violations are pessimistic. We kept
the minimum input delays as they are and let hold repair fix them. Repair at
clock tree synthesis fixed all 1,137 failing endpoints with 3,996 buffers
(worst hold after repair +0.04 ps), so the input paths of each unit carry hold
buffers that the block would not need. Setup slack after clock tree synthesis
was +224.8 ps.

The timebase has no macros. Its clock tree has 185 to 217 ps of latency at BC,
and repair fixed 549 hold endpoints on its input paths (worst -47.8 ps before
repair) with 783 buffers.

The uplink buffer (96 macros, 16 lanes) shows that the input paths are a
second cause of their own, and the larger one there. Its core is 393 um
across, and its flops are clocked 593 to 669 ps after the clock port at BC and
869 to 964 ps at WC. Before repair 1,971 endpoints failed hold, the worst by
-599.0 ps (``rst_ni`` into the slot ring). Repair at clock tree synthesis
stopped with -400.7 ps left and 307 buffers in place, and the run went on to
global route. With placement parasitics after that repair, 596 of the 615
endpoints that still fail at BC and all 595 at WC are reached from input
ports, some through 35 hold buffers in series. Macro pins are no longer among
them.

We fixed it in the constraints. The minimum input delay stands for the
neighbour's clock-to-output delay after its own clock edge. Inside
``mfh_top`` that edge reaches the neighbour's flops when it reaches ours,
within the skew of one balanced tree, but a unit laid out alone took it from
the ideal edge at its own port, up to 964 ps before its flops. Every port
delay in ``syn/constraints.sdc`` is now referred to the clock as it reaches
one of the unit's own flops (``-reference_pin`` on the clock pin of the first
register). Before clock tree synthesis the clocks are ideal and nothing
changes. After it, an input path is timed from that flop's clock arrival and
the skew to the capturing flop is timed as it is, with the clock uncertainty
still on every path. Read on the uplink buffer's placement after clock tree
synthesis of the run above, the worst hold at BC went from -269.6 ps (total
-96,305 ps) to -26.0 ps (total -105.6 ps), and the one path left runs from a
write data register to a macro whose leaf buffer is late. The check against
the whole block's clock tree has not been made, because the block is not
laid out whole.

Port hold
~~~~~~~~~

Laid out alone, a unit sees its neighbours only through the port delays. The
minimum input delay stands for the earliest a neighbour's flop can change the
port after the clock edge at the reference flop, and the minimum output
delay of 0 for a neighbour's flop that captures on the same edge with no hold
time of its own. The minimum input delay is 30 ps, the smallest clock to QN
delay of ``DFFHQNx1_ASAP7_75t_R`` in the fast-corner Liberty (32.2 ps at its
smallest slew and load, 29.7 ps with an ideal clock edge, read in OpenSTA),
that is a flop that drives the port directly. It had been 312.5 ps, 10% of
the period, which credited every input path with some 280 ps of hold margin
that a neighbour's flop does not give.

``syn/timing.tcl`` reports the worst hold slack of the paths that start at
an input port and of those that end at an output port, at both corners, and
``make pnr-<instance>`` prints the BC figures beside the unit's own. A
boundary path between two units is timed in two halves, each against the
stand-in of the other side, so the pair is safe when both halves pass.

With the 30 ps delay the section table ended routing at -7.8 ps of hold at
BC, on the path from ``st_req_i`` through one buffer into the write data of
its descriptor macro (50 ps hold time), which the repair at global route had
found passing with the 5 ps margin it aimed at. The repair margin
(``HOLD_SLACK_MARGIN`` in ``syn/config.mk``) is now 20 ps, and the section
table's second run ended at +8.3 ps. The egress and the ingress were laid
out with the 5 ps margin before the change, and every other unit laid out
again with 20 ps.

.. list-table:: Hold at the ports of the units laid out with the 30 ps minimum input delay
   :header-rows: 1

   * - instance
     - from inputs, WC / BC (ps)
     - to outputs, WC / BC (ps)
     - run (minutes)
   * - ``u_ingress``
     - +2.5 / +2.3
     - +112.1 / +45.4
     - 22
   * - ``u_sect_table``
     - +37.6 / +8.3
     - +111.4 / +41.7
     - 56
   * - ``u_playout``
     - +46.0 / +24.9
     - +110.1 / +41.3
     - 10
   * - ``u_egress``
     - +11.9 / +6.7
     - +116.6 / +45.8
     - 47
   * - ``u_ul_ctx``
     - +26.9 / +6.8
     - +99.2 / +31.9
     - 34
   * - ``u_check``
     - +32.3 / +17.4
     - +131.4 / +51.5
     - 42
   * - ``u_regs``
     - +47.0 / +23.0
     - +113.1 / +42.0
     - 60
   * - ``u_ul_sched``
     - +36.0 / +20.2
     - +106.6 / +39.6
     - 51
   * - ``u_pacer``
     - +43.5 / +23.2
     - +114.3 / +42.9
     - 3
   * - ``ts_u_phc``
     - +37.0 / +22.9
     - +105.9 / +39.4
     - 24
   * - ``ts_u_rx``
     - +36.3 / +19.4
     - +102.4 / +38.0
     - 25
   * - ``ts_u_tx``
     - +37.3 / +22.0
     - +107.4 / +41.3
     - 19
   * - ``ts_u_proto``
     - +32.2 / +16.4
     - +109.8 / +40.8
     - 21
   * - ``ts_u_servo``
     - +40.0 / +19.3
     - +104.6 / +39.3
     - 36
   * - ``ts_u_regs``
     - +36.6 / +19.0
     - +74.8 / +37.9
     - 37

Port reference
~~~~~~~~~~~~~~

The port delays of a unit are referred to the clock pin of the first register
that ``all_registers`` lists (``syn/constraints.sdc``). Which flop that is
depends on the netlist, so it is checked after layout that the flop is an
ordinary leaf of the clock tree and not one clocked much earlier or later than
the rest. ``make pnr-latency-<instance>`` (``syn/latency.tcl``, run by
``make pnr-<instance>`` as well) loads the routed unit with its extracted
parasitics at WC alone. It prints the late arrival of the rising clock edge at
the reference flop and at every register of the unit, as the smallest,
median and largest latency, and the share of registers clocked before the
reference. Registers are what ``all_registers`` lists, the SRAM macros among
them. The target fails when the routed design, its constraints or its
parasitics are missing, or when the constraints name no reference pin or more
than one. With ``LATENCY_STAGE=4_cts`` it reads the result of clock tree
synthesis instead, with parasitics estimated from the placement.

The routed units were read by ``make pnr-<instance>`` itself. The timebase
and the uplink buffer did not finish routing, so their rows were read from a
copy of their run's ``4_cts`` results (``make pnr-latency-<instance>
LATENCY_STAGE=4_cts``) and are marked so.

.. list-table:: Clock latency at WC of the port reference flop
   :header-rows: 1

   * - instance
     - reference flop
     - reference (ps)
     - smallest / median / largest (ps)
     - registers clocked earlier
   * - ``u_pacer``
     - ``level_o[0]``
     - 79.2
     - 78.3 / 79.3 / 80.0
     - 39% of 36
   * - ``u_playout``
     - ``advance_o``
     - 144.2
     - 142.3 / 145.0 / 147.1
     - 23% of 682
   * - ``u_egress``
     - ``ahead_q[0]``
     - 181.2
     - 165.7 / 182.9 / 191.4
     - 30% of 3,141
   * - ``u_ul_ctx``
     - ``busy_q[0]``
     - 219.2
     - 200.1 / 208.8 / 224.6
     - 95% of 2,524
   * - ``u_check``
     - ``active_diff_q[0]``
     - 158.4
     - 156.0 / 159.7 / 167.2
     - 22% of 999
   * - ``u_sect_table``
     - ``dl_ctx_o[0]``
     - 229.5
     - 217.2 / 232.9 / 240.3
     - 14% of 3,834
   * - ``u_ul_sched``
     - ``class_ctx_q[0]``
     - 188.3
     - 183.8 / 191.2 / 200.7
     - 21% of 2,457
   * - ``u_regs``
     - ``applied_slot_q[0]``
     - 235.8
     - 218.2 / 229.7 / 248.4
     - 87% of 3,374
   * - ``u_timebase`` (after clock tree synthesis)
     - ``align_left_q[0]``
     - 304.9
     - 298.4 / 308.5 / 316.7
     - 22% of 5,016
   * - ``u_ul_ctb`` (after clock tree synthesis)
     - ``_44346_``
     - 848.4
     - 659.4 / 845.2 / 1,110.1
     - 59% of 5,214
   * - ``u_ingress``
     - ``beat[0]``
     - 179.8
     - 173.4 / 190.7 / 199.3
     - 13% of 4,499
   * - ``ts_u_servo``
     - ``acc_q[0]``
     - 189.4
     - 179.1 / 188.7 / 195.1
     - 61% of 2,861
   * - ``ts_u_tx``
     - ``active_q``
     - 174.8
     - 164.5 / 174.9 / 184.0
     - 49% of 1,699
   * - ``ts_u_rx``
     - ``first_q``
     - 177.7
     - 161.2 / 175.5 / 182.8
     - 79% of 1,989
   * - ``ts_u_phc``
     - ``epoch_o[0]``
     - 127.1
     - 125.6 / 128.8 / 134.1
     - 24% of 629
   * - ``ts_u_proto``
     - ``await_follow_up_o``
     - 164.5
     - 158.3 / 164.5 / 168.7
     - 50% of 2,389
   * - ``ts_u_regs``
     - ``cfg_o[0]``
     - 177.2
     - 167.5 / 174.3 / 180.4
     - 79% of 2,327

In every unit laid out in this release but the ingress, the registers and
the UL contexts,
and in the two units read after clock tree synthesis, the reference flop is
an ordinary leaf, within 3.4 ps of the median. In the ingress it is among
the first 13% of the leaves, 10.9 ps before the median, in a tree spread
over 25.9 ps, so it is within 19.5 ps of every flop of the unit, against 50
ps of uncertainty on every path. In the registers it is among the last 13%,
6.1 ps after the median, in a tree spread over 30.2 ps, so within 17.6 ps of
every flop. In the UL contexts it is among the last 5%, 10.4 ps after the
median, in a tree spread over 24.5 ps, so within 19.1 ps of every flop. All
three were kept. In the uplink buffer the smallest and the largest latency are both
macro clock pins, whose tree is built apart from the flops'. The reference
is therefore left as it is.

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

The units below have finished, at the commit given, with the port delays
referred to the unit's own clock (``make pnr-<instance>``, figures as
``make pnr-table`` prints them). The second column gives the minimum input
delay the run had (Port hold). Every unit whose RTL changed in this release
(the ingress, the configuration check, the registers and the UL scheduler)
was laid out again, and so were the pacer, the play-out, the egress, the
section table and the UL contexts, whose RTL did not change, for their hold
at the ports. Each copy laid out holds the release RTL of its unit and
differs from the release only in other units and in documents. The runs
went three or four at a time on eight cores, ``SYN_CORES`` 2 or 3 each.

The UL scheduler, now reading sections ahead, finished in 51 minutes, its
detailed route in 31 minutes at a peak of 9.3 GB. The section table missed
in its first run, at -7.8 ps of hold at BC on an input into its descriptor
macro (Port hold), and passed in its second with the 20 ps repair margin.

The registers finished in 60 minutes, placed at 25%. Their worst setup path
at WC, +47.0 ps and the smallest margin of any finished unit, runs from the
reset input to ``pready_o``, which is the reset input itself (the registers
are ready whenever they are out of reset). The flow takes it from the far
end of the reset's buffer tree, where a direct buffer would do, so the
margin is the flow's and not the logic's.

.. list-table:: Finished layouts at 64 PRBs
   :header-rows: 1

   * - instance
     - commit, minimum input delay
     - cells
     - macros
     - core (um2)
     - util (%)
     - setup WC / BC (ps)
     - hold WC / BC (ps)
     - DRC
     - unrouted
   * - ``u_pacer``
     - de33183, 30 ps
     - 877
     - 0
     - 240.2
     - 42.3
     - +878.5 / +1,569.3
     - +43.5 / +23.2
     - 0
     - 0
   * - ``u_ingress``
     - 3c2220b, 30 ps
     - 13,184
     - 0
     - 5,521.1
     - 45.3
     - +984.8 / +1,067.1
     - +2.5 / +2.3
     - 0
     - 0
   * - ``u_playout``
     - de33183, 30 ps
     - 4,623
     - 0
     - 1,256.8
     - 47.7
     - +1,246.0 / +1,737.8
     - +46.0 / +17.8
     - 0
     - 0
   * - ``u_egress``
     - 1cafe98, 30 ps
     - 17,820
     - 0
     - 5,979.6
     - 41.9
     - +758.6 / +981.9
     - +11.9 / +6.7
     - 0
     - 0
   * - ``u_ul_ctx``
     - de33183, 30 ps
     - 18,063
     - 1
     - 6,701.7
     - 40.2
     - +540.2 / +955.1
     - +26.9 / +6.8
     - 0
     - 0
   * - ``u_check``
     - de33183, 30 ps
     - 23,247
     - 0
     - 5,929.6
     - 42.9
     - +365.4 / +1,082.4
     - +32.3 / +17.4
     - 0
     - 0
   * - ``u_sect_table``
     - de33183, 30 ps
     - 25,502
     - 1
     - 9,249.4
     - 40.8
     - +594.8 / +1,381.7
     - +37.6 / +8.3
     - 0
     - 0
   * - ``u_ul_sched``
     - dea42da, 30 ps
     - 30,624
     - 0
     - 8,536.6
     - 42.6
     - +507.3 / +1,367.4
     - +36.0 / +17.2
     - 0
     - 0
   * - ``u_regs``
     - de33183, 30 ps
     - 28,972
     - 0
     - 11,845.5
     - 28.6
     - +47.0 / +609.1
     - +47.0 / +21.4
     - 0
     - 0

Two runs at b07585b missed, with the clock uncertainty of 50 ps on hold as
well as setup. The play-out was routed with no DRC violation and no unrouted
net, with setup +489.0 / +882.3 ps at WC / BC and hold +53.7 / -4.4 ps, the
failing path a flop-to-flop path inside the unit that the repair had left at
a few ps. Clock tree synthesis of the ingress stopped at the repair's buffer
limit (2,655 hold buffers, 7.9% of the area) with -23.8 ps left, after 3,330
endpoints had failed hold, the worst by -39.1 ps. These were nearly all
back-to-back flops, whose clock-to-output delay at BC (about 47 ps) is less
than the 50 ps uncertainty and the flop's hold time together. Hold now has
its own uncertainty of 20 ps, because the period jitter that the setup figure
carries cancels between launch and capture on one edge, and the repair aims
at a 5 ps margin (``HOLD_SLACK_MARGIN``) so that routing does not undo it.
Units laid out before 8c5de50 were checked against the larger hold figure.

The other units stand as follows. A figure at a stage is the worst over
both corners, from the flow's own metrics with the parasitics of that stage,
and is not a release figure, which comes from the routed design.

.. list-table:: Units not finished at 64 PRBs
   :header-rows: 1

   * - instance
     - commit
     - last stage reached
     - setup / hold at that stage
   * - ``u_ul_ctb``
     - 33e05ae
     - global route, detailed route killed out of memory
     - +918.2 / +5.1 ps, 228 hold buffers at clock tree synthesis and 4 at
       global route
   * - ``u_dl_ctb``
     - 35e8798, 8 lanes
     - global route, detailed route stopped at 20% of its first pass with
       1,550 violations after 10 minutes, at 17.2 GB and rising, before it
       could take the machine's memory
     - +909.5 / +18.0 ps, 751 hold buffers at clock tree synthesis and none
       at global route (an earlier run at 240c6c9 reached +314.4 / +0.2 ps)
   * - ``u_timebase``
     - 33e05ae
     - global route, detailed route stopped in its second pass (first pass
       ended with 9,325 violations, second at 80% with 2,736 after 53
       minutes, 11.9 GB)
     - +526.3 / +5.9 ps

With the port delays referred to its own flops, the uplink buffer's hold
before repair at clock tree synthesis was -129.3 ps on 1,047 endpoints, all
of them macro data pins behind late leaf buffers, against -599.0 ps on 1,971
endpoints, most of them input paths, in the run before. Repair left -10.5 ps
there and closed it at global route. We stopped that run's detailed route
after 30 minutes, at 10% of the first pass and 14.0 GB, because it could not
finish in the time left and held the memory that two smaller units needed.

The uplink buffer was run again at 33e05ae with the timebase beside it. Clock
tree synthesis found 572 hold endpoints and repaired them with 228 buffers,
and global route left +918.2 ps setup and +5.1 ps hold. Its detailed route
was killed by the kernel when the machine ran out of memory, 40 minutes into
the stage and before the first pass had reached 10%, at a peak of 12.8 GB
while the timebase's detailed route held 10 GB. The unit needs a machine
with the memory for its detailed route alone.

The downlink buffer's run is from the earlier RTL and port delays, and the
unit has changed since (the ring's allocation answer). The timebase's run is
from the RTL before this release's mends of a step or a stop during an
alignment, and all three ran with the earlier minimum input delay of
312.5 ps. None of them was laid out again in this release.

Time-sync core
~~~~~~~~~~~~~~

The core has 72,476 cells (``make synth-ts``), over the 40,000 of one
layout, so ``make pnr`` lays it out unit by unit as well, from the same
``syn/config.mk`` and ``syn/constraints.sdc``. Each of its six units is a
layout unit of its own. Both blocks have a ``u_regs``, so the core's layout
units are named ``ts_<instance>`` (``TS_PNR_UNITS`` in ``syn/syn.mk``). The
make rules build a ``ts_`` unit from ``rtl/mfh_ts_top.f`` without the carrier
parameter, and ``make synth-ts-units`` strips the prefix to find the
instance in ``mfh_ts_top``. ``make pnr`` runs the core's units after the
scheduler's, and ``make pnr-table`` lists them as well. The reset
synchronizer and the counter sums of ``mfh_ts_top`` (407 cells) are not laid
out.

``make synth-ts-units`` prints the unit table from the netlist of ``make
synth-ts``, which it synthesizes again only when the RTL is newer, and fails
when a unit of the core is in no layout unit or has 40,000 cells or more. It
passes. ``make pnr-synth-ts_<instance>`` synthesizes one unit as ``make
pnr`` builds it and checks its cells against 40,000. We ran all six, one at
a time with ``SYN_CORES=2`` beside two layout runs, in 42 to 129 s each, and
all six pass. After the changes to the PHC, the merge and the servo we ran
those three again (54 to 141 s), and the table gives their new figures. The
ports are counted from each unit's own netlist.

.. list-table:: Layout units of the time-sync core
   :header-rows: 1

   * - instance
     - module
     - cells in the core (``make synth-ts-units``)
     - cells alone (``make pnr-synth-<instance>``)
     - ports
     - core utilization
   * - ``ts_u_phc``
     - ``mfh_ts_phc``
     - 8,276
     - 8,395
     - 1,376
     - 40%
   * - ``ts_u_rx``
     - ``mfh_ts_rx``
     - 9,791
     - 9,822
     - 1,783
     - 35%
   * - ``ts_u_tx``
     - ``mfh_ts_tx``
     - 9,048
     - 9,050
     - 2,267
     - 20%
   * - ``ts_u_proto``
     - ``mfh_ts_proto``
     - 7,106
     - 7,029
     - 1,590
     - 40%
   * - ``ts_u_servo``
     - ``mfh_ts_servo``
     - 23,359
     - 23,185
     - 1,992
     - 40%
   * - ``ts_u_regs``
     - ``mfh_ts_regs``
     - 14,017
     - 13,949
     - 1,864
     - 40%

Every unit of the core takes the whole configuration struct (812 bits), so
the units have many ports for their size. With pins two tracks apart on M4
and M5 (48 nm pitch) the die edge holds about 10 pins per um. For a square
core of the cells' area over the utilization, the merge's ports would take
94% of its edge at 40% and the RX tap's 70%. They are placed at 20% and
35%, which brings both to about two thirds, where the other four units are
at 40% (54% to 66%). These are estimates from the cell area, made before any
unit of the core was placed. Both units routed at these densities (below).

All six units have finished (``make pnr-ts_<instance>``, figures as ``make
pnr-table`` prints them), each with no router DRC violation, no unrouted net
and no negative setup or hold slack at WC and BC. The units laid out again
in this release, with the 30 ps minimum input delay, ran beside the
scheduler's in 19 to 36 minutes each, and their hold at the ports is in the
table under Port hold. A row with 312.5 ps in its second column is from the
earlier run on a copy of b17d207.

.. list-table:: Finished layouts of the time-sync core
   :header-rows: 1

   * - instance
     - commit, minimum input delay
     - cells
     - macros
     - core (um2)
     - util (%)
     - setup WC / BC (ps)
     - hold WC / BC (ps)
     - DRC
     - unrouted
   * - ``ts_u_proto``
     - de33183, 30 ps
     - 9,266
     - 0
     - 3,341.6
     - 46.8
     - +971.4 / +1,091.2
     - +32.2 / +16.4
     - 0
     - 0
   * - ``ts_u_phc``
     - de33183, 30 ps
     - 9,600
     - 0
     - 2,617.8
     - 43.6
     - +257.5 / +1,288.7
     - +37.0 / +19.1
     - 0
     - 0
   * - ``ts_u_tx``
     - de33183, 30 ps
     - 10,758
     - 0
     - 6,582.9
     - 23.0
     - +996.5 / +1,106.7
     - +37.3 / +18.8
     - 0
     - 0
   * - ``ts_u_rx``
     - de33183, 30 ps
     - 11,189
     - 0
     - 4,237.6
     - 38.8
     - +545.5 / +1,415.5
     - +36.3 / +19.4
     - 0
     - 0
   * - ``ts_u_regs``
     - de33183, 30 ps
     - 18,138
     - 0
     - 4,833.7
     - 46.6
     - +180.2 / +650.8
     - +36.6 / +18.0
     - 0
     - 0
   * - ``ts_u_servo``
     - 3c2220b, 30 ps
     - 27,444
     - 0
     - 7,852.4
     - 43.8
     - +364.0 / +1,327.7
     - +40.0 / +18.2
     - 0
     - 0

.. list-table:: Clock latency at WC of the port reference flop, time-sync core
   :header-rows: 1

   * - instance
     - reference flop
     - reference (ps)
     - smallest / median / largest (ps)
     - registers clocked earlier
   * - ``ts_u_proto``
     - ``await_follow_up_o``
     - 164.5
     - 157.9 / 164.3 / 167.9
     - 53% of 2,389
   * - ``ts_u_phc``
     - ``epoch_o[0]``
     - 127.6
     - 125.7 / 128.7 / 134.2
     - 30% of 629
   * - ``ts_u_tx``
     - ``active_q``
     - 172.5
     - 164.0 / 173.8 / 182.4
     - 40% of 1,698
   * - ``ts_u_rx``
     - ``first_q``
     - 177.9
     - 160.9 / 175.3 / 182.7
     - 78% of 1,989
   * - ``ts_u_regs``
     - ``cfg_o[0]``
     - 177.5
     - 167.3 / 174.4 / 180.0
     - 84% of 2,327
   * - ``ts_u_servo``
     - ``acc_q[0]``
     - 187.9
     - 179.1 / 189.4 / 195.8
     - 33% of 2,876

In each of these units the reference flop is an ordinary leaf: in the
exchange 0.2 ps after the median of a tree spread over 10.0 ps, in the PHC
1.1 ps before the median of a tree spread over 8.5 ps, in the TX merge 1.3
ps before the median of 18.4 ps, in the RX tap 2.6 ps after the median of
21.8 ps, in the registers 3.1 ps after the median of 12.7 ps, and in the
servo 1.5 ps before the median of 16.7 ps.

``make synth-ts-paths`` runs the check of Paths between units on the core,
with its six units kept, and writes ``build/paths_ts/unit_paths.rpt``. Its
first run took 25 s and failed with 4 feed-throughs and 6 paths through two
or more unit boundaries, all of them on the servo's step and the step
counters:

- ``u_servo`` drove its step valid combinationally from the epoch of
  ``u_phc`` (it drops a sample whose epoch is no longer current) and from
  the configuration of ``u_regs``,
- ``u_phc`` drove its ``SERVO_STEP`` and ``STEP_DROPPED`` events
  combinationally from the servo's step valid and from software's step in
  ``u_regs``, and the counter sums of ``mfh_ts_top`` took them to the
  counters in ``u_regs``.

.. list-table:: Paths of the first make synth-ts-paths run
   :header-rows: 1

   * - path
     - units passed
   * - ``u_phc.epoch_o`` to ``u_phc.servo_step_valid_i``
     - ``u_servo``
   * - ``u_phc.epoch_o`` to ``u_regs.cnt_inc_i``
     - ``u_servo``, ``u_phc``
   * - ``u_regs.cfg_o`` to ``u_phc.servo_step_valid_i``
     - ``u_servo``
   * - ``u_regs.cfg_o`` to ``u_regs.cnt_inc_i``
     - ``u_servo``, ``u_phc``
   * - ``u_regs.sw_step_valid_o`` to ``u_regs.cnt_inc_i``
     - ``u_phc``
   * - ``u_servo.servo_step_valid_o`` to ``u_regs.cnt_inc_i``
     - ``u_phc``

We removed them in the RTL:

- The servo now requests its step with the sample's epoch and a bit for a
  step that needs ``STEP_EN``, and the PHC makes both checks itself. Its
  step is taken or dropped in the same cycle as before.
- The PHC registers its ``SERVO_STEP`` and ``STEP_DROPPED`` events, so
  those two counters count one cycle later, as ``ts_interface.rst`` now
  says (Counters). Design review row T9 gives the reason.

``make synth-ts-paths`` now finds no feed-through between the core's units
and no path through two or more boundaries, and passes (30 s).

``make gls-ts`` runs one exchange on the netlist of ``make synth-ts``,
started from X (test plan, Gate-level run of the core). Its first run found
``m_axis_tlast_o`` and ``m_axis_tuser_o`` unknown from reset until the first
transmit beat, because the merge's registers for ``tkeep``, ``tlast`` and
``tuser`` had no reset. They are reset now, and on the netlist of 72,004
cells the run passes with every control output known from cycle 4, in
reset.

Formal proofs
-------------

``make formal`` runs every SymbiYosys proof, each task in its own directory
under ``build/``. Yosys reads the RTL, the harness and the checker through
read_slang with ``FORMAL`` defined. A task passes only when SymbiYosys ends
with ``DONE (PASS)``. A failed, undecided or interrupted task fails its
target.

Note that read_slang also defines ``SYNTHESIS``. The ``MFH_ASSERT`` macros
of the RTL are therefore empty in a proof, and a proof checks only the
assertions of its own harness and checker. The RTL's own assertions run in
simulation only.

Every end property of a proof is also written as concurrent SVA in the same
checker file and runs in Verilator. The DL element checker
(``dv/ctb/ctb_track_checker.sv``) is bound into every ``mfh_ctb`` of
``make test-ctb`` and ``make test-top``, one tracked element per bank, and
the play-out checker (``formal/playout/playout_checker.sv``) into
``mfh_playout`` in ``make test-playout`` and ``make test-top``. The address
properties, and the DL element harness with its invariants, also run at the
proof size in the ``ctb_props`` bench of ``make test-ctb``. The play-out
harness and its invariants run in the proof only.

In simulation each bound tracker takes a random slot at reset and a new
random element of its bank, below the highest layer and RE written so far,
before every turn of that slot. The counts below are the reads of tracked
elements from their own slots that the bound checkers compared.

.. list-table:: Tracked reads checked in simulation
   :header-rows: 1

   * - bench
     - reads checked
     - of them after a write
   * - ``make test-ctb``, DL bench
     - 1,435
     - 785
   * - ``make test-ctb``, UL bench
     - 1,236
     - 1,166
   * - ``make test-ctb``, ``ctb_props`` (proof size, one element per reset)
     - not counted (265,345 beats, each checked for order and discard)
     - 335
   * - ``make test-top``, DL buffer, 78 tests
     - 6,741
     - 2,810
   * - ``make test-top``, UL buffer, 78 tests
     - 620
     - 620

The times below were taken on the shared 8-core machine at a load average
of about 15. The whole of ``make formal JOBS=1`` took 7 min 33 s.

.. list-table:: Proofs (``time make formal JOBS=1``, one task at a time)
   :header-rows: 1

   * - task
     - what it proves
     - size
     - method
     - time
   * - ``formal-ctb``, ``addr_small``
     - lane validity, bank routing, distinct lanes, skew, word address, and
       no two accesses with different elements on one word
     - 4 lanes, 8 REs
     - one step (combinational)
     - 3 s
   * - ``formal-ctb``, ``addr_full_range``
     - a lane is valid exactly when enabled and inside the carrier
     - 16 lanes, 3,300 REs
     - one step (combinational)
     - 4 s
   * - ``formal-ctb``, ``addr_full_routing``
     - every bank is enabled exactly when its lane is valid, and no two
       banks take one lane
     - 16 lanes, 3,300 REs
     - one step (combinational)
     - 5 s
   * - ``formal-ctb``, ``addr_full_skew``
     - every enabled bank is the element's bank ``(k + l) mod 16``
     - 16 lanes, 3,300 REs
     - one step (combinational)
     - 5 s
   * - ``formal-ctb``, ``addr_full_address``
     - every enabled bank gets the element's word ``l x 207 + floor(k / 16)``
     - 16 lanes, 3,300 REs
     - one step (combinational)
     - 18 s
   * - ``formal-ctb``, ``addr_full_injective``
     - two rows and two columns never put different elements on one word
     - 16 lanes, 3,300 REs
     - one step (combinational)
     - 105 s
   * - ``formal-ctb``, ``noloss_prove``
     - nothing lost or duplicated through the DL buffer (below)
     - 4 banks, 4 layers, 8 REs, 3 slots
     - k-induction, depth 6, unbounded
     - 11 s
   * - ``formal-ctb``, ``noloss_cover``
     - the cases of the DL element proof are reached, slot reuse included
     - as above
     - cover, depth 32
     - 36 s
   * - ``formal-playout``, ``prove``
     - play-out bound (below)
     - ``K = 12``, 16 layers, 3 slots
     - k-induction, depth 14, unbounded
     - 109 s (see below)
   * - ``formal-playout``, ``cover``
     - the cases of the play-out proof are reached
     - as above
     - cover, depth 30
     - 469 s (see below)
   * - ``formal-egress``, ``prove``
     - egress sequence numbers rise by one per stream
     - shipped size
     - induction, depth 1, unbounded
     - 40 s
   * - ``formal-egress``, ``cover``
     - a third frame of one stream and a killed frame are reached
     - shipped size
     - cover, depth 9
     - 6 s
   * - ``formal-ts-proto``, ``prove``
     - a TX report is taken, and a Delay_Resp matched, only for the
       outstanding Delay_Req, and an sm pairs the report and the Delay_Resp
       of one Delay_Req
     - shipped size
     - k-induction, depth 2, unbounded
     - 2 s
   * - ``formal-ts-proto``, ``cover``
     - an sm, a stale report and an unmatched Delay_Resp are reached
     - shipped size
     - cover, depth 12
     - 1 s
   * - ``formal-ts-phc``, ``prove``
     - PHC nanoseconds stay below 10^9, the time rises in every cycle that
       is not a step cycle, and the step bit and the epoch mark exactly the
       step cycles and the first cycle after reset
     - shipped size
     - k-induction, depth 2, unbounded
     - 3 s
   * - ``formal-ts-phc``, ``cover``
     - a second reached by counting and a second step are reached
     - shipped size
     - cover, depth 8
     - 2 s

The two play-out times are from ``make -j2 formal-playout`` after the
play-out's requests were registered, with both tasks side by side on a
4-core machine that two layout runs shared. The other tasks were not run
again for this table.

The two ``formal-ts-phc`` times are from ``make formal-ts-phc`` alone, at a
load average of about 13. Its harness (``formal/ts_phc/ts_phc_props.sv``)
leaves every input of ``mfh_ts_phc`` free, so steps of both sources come in
any cycle and the rate and the nominal increment change from one cycle to
the next. It assumes only what the specification guarantees: the rate stays
within plus or minus 13,421,773, ``INC_NOMINAL`` exceeds that, and every step
value has nanoseconds below 10^9. Seconds count modulo 2^48, so the step from
the last second to zero counts as rising. The same properties are concurrent
assertions in ``mfh_ts_phc`` and run in ``make test-ts-phc``, where the bench
also checks every cycle's time against its own model.

The address tasks are combinational, so their one step covers every
input, which makes them complete proofs at their size. The ``full_*`` tasks
split the six address properties of ``ctb_addr_props.sv`` over five runs
at full size. ``addr_full_injective`` is the longest. On it Yices ran for
4.5 minutes and Boolector for 3.5 minutes without an answer before we
stopped them, where Bitwuzla took 1.75 to 3 minutes, and abc bmc3 does not
take a model without flops, so the task stays on Bitwuzla.

DL buffer: nothing lost or duplicated
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The harness ``formal/ctb/ctb_dl_noloss.sv`` drives a DL ``mfh_ctb`` with three
slots, 4 banks, 4 layers, 8 REs and 2-bit REs. Every input is free:

- ring requests (allocate, advance, release and abandon, for any slot)
- row writes of any slot, layer, start from -16 to 15, lane enables and data
- column reads of any slot and start, and the output ready
- reset, which starts the trace and may come back in any later cycle

One element (slot, layer, RE) is chosen freely at the start and held. The
checker follows every access through the buffer's two-cycle request
pipeline. It keeps a shadow of the last value written to the tracked element
in the current turn of its slot, where a turn runs from allocation until the
slot leaves RECEIVING and PLAYING. It expects one beat per accepted read, in
order.

.. list-table:: Properties of the DL element checker
   :header-rows: 1

   * - assertion
     - holds when
   * - ``TrackedReadValue``
     - a read of the tracked element from its PLAYING slot returns the
       last value written to it in this turn
   * - ``TrackedReadUnwritten``
     - before its first write in a turn, the tracked element reads zero
   * - ``ReadDiscardFlag``
     - a beat is flagged discarded exactly when its slot was not PLAYING
       when the read reached the banks
   * - ``DiscardReadsZero``
     - a discarded beat is all zeros, so nothing is read from a slot after
       its release
   * - ``BeatHasRead``
     - no beat leaves without an accepted read behind it
   * - ``BeatOnTime``
     - a beat is on offer from the third cycle after its read reached the
       banks until it is taken, so no beat is lost
   * - ``WriteDiscardFlag``
     - ``wr_discard_o`` marks exactly the writes whose slot is not
       RECEIVING when they reach the banks

The data are free and the tracked element is any element. A write that also
lands on a second word, or a read that returns a word other than its own,
therefore shows up as a wrong value of the element that owns that word. In
this sense every write of the element lands once, in its own word, and every
read of it gives exactly one beat with the value last written.

Induction needs the invariants below as assertions of their own. With them
the proof closes by k-induction at depth 6.

.. list-table:: Invariants of the DL element proof
   :header-rows: 1

   * - assertion
     - holds when
   * - ``RingLegal``
     - every slot is FREE, CLEAR, RECEIVING or PLAYING, the ring pointer is
       below 3, and a clear count is zero outside CLEAR
   * - ``ShadowInBank``
     - the tracked word of the tracked slot holds the shadow (or zero when
       not yet written) in RECEIVING and PLAYING, holds zero in FREE and
       once the clear has passed it, and FREE has no shadow
   * - ``PipesMatch``
     - the checker's request stages and expected-beat queue line up with
       the buffer's pipeline valids and its output buffer fill
   * - ``BufferCounts``
     - the output buffer's fill, credits and pointers agree with the reads
       in flight
   * - ``BufferMatches``
     - every beat held in the output buffer has the discard flag, zero data
       and tracked value that the checker expects for it

The cover task shows that the proof reaches slot reuse. The tracked element
is read back with a nonzero value, read back again in a second turn of its
slot, read as zero there after a nonzero value in the first turn, and read
from its slot after that slot was released. All four are reached by step 25
of 32.

The proof leaves out:

- the UL buffer (column writes, row reads, two slots, no clear), which only
  the bound checker covers, in simulation
- the full size. The address functions at full size are the ``addr_full_*``
  tasks
- the RAM macro wrapper. The banks are the behavioural model of
  ``mfh_sram_sp``
- the read layer and the slot symbol, which are tied to zero, because a
  column read and the buffer's data path do not use them

Play-out bound
~~~~~~~~~~~~~~

The harness ``formal/playout/playout_bound.sv`` drives ``mfh_playout`` from
models of its neighbours:

- a DL ring of three slots, allocated in ring order to consecutive symbols
  and cleared in three cycles
- a timebase that announces the prefetches of open symbols in order, one
  cycle ahead of the event as the real timebase does, and each play-out a
  fixed lead of 12 to 31 cycles after its prefetch, with at most two symbols
  waiting. An abandon may come with an announcement or in the cycle after
  it, as a cleared ``CTRL.ENABLE`` can
- a read port that returns reads in order after a fixed latency of 4 to 8
  cycles, holds at most 6 to 9 reads, and gives its ready either
  combinationally or from a register like the buffer's credit, with the
  latency below the capacity

Latency, capacity, ready and lead are chosen freely and held for the trace.
Allocation, prefetch and abandon come in free cycles. Every symbol has one
PRB (``K = 12``) and 16 layers, and the read data are zero.

.. list-table:: Properties of the play-out checker
   :header-rows: 1

   * - assertion
     - holds when
   * - ``FirstOnInstant``
     - a symbol advanced and not abandoned since sends its first beat, with
       its symbol number, in the cycle after its play-out event
   * - ``FirstOnlyThere``
     - a first beat leaves only in such a cycle
   * - ``NoGapInSymbol``
     - a beat that is not the last is followed by a beat of the same symbol
       in the next cycle
   * - ``KthBeatIsLast``, ``LastIsKthBeat``
     - the last beat without an abort is beat ``K`` of the symbol's
       snapshot, and no earlier one
   * - ``NoneLeftBehind``
     - no read is outstanding when a symbol's last beat leaves
   * - ``AbortEndsSymbol``, ``AbortOnStep``, ``QuietAfterAbort``
     - an abandon ends a symbol in flight with a last beat that carries the
       abort flag, only then, and no beat follows in the next cycle
   * - ``OnePlaying``, ``ReadPlayingSlot``, ``AdvanceReceiving``,
       ``ReleaseOccupied``
     - one slot plays at most, reads go to the PLAYING slot, advance takes a
       RECEIVING slot and a release an occupied one
   * - ``RefusedSlotReturned``, ``RefusalCounted``
     - a symbol refused at its prefetch gives its slot back within two
       cycles and is counted once in ``abandoned_o``

The harness adds ``ZeroData`` (the beats carry the zero data of the read
port) and these invariants, with which the proof closes by k-induction at
depth 14:

- ``RingLegal``: ring states, pointer and clear counts are in range, and the
  PLAYING slot is the sequencer's own slot and symbol
- ``RingSymbols``: occupied slots hold the last symbols opened in ring
  order, the slots not yet prefetched are the RECEIVING ones apart from a
  slot whose advance or refusal the play-out has decided and not yet made,
  and a refused slot is released in time
- ``WaitsLegal``: the symbols waiting for their play-out events are the one
  or two last prefetched, and the armed symbol is one of them
- ``SequencerLegal``: the sequencer is filling exactly while a symbol is
  armed, its issue, sent, pending and drop counts agree with its state, and
  the beat count of the checker agrees with the beats sent
- ``ReadsBalance``: the reads held or in flight in the port model equal the
  sequencer's pending and dropped beats and the checker's own count, and
  stay within the capacity

The cover task reaches a symbol played whole (also at latency 8 and lead 12,
and with the buffer's own latency 5, capacity 6 and registered ready), a
symbol aborted, a refusal, and a symbol played whole after a refusal, all by
step 28 of 30.

The proof leaves out carriers other than one PRB, layer counts other than
16, read ports that stall a read, and leads, latencies or capacities outside
the ranges above. The data that the beats carry are the subject of the DL
element proof and of the top-level tests.

Before the invariants were written, ``abc pdr`` on the harness alone ran for
10 minutes without deciding the properties, and plain k-induction at depth 20
failed from unreachable states.

Deliberate test bugs
~~~~~~~~~~~~~~~~~~~~

We checked that the proofs and the bound checkers catch real faults with the
deliberate test bugs below. The play-out bugs were applied to the play-out
as it was before its requests were registered and again to the present one,
where the announced events make every trace a cycle longer. Each was applied to a copy of the RTL outside the
repository, and none is part of the project. The BMC runs (depth 32) use the
harness without its invariant assertions, so that only the end properties
can fail. The DL element prove task, invariants included, was also run on
the first five buffer bugs and failed on each.

.. list-table:: Deliberate test bugs and what caught them
   :header-rows: 1

   * - file
     - deliberate test bug
     - caught by
   * - ``mfh_ctb_ring.sv``
     - the clear stops one word short of the end of the bank
     - ``TrackedReadUnwritten``, BMC step 15
   * - ``mfh_ctb_ring.sv``
     - a release sends its slot to FREE without a clear
     - ``TrackedReadUnwritten``, BMC step 19. In ``make test-ctb`` the bound
       checker's ``TrackedReadUnwritten`` stopped the DL bench
   * - ``mfh_ctb_addr.sv``
     - a row lane moves to the next word on the wrong bit of its offset
     - ``TrackedReadUnwritten``, BMC step 16
   * - ``mfh_ctb_rdbuf.sv``
     - the output buffer pointers wrap one entry early
     - ``ReadDiscardFlag``, BMC step 16
   * - ``mfh_ctb.sv``
     - a write is granted to every slot that is not FREE
     - ``WriteDiscardFlag``, BMC step 4
   * - ``mfh_ctb.sv``
     - beats of discarded reads are not pushed into the output buffer
     - ``BeatOnTime``, BMC step 8
   * - ``mfh_playout.sv``
     - the first beat is not taken on the play-out instant
     - ``FirstOnInstant``, BMC step 16, and step 17 on the present
       play-out, where the bug leaves the start out of the pop decided a
       cycle ahead. In ``make test-playout``, with the RTL's own play-out
       assertions removed from the earlier copy, the bound checker's
       ``FirstOnInstant`` stopped the bench
   * - ``mfh_playout.sv``
     - the last beat is loaded one beat early
     - ``LastIsKthBeat`` and ``NoneLeftBehind``, BMC step 26, and step 27
       on the present play-out
   * - ``mfh_playout.sv``
     - an abandon leaves the pending reads out of the beats to drop
     - ``NoneLeftBehind``, BMC step 30. On the present play-out the trace
       needs step 32, one past the depth of 32, so that run passes, and a
       run at depth 36 fails there. ``make test-playout`` also fails on it,
       with wrong data in ``playout_abort_mid_symbol`` and the
       ``NoDiscardPlayed`` assertion
   * - ``mfh_playout.sv``
     - no read is issued while a symbol is being sent
     - ``NoGapInSymbol``, BMC step 22, and step 23 on the present play-out

Mutation testing
----------------

``dv/mutants/mutants.tsv`` holds 60 deliberate one-line faults, 34 in control
logic and 26 in datapath. These are deliberate test bugs, applied only to
copies of the repository. The first draw took 30 rows, 5 per unit and 15 each
in control logic and datapath, a second draw added m31 to m42 for the UL
contexts, the scheduler and the egress, and a third (seed 6029) added m43 to
m45 for the play-out after its requests were registered. After the ingress,
egress, scheduler and play-out were rewritten, a fourth draw (seed 5281)
added m46 to m55 over ``mfh_ingress``, ``mfh_egress``, ``mfh_ul_sched``,
``mfh_ul_edf`` and ``mfh_ul_ctx``, five in control logic. A fifth (seed 7243)
added m56 to m70 for the five units of the time-sync core, 8 in control
logic and 7 in datapath. The bench of m48 does not build, because Verilator
5.052 stops with an internal fault on its streaming operator, so m48 left the
table and a sixth draw (seed 6113) added one control row of the scheduler in
its place. It was drawn beside the fifth and took the next free id, m71.
When the scheduler came to take sections ahead of the offer, the lines of
m38, m40 and m55 went, and a seventh draw (seed 3907) added m72 to m74 over
``mfh_ul_sched`` and ``mfh_ul_edf``, two in control logic.
Rows m11, m15, m16, m22, m23, m24, m35, m37, m38, m40, m42, m55 and m58 have
left the table because their lines are gone from the RTL. New ids go on from the highest one
in the table. ``dv/mutants/draw.py`` drew the lines once, with one seeded
``shuf`` over every candidate line of the units (or of the modules named with
``--modules``), and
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
fault was linted at ``mfh_top``, or at ``mfh_ts_top`` for the time-sync
units, before it was accepted.

``dv/mutants/run.py`` applies each fault to a copy of the repository in
``build/mutants/<id>/`` and runs the unit's own test target there. The copy
starts from the bench build that ``make test`` left, and every copy shares
one compiler cache, so only the model files that the fault changes are
compiled again. A run is stopped at its first failing test. A mutant is
killed when a test that passes without it fails, or when the simulation
stops on an assertion or the cycle watchdog. A build error, a wall-clock time-out or a missing line is never a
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
     - m21, m25, m43 to m45
     - ``test-playout``
     - 4 killed, 1 equivalent
     - m25 by 7 failing tests, m21 by the bound play-out checker's
       ``RefusedSlotReturned``, m43 by the ``FirstOnInstant`` assertion and
       m44 by ``ReleaseOnLastLoad``. m45 reverses the bits of the one-bit
       ``ready_d`` and is proved equivalent by
       ``dv/mutants/equivalent/m45.eqy``
   * - ingress
     - m12 to m14
     - ``test-ingress``
     - 3 killed
     - failing tests (5 to 15 each)
   * - section table
     - m17 to m20
     - ``test-ingress``
     - 4 killed
     - m17, m18 and m20 by failing tests (2 to 15 each), m19 by the
       ``ReceivedWithinCount`` assertion
   * - corner-turn buffer
     - m01 to m05
     - ``test-ctb``
     - 5 killed
     - m01 and m02 by the bound element checker's ``ReadDiscardFlag`` and
       ``TrackedReadValue``, m03 by the ``AdvanceFromFill`` assertion, m04
       by ``PointerInRange`` and m05 by the RAM wrapper's ``AddrInRange``
   * - timebase
     - m06 to m10
     - ``test-timebase``
     - 5 killed
     - m07 to m10 by the ``AlignedWithinHold`` assertion, m06 by the
       divider's ``DivRemainderBelowDivisor`` assertion
   * - registers
     - m26 to m30
     - ``test-timebase``
     - 4 killed, 1 equivalent
     - m26, m27 and m28 by configuration-check assertions
       (``CheckMulOverlap``, ``CheckDivOwner``,
       ``CheckDivIdleCount``), m30 by ``regs_reset_values`` and
       ``regs_read_write``. m29 survived and is proved equivalent, see below.
   * - UL contexts and intake
     - m32, m33, m36, m39
     - ``test-ul-ctx``
     - 3 killed, 1 equivalent
     - m32, m36 and m39 by failing tests, m33 proved equivalent by
       ``dv/mutants/equivalent/m33.eqy``
   * - egress
     - m31, m41
     - ``test-egress``
     - 1 killed, 1 waived
     - m31 by a failing test. m41 is waived as unreachable, with its reason
       in ``dv/mutants/waivers.tsv``
   * - time-sync PHC
     - m60, m62, m67
     - ``test-ts-phc``
     - 3 killed
     - m60 and m67 by ``ts_phc_reset_state``, m62 by the
       ``CountAddsIncrement`` assertion
   * - time-sync RX and TX
     - m57, m61, m63
     - ``test-ts-rxtx``
     - 2 killed, 1 equivalent
     - m61 by the merge order checker's ``WatchedInOrder``, m63 by the
       bench's cycle watchdog (``ts_rxtx_watchdog``). m57 reverses the bits
       of the one-bit ``in_last`` and is proved equivalent by
       ``dv/mutants/equivalent/m57.eqy``
   * - time-sync exchange
     - m56, m65, m69
     - ``test-ts-proto``
     - 3 killed
     - m56 by the report checker's ``ReportTakenOnlyForOutstanding``, m65 by
       ``ts_proto_one_step_sync``, m69 by ``ts_proto_follow_up_after_step``
   * - time-sync servo
     - m59, m64
     - ``test-ts-servo``
     - 2 equivalent
     - both change a reset value that is never read, see below
   * - time-sync registers
     - m66, m68, m70
     - ``test-ts``
     - 3 killed
     - m66 and m68 by 40 of the 42 top-level tests (software step not
       taken), m70 by 7, among them ``ts_regs`` and ``ts_sw_mode_rate``

The play-out and timebase rows were run again after the downlink changes
(``python3 dv/mutants/run.py --jobs 1 --units playout``, then ``timebase``).
The other rows of this table are from the earlier run with ``--jobs 2``.

After the merge's output registers were given a reset and the servo's step
checks moved into the PHC, the rows on those files were run again with
``JOBS=2 python3 dv/mutants/run.py --ids m57 m59 m60 m61 m62 m63 m64 m67
--jobs 2``. Each still applies by its old text, and each has the outcome
above, caught the same way (5 killed, 3 proved equivalent).

The rows of the fourth and fifth draws were run on the present RTL with
``JOBS=2 python3 dv/mutants/run.py --timeout 2400 --ids m46 ... m55 m71``, and
the rows of the corner-turn buffer and the UL contexts again after the UL
contexts were changed to free every context that falls due in its cycle
(m01 to m05, m32, m33, m36 and m39 as before, 8 killed and m33 equivalent).

.. list-table:: Mutant runs of m46 to m55 and m71
   :header-rows: 1

   * - unit
     - rows
     - test target
     - outcome
     - caught by
   * - ingress
     - m46, m47, m50
     - ``test-ingress``
     - 2 killed, 1 equivalent
     - m46 by the ``RecordWithFirstBeat`` assertion, m47 by
       ``OneOutcomePerFrame``. m50 reverses the one-bit ``format_bad`` and is
       proved equivalent by ``dv/mutants/equivalent/m50.eqy``
   * - egress
     - m49, m51, m53
     - ``test-egress``
     - 2 killed, 1 equivalent
     - m49 by ``egress_single_frame``, m51 by the ``KeepContiguous``
       assertion. m53 reverses the one-bit ``out_user_q[0]`` and is proved
       equivalent by ``dv/mutants/equivalent/m53.eqy``
   * - UL contexts
     - m52, m54
     - ``test-ul-ctx``
     - 1 killed, 1 equivalent
     - m54 by the ``OverrunHasVictim`` assertion. m52 lets each node of the
       deadline max tree take its left input on a tie, which is the same
       value, and is proved equivalent by ``dv/mutants/equivalent/m52.eqy``
       with the intake and the RAM wrapper as black boxes

The scheduler's rows, m34, m71 and m72 to m74, were run on the present RTL
with ``make mutants-ul_sched JOBS=2``, all five killed.

.. list-table:: Mutant runs of the scheduler
   :header-rows: 1

   * - rows
     - test target
     - outcome
     - caught by
   * - m34, m71 to m74
     - ``test-ul-sched``
     - 5 killed
     - m34 by the pacer's ``TakeOnlyWhenCovered`` assertion. m71 starts a
       paced packet only when the bucket exceeds its charge and is killed
       by ``pacer_exact_charge``, in which the bucket meets the charge
       exactly whenever a paced start falls due. m72 waits for an empty
       descriptor read register before the next read and is killed by the
       six ``sections_*`` tests. m73 and m74 by ``edf_distinct``

In the run of m46 to m55 and m71 the eqy proofs took 408 s (m50), 130 s (m52) and
389 s (m53) of wall time by eqy's own count, two at a time at ``JOBS=2``.
``make mutants`` was not run as a whole on this RTL, so its time under CI
run time below is that of the earlier rows alone.

The time-sync rows were run with ``JOBS=2 python3 dv/mutants/run.py --jobs 1
--units ts_phc ts_rxtx ts_proto ts_servo ts_regs``, the run that ``make
mutants`` makes for these units, here with one make at a time. It took 26 min
40 s of wall time on a loaded machine, starting from the bench builds of the
five targets and including their unmutated runs and the three eqy proofs. A
row of ``test-ts`` took about 3 minutes in that run, because the top-level
bench is rebuilt and ran all its tests. ``run.py`` now also reads the result
file that the per-test runner writes for each finished test, so such a row
stops at its first failing test. With that change m66, m68 and m70 were run
again (``python3 dv/mutants/run.py --ids m66 m68 m70``) and each was killed
by ``ts_timestamps``, the first test of the list. The rows m46 to m55 were
not run with the time-sync rows.

Mutant m29 sets the default of the multiplier operand ``mul_a`` in
``mfh_cfg_check`` to all ones. The operand register takes ``mul_a`` only when
``mul_start`` is set, and every sequencer state that sets ``mul_start`` also
assigns ``mul_a``, so the default never reaches a register.
``dv/mutants/equivalent/m29.eqy`` proves this with eqy (sby strategy, depth 2,
on partitions cut at the matched registers, with ``mul_a`` and ``mul_start``
left unmatched). ``run.py`` runs the proof for a survivor that has one and
reports it as equivalent only when eqy passes.

Mutants m59 and m64 change the reset value of a servo register that is never
read before it is loaded. The m59 register is the assertion counter
``busy_cycles_q``, which feeds only ``SampleWithin64``, and the phase leaves
``PH_IDLE`` only in a queue pop cycle, which clears the counter. The m64
register is ``int_step_q``, which is read only in ``PH_INTEGRAL``, and that
phase is entered only from ``PH_MUL_WAIT`` in the cycle that loads it. Both
arguments need the phase from reset, which partitions cut at every register
cannot see, so ``m59.eqy`` and ``m64.eqy`` work as follows:

- ``sim -w`` sets every register to its reset value, so the proof starts
  from reset.
- ``select -assert-count`` fails the proof if the mutated register reaches
  any other register (m59) or any register but ``integral_raw_q`` (m64).
- Every other register is cut into an input that both sides share, which
  leaves the phase, the mutated register and, for m64, ``integral_raw_q`` as
  state.
- One output is compared: the condition of ``SampleWithin64`` for m59, made
  an output by ``dv/mutants/equivalent/mfh_ts_servo_sample_bound.sv``, which
  is bound into the servo, and ``integral_raw_q`` for m64.
- abc pdr proves the comparison unbounded.

The cut is sound because a register outside the mutated register's fan-out
holds the same value on both sides, and the registers beyond
``integral_raw_q`` can differ only after it does. We ran each of the m57, m59
and m64 scripts once on a variant with a reachable difference (``in_last``
inverted, the counter cleared to 1, the load of ``int_step_q`` removed), and
eqy failed on each.

Row m58 reversed the bits of ``pd_q`` where the servo held its path delay. It
was killed by ``servo_far_start`` before the path delay update was rewritten
and its line left the servo.

The times of ``make mutants`` on two cores are under CI run time below.

CI run time
-----------

``.ci/run`` runs ``make lint``, ``make test``, ``make elab``, ``make
mutants`` and ``make coverage`` one after another on ``JOBS`` jobs, and
``make formal`` beside them on ``FORMAL_JOBS`` jobs (two unless set). Each
step prints its wall time and the CPU seconds (user and system) of its
processes. On a machine shared with layout runs the wall times vary by tens
of percent between runs, so we compare runs by their CPU seconds.

Most of the CPU time goes into compiling the Verilator models. Each bench is
built once, by ``make test``. ``make coverage`` only merges the coverage
files that ``make test`` left, ``make elab`` and ``make lint`` compile no
model, and ``make mutants`` starts every row from the build of ``make
test``, so a row rebuilds only the benches that read its mutated file. All
builds share one compiler cache. Within a rebuilt bench, a fault that leaves
the generated headers as they were recompiles only the model files that
change (verilated with and without m05, 2 of the 23 files of the DL buffer
bench differ). A fault that changes a generated header recompiles the whole
bench, because every model file includes the precompiled header that holds
it.

For a machine with two cores we changed how the benches are built and how
the mutant rows are scheduled. Nothing was removed: every test, seed, cycle
count, mutant row, proof and cover point is as before, and the Verilator
options that the tests depend on (``--x-assign unique``, ``--x-initial
unique``, ``--assert``, ``--coverage-line``) are unchanged.

- The unit benches other than the buffer's are compiled at ``-O0``
  (``UNIT_CFLAGS`` in ``dv/common/common.mk``). Their builds took 115 to 290
  CPU-s before, and their runs 4 s at most.
- The three buffer benches are compiled at ``-O1``, because they run for
  about 80 s in all. The DL bench runs as fast at ``-O1`` as at ``-O2``.
- The top-level bench keeps Verilator's default (``-Os`` for the model code,
  ``-O0`` for the code that runs once at start), because its 80 tests run for
  many minutes in all. Other levels were not measured for it.
- ``dv/mutants/run.py`` runs as many rows at once as there are jobs (at most
  one row per 2 GB of free memory), each with ``make -j2``, where it used to
  run one row per two cores. The verilation, link, bench run and eqy proof of a
  row are single-threaded, so one row left a core idle through them.
- eqy runs its partitions on as many jobs as there are rows, two on two
  cores, where it used to run them one at a time. The proof of m29 has 300
  partitions, each a SymbiYosys run of its own, and that of m33 has 620, each
  a Yosys ``sat`` run. Both stay complete proofs with the same strategies.
- The rows that may end in an eqy proof (m29, m33 and m45) start first, so that a
  proof does not end the step alone on one core.
- ``.ci/run`` prints the CPU seconds of each step, counted in a subshell of
  its own, and of the whole run.

The builds and runs below were measured on two cores of the shared machine
(``taskset -c 2,3``), with the compiler cache disabled, as the user and
system seconds of ``make -j2 <bench binary>`` and of ``make <bench log>``.

.. list-table:: Unit bench builds and runs, CPU-s
   :header-rows: 1

   * - bench
     - flags before
     - build before
     - run before
     - flags now
     - build now
     - run now
   * - timebase
     - ``-O2``
     - 272
     - 4.3
     - ``-O0``
     - 80
     - 36.5
   * - registers
     - ``-O0``
     - 153
     - 3.9
     - ``-O0``
     - 128
     - 3.5
   * - buffer, DL
     - ``-O2``
     - 169
     - 41.2
     - ``-O1``
     - 131
     - 41.2
   * - buffer, UL
     - ``-O2``
     - 135
     - 24.7
     - ``-O1``
     - 115
     - 29.3
   * - buffer, ``ctb_props``
     - ``-O2``
     - 122
     - 11.2
     - ``-O1``
     - 79
     - 8.8
   * - ingress and section table
     - ``-Os``
     - 196
     - 0.6
     - ``-O0``
     - 97
     - 3.5
   * - play-out
     - ``-O2``
     - 122
     - 0.1
     - ``-O0``
     - 47
     - 0.3
   * - UL contexts and intake
     - ``-O2``
     - 209
     - 1.1
     - ``-O0``
     - 72
     - 12.8
   * - UL scheduler and pacer
     - ``-O2``
     - 290
     - 0.5
     - ``-O0``
     - 93
     - 4.2
   * - egress
     - ``-O2``
     - 115
     - 1.0
     - ``-O0``
     - 57
     - 9.8
   * - all unit benches
     -
     - 1,784
     - 88.7
     -
     - 898
     - 149.9

The registers bench was already at ``-O0``, so its two builds differ by the
load of the machine only. The top-level bench took 350 CPU-s to build. The
timebase bench at ``-O1`` built in 153 CPU-s and ran in 7.5 s. The DL
buffer bench at ``-O0`` built in 78 CPU-s, but its run had passed only 7 of
its 10 tests after 110 CPU-s, when we stopped it, against 41 s for all ten at
``-O2``.

We ran ``.ci/run`` on a clean clone of the tree with an empty HOME,
``JOBS=2`` and ``taskset -c 2,3``. The run passed. Its two cores were shared
with other jobs, at a load average of 7 to 10 on the four-core machine, so
its wall times are longer than two idle cores would give. The run before
these changes had two cores that no other process used, and printed no CPU
seconds.

.. list-table:: ``.ci/run``, two cores, ``JOBS=2``
   :header-rows: 1

   * - step
     - wall time now
     - CPU-s now
     - wall time before
   * - ``make lint``
     - 20 s
     - 9
     - 16 s
   * - ``make test``, 265 passed
     - 1,710 s
     - 1,858
     - 1,703 s
   * - ``make elab``
     - 11 s
     - 8
     - 10 s
   * - ``make mutants``, 33 killed, 2 equivalent, 1 waived
     - 1,344 s
     - 2,259
     - 2,421 s
   * - ``make coverage``, 99.4% of lines, 98.4% of branches, 108 of 108
       cover points
     - 4 s
     - 3
     - not recorded
   * - ``make formal`` beside the steps above, 12 proofs passed
     - 816 s
     - 508
     - 592 s
   * - whole run
     - 3,089 s (51 min 29 s)
     - 4,645
     - 4,154 s (69 min 14 s)

In this run ``.ci/run`` still counted the CPU seconds of each step in the
main shell, and it printed 2,366 CPU-s for ``make test``, which included the
508 CPU-s of ``make formal`` because the formal job ended during the test
step. The table gives the difference. Each step has been counted in a
subshell of its own since.

A second run of the same kind, after that change, also passed (2 equivalent, 33 killed, 1 waived in
``make mutants``). It took 3,058 s (50 min 58 s) and 4,713 CPU-s in all, of which
``make lint`` took 10, ``make test`` 1,942, ``make elab`` 6, ``make mutants``
2,216, ``make coverage`` 3 and ``make formal`` 532.

The run of the release tree, with the registered play-out and two more
top-level tests, passed in the same way (``taskset -c 2,3``, ``JOBS=2``) while
layout and a gate-level run used the other two cores. It took 2,593 s
(43 min 13 s) and 4,103 CPU-s in all: ``make lint`` 24 s and 10 CPU-s,
``make test`` (267 passed) 1,594 s and 1,810, ``make elab`` 12 s and 5,
``make mutants`` (32 killed, 3 equivalent, 1 waived) 959 s and 1,684,
``make coverage`` 4 s and 4, and ``make formal`` beside them 752 s and 586.

Of the CPU seconds of ``make test``, the unit bench builds take about 900
(table above), the top-level bench build 350, and the 80 top-level tests 526
by Verilator's own count (``top_normal_cp`` is the longest at 30 s). In ``make
mutants`` the eqy proof of m29 took 317 CPU-s and 337 s by eqy's own count,
and that of m33 54 CPU-s and 59 s.

Two-core budget
~~~~~~~~~~~~~~~

With the time-sync core, ``.ci/run`` took 11,079 CPU-s on 8 cores: ``make
test`` 3,465, ``make mutants`` 6,753 (60 rows) and ``make formal`` 838. On two
cores that is over 90 minutes. We measured where the time goes, piece by
piece, on the shared machine (``nice -n 10``, at most two jobs, a load average
of 8 to 12 from layout runs), and then cut what could be cut without changing
any test, row or proof.

The builds were timed as the user and system seconds of ``make -j2 <bench
binary>`` with the compiler cache disabled (``CCACHE_DISABLE=1``), with
Verilator's own share timed apart. The runs were timed as ``make <bench log>``,
and for the top-level benches as ``make test-top``, ``make test-ts`` and
``make test-ts-int`` with ``JOBS=1``.

.. list-table:: Bench builds and runs, CPU-s
   :header-rows: 1

   * - bench
     - build
     - of it Verilator
     - run
   * - buffer, DL (``-O1``)
     - 120
     - 2.5
     - 58.2
   * - buffer, UL (``-O1``)
     - 95
     - 2.1
     - 38.1
   * - buffer, ``ctb_props`` (``-O1``)
     - 53
     - 1.5
     - 15.0
   * - timebase
     - 89
     - 7.2
     - 48.3
   * - registers
     - 162
     - 7.8
     - 3.7
   * - ingress and section table
     - 96
     - 7.2
     - 5.0
   * - play-out
     - 52
     - 1.0
     - 0.6
   * - UL contexts and intake
     - 73
     - 5.2
     - 20.4
   * - UL scheduler and pacer
     - 96
     - 6.6
     - 8.3
   * - egress
     - 60
     - 1.8
     - 17.7
   * - time-sync PHC
     - 40
     - 0.5
     - 2.4
   * - time-sync registers
     - 46
     - 0.8
     - 0.1
   * - time-sync exchange
     - 87
     - 8.2
     - 10.8
   * - time-sync RX and TX
     - 96
     - 12.8
     - 9.0
   * - time-sync servo
     - 75
     - 2.8
     - 5.1
   * - time-sync top level, 42 tests
     - 112
     - 2.0
     - 149.6
   * - scheduler top level, 84 tests and the cover points
     - 358
     - 10.0
     - 833.3
   * - integration, 1 test (Verilator's default levels)
     - 500
     - 11.2
     - 17.7
   * - integration, 1 test (``-O0``)
     - 390
     -
     - 64.5
   * - all, as built before
     - 2,211
     - 91
     - 1,243

The C++ compile is nearly all of every build. A unit bench builds in one to
three minutes of CPU and runs in seconds, and only the three buffer benches,
the timebase and the two top-level benches run for longer.

A mutant row rebuilds the benches that read its mutated file, and the
compiler cache saves little there. In m31, 5 of the 28 compilations of the
egress bench were cache hits, and the rebuild took 47 CPU-s against 60 without
a cache. The fault changes the generated header of
the bench, and every model file includes the precompiled header that holds
it. So a row costs about one build of its bench, whatever the cache holds.

The eqy proofs of m50 and m53 had one partition for each bit of every net,
1,892 for the ingress and 1,198 for the egress, each a Yosys run of its own.
With ``join *`` every net is one partition (99 and 97), the same 6,653 output
bits of the ingress are compared, and fewer bits are left as free inputs.
The sat strategy at depth 2 passed the ingress with the input of
``check_format_bad_q``, a register without reset, inverted, so both proofs
now use the sby strategy (smtbmc with yices, depth 2), which fails on that
fault. Each new script failed on a variant with that inverted register input
(m50) or with ``m_axis_tuser_o`` inverted (m53), and passed on the mutant.

We then probed the other proofs that used the sat strategy, each with one
planted variant of its module applied to the gate side:

- m33: the mutated line made ``own_d = !own_q``. The proof fails, as it must.
- m45: ``ready_q``, a register with reset, loaded with ``!ready_d``. The
  proof fails.
- m52: ``tree_q``, a register without reset, loaded with ``~tree_d`` on top
  of the mutant. The sat proof passed, so m52 now uses one partition a net
  and the sby strategy as well, which fails on this variant and passes on the
  mutant. A second variant, the smaller input taken on the mutated line,
  fails under the old script too.
- m57: ``out_last_q`` loaded with ``!in_last``. The proof fails.

- m29: on top of the mutant, the operand of the one state that multiplies by
  the product (``mul_a = MUL_A_W'(product)``) XORed with 1. The proof fails
  in partition ``mul_a_q``, as it must, after 187 s on two jobs (eqy
  ``-j 2`` on the script as it stands).

The proofs of m59 and m64 use the sby strategy and were probed when they were
written, above.

.. list-table:: eqy proofs of the mutant, CPU-s
   :header-rows: 1

   * - row
     - before (sat, one partition a bit)
     - now (sby, one partition a net)
   * - m50
     - 463 (``-j 1``)
     - 210 (``-j 1``)
   * - m53
     - 525 (``-j 1``)
     - 257 (``-j 1``)
   * - m52
     - 107 (``-j 1``)
     - 97 (``-j 2``)

The changes:

- A mutant row runs the benches of its target one at a time and stops at the
  first failing test, so no bench is built after an earlier one has killed
  the row. The benches that read the mutated file (those that make would
  rebuild) run first. In the buffer's target the cheapest bench runs first
  (``ctb_props``, then UL, then DL). A row that survives still runs every
  bench, so no outcome changes.
- The unmutated result of each target is taken from the log and exit status
  that ``make test`` left in ``build/test/``, when both are newer than every
  file of the tree. Otherwise the target runs again, as before.
- The integration bench is compiled at ``-O0``, which saves about 60 CPU-s
  (table above).
- ``make formal`` starts ``formal-playout`` first, because its cover run is
  the longest single task.

Measured with ``dv/mutants/run.py --jobs 1`` at ``JOBS=2`` on the build of
``make test``: m26 (registers, killed by the register bench) took 127 CPU-s,
where it used to run the timebase bench again (48 s) and the unmutated
target (52 s) as well. m03 and m06 took 179 CPU-s together, m03 killed by
``ctb_props`` before the UL and DL benches were built.

We also measured, and did not take, building the mutant benches without
line coverage: it saves about 10% of a build (egress 54 against 60 CPU-s,
registers 147 against 162, both at ``-j1``).

We also started the top-level bench with its model code at ``-O2``
(``OPT_FAST``). One model file alone had taken over 6 minutes of CPU when we
stopped the build, against 358 CPU-s for the whole build at the default
``-Os``, so it was not taken and its run time was not measured.

After these changes we ran ``.ci/run`` once on two cores, on a clean clone of
main at de0d035 with an empty HOME (``env -i HOME=/tmp/ci2home PATH="$PATH"
CI=true JOBS=2 taskset -c 0,1 bash .ci/run``). Two layout runs were pinned to
the other six cores. The figures are those that ``.ci/run`` printed.

.. list-table:: ``.ci/run``, two cores, ``JOBS=2``
   :header-rows: 1

   * - step
     - wall time
     - CPU-s
     - result
   * - ``make lint``
     - 18 s
     - 11
     - passed
   * - ``make test``
     - 2,083 s
     - 3,286
     - 407 passed, 0 failed
   * - ``make elab``
     - 7 s
     - 6
     - passed
   * - ``make mutants``
     - 2,558 s
     - 4,446
     - failed, see below
   * - ``make coverage``
     - 15 s
     - 6
     - 99.6% of 3,471 lines, 98.5% of 960 branches, 109 of 109 cover points
   * - ``make formal`` beside the steps above
     - 889 s
     - 825
     - 20 proofs passed, the play-out cover in 529 s
   * - whole run
     - 4,681 s (78 min 1 s)
     - 8,584
     - failed

Every unmutated result came from ``make test``. ``make mutants`` reported 54
rows (43 killed, 9 proved equivalent, 2 waived) and then stopped with an
error in row m66. The per-test runner of ``test-ts`` clears its result files
when it starts, and the mutant's copy held those of ``make test``, one of
which was removed while ``run.py`` read it. The rows m66 to m71 were not
reported. ``run.py`` now leaves the result files out of the copy and skips a
file that is removed while it reads. With that change m66, m68 and m70 were
run again (``JOBS=2 taskset -c 0,1 python3 dv/mutants/run.py --ids m66 m68
m70``), and each was killed by ``ts_timestamps``. That took 588 CPU-s,
including the rebuild of the time-sync top-level bench and its unmutated run,
for which no result of ``make test`` was there to reuse.

After the change ``.ci/run`` passed on a clean clone of 77be732 with an empty
HOME and ``JOBS=8``, with two layout runs on six of the eight cores (load
average about 20). It took 1,964 s (32 min 44 s) and 10,716 CPU-s: ``make
test`` 936 s and 4,073 CPU-s (407 passed, 0 failed), ``make mutants`` 981 s
and 5,534 CPU-s (60 rows, 49 killed, 9 proved equivalent, 2 waived), ``make
formal`` 1,561 s and 1,077 CPU-s (20 passed), and coverage as above. It was
not run on two cores again.

The run stays inside the bound of 120 minutes but not well under 60. ``make
test`` alone took 35 minutes of two cores, and the mutant rows still cost
about one bench build each.

Second two-core pass
~~~~~~~~~~~~~~~~~~~~

We then measured the two top-level benches and the mutant rows on two cores
of our own (``nice -n 10 taskset -c 0,1``, at most two jobs, layout runs on
the other six cores). Builds were timed as the user and system seconds of
``make -j2 <bench binary>`` with ``CCACHE_DISABLE=1``, single tests by
Verilator's own CPU count, whole benches as the user and system seconds of
``make test-top`` or ``make test-ts`` at ``JOBS=2``, and a mutant row as those
of ``dv/mutants/run.py --ids <row> --jobs 1`` on the build of its target.

A profile (``perf record``) of ``top_normal_cp`` on the top-level bench, as it
was built, put 38% of the run in two functions of the Verilator runtime
library, ``VerilatedContext::assertCtlGet`` and ``assertOnMask``. The model
has 758 assertions, and each one calls ``assertCtlGet`` twice in every
evaluation to learn whether it is on. The library is compiled in files of its
own, so these calls are never inlined, and it was compiled at ``-Os`` in the
top-level benches and at ``-O0`` in the unit benches, because ``-CFLAGS``
applies to it as well. Most of the rest of the run is the model itself.

.. list-table:: Second pass, CPU-s
   :header-rows: 1

   * - measurement
     - before
     - now
   * - ``top_normal_cp``, one run
     - 45.1
     - 28.7 (36.0 with only the library at ``-O2``)
   * - four top-level tests on their seeds (``top_prefetch_on_last_beat``,
       ``top_random_commits_1``, ``top_layers_1_to_16``, ``top_busy_writes``)
     - 97.8
     - 69.3
   * - top-level bench build
     - 478
     - 293
   * - ``make test-top``, 92 passed
     - not measured
     - 602 (model code at ``-O1``, not yet grouped)
   * - time-sync top-level bench build
     - 138
     - 132
   * - ``make test-ts``, 42 passed
     - 187
     - 136
   * - integration bench build
     - 378
     - 184
   * - integration test
     - 64.5 (table above)
     - 56.1
   * - timebase bench run
     - 53.5
     - 38.7
   * - buffer benches, build and run of all three
     - 379 (table above)
     - 366
   * - row m31, egress, killed by ``egress_bench``
     - 49.1
     - 42.9
   * - row m66, time-sync registers, killed by ``ts_timestamps``
     - 132.3
     - 97.6

The builds of the "now" column compile the runtime library at ``-O2`` without
the compiler cache, about 35 CPU-s that ``make test`` spends only once. The
buffer benches took it from the cache. The
m31 figures differ only in the slow precompiled header, and the m66 figures
only in the level of the rebuilt model code.

The changes:

- The C++ levels are passed to the generated makefile as ``OPT_FAST``,
  ``OPT_SLOW`` and ``OPT_GLOBAL`` (``UNIT_OPT``, ``BUFFER_OPT`` and
  ``TOP_OPT`` in ``dv/common/common.mk``), no longer as ``-CFLAGS``. The model
  code keeps its level (``-O0`` in the unit benches and the integration bench,
  ``-O1`` in the buffer benches), and the runtime library is compiled at
  ``-O2`` in every bench. It has the same flags everywhere, so the compiler
  cache builds it once per run.
- The two top-level benches compile their model code at ``-O1`` instead of
  Verilator's default ``-Os``. It builds faster and runs faster.
- The top-level, time-sync top-level and integration benches are verilated
  with ``--output-groups 4``. Of the 103 files of the scheduler's bench, 72
  were under 20 KB. The smallest took 1.2 CPU-s to compile, nearly all of it
  spent loading the precompiled header of 105 MB. The egress bench, asked for four
  groups, came out as before, so the unit benches are not grouped.
- Each bench builds the precompiled header of its fast code first. Where the
  slow code has the same level (unit and buffer benches), the slow header then
  comes from the compiler cache. In the egress bench each header took 5.6 to
  7.4 CPU-s, about a quarter of the build.
- A mutant's copy compiles a rebuilt top-level bench at ``-O0``
  (``COPY_ARGS`` in ``dv/mutants/run.py``), because the row stops at its first
  failing test. The rows of ``test-ts`` (m66, m68, m70) are killed by
  ``ts_timestamps``, the first test in its list. A row of a top-level bench
  that survived would run every test at ``-O0``.
- ``make test`` and ``make formal`` start their long targets first in the
  order listed. The filter that picked them kept the order of the included
  files, so the integration bench, the longest build, started fourth. The
  covers of the play-out and servo proofs, the egress proof and the buffer
  proofs now start first.

We measured and did not take the runtime library at ``-O3`` (``top_normal_cp``
37.2 CPU-s against 36.0 at ``-O2``). Nothing was changed in the eqy proofs. In
the run at de0d035 the nine rows that end in a proof (m29, m33, m45, m50,
m52, m53, m57, m59, m64) start first, and by the times of their log files
they took about 18 of the 38 minutes of ``make mutants``. The mutant table
names a target, not a test, and a unit bench runs its tests in one process in
a fixed order, so no kill test could be moved to the front.

With these changes we ran ``.ci/run`` once on two cores, on a clean clone of
8844c00 with an empty HOME (``env -i HOME=/tmp/ci2bhome PATH="$PATH" CI=true
JOBS=2 nice -n 5 taskset -c 0,1 bash .ci/run``), with two layout runs pinned
to the other six cores. The figures are those that ``.ci/run`` printed.

.. list-table:: ``.ci/run``, two cores, ``JOBS=2``
   :header-rows: 1

   * - step
     - wall time
     - CPU-s
     - at de0d035
     - result
   * - ``make lint``
     - 20 s
     - 12
     - 18 s, 11
     - passed
   * - ``make test``
     - 2,021 s
     - 2,646
     - 2,083 s, 3,286
     - 407 passed, 0 failed
   * - ``make elab``
     - 9 s
     - 8
     - 7 s, 6
     - passed
   * - ``make mutants``
     - 2,393 s
     - 4,120
     - 2,558 s, 4,446 (stopped at m66)
     - 49 killed, 9 proved equivalent, 2 waived
   * - ``make coverage``
     - 21 s
     - 6
     - 15 s, 6
     - 99.6% of 3,471 lines, 98.5% of 960 branches, 109 of 109 cover points
   * - ``make formal`` beside the steps above
     - 1,195 s
     - 957
     - 889 s, 825
     - 20 passed
   * - whole run
     - 4,465 s (74 min 25 s)
     - 7,752
     - 4,681 s, 8,584
     - passed

The run passed, and every row of the mutant table was reported, but it is
still far from the aim of well under 60 minutes on two cores. ``make test``
took 640 CPU-s less than before. Its wall time hardly fell, because ``make
formal`` took 132 CPU-s more than at de0d035 and ran beside it. The 91
top-level tests took 654.7 CPU-s by Verilator's own count, against 728.4 at
de0d035, a smaller cut than on our two quiet cores (``top_normal_cp`` 37.7
CPU-s here, 26.8 there), so the CPU seconds of one bench run vary by up to 40%
with the load of the machine. ``make mutants`` took 326 CPU-s less. The rows
that end in an eqy proof and the rebuild of a unit bench in every killed row
are most of what is left.

After 35 top-level tests were added (13 of the scheduler, 22 of the
time-sync core), ``.ci/run`` passed on a clean clone of b17d207 with an
empty HOME and ``JOBS=8``, with two layout runs on six of the eight cores
(load average about 30 at the end). It took 1,459 s (24 min 19 s) and
6,283 CPU-s: ``make test`` 602 s and 2,191 CPU-s (442 passed, 0 failed),
``make mutants`` 833 s and 3,417 CPU-s (49 killed, 9 proved equivalent, 2
waived), ``make formal`` 1,096 s and 651 CPU-s (20 passed), coverage 99.6%
of 3,471 lines, 98.5% of 960 branches and 111 of 111 cover points.

On two cores of the same host (``env -i HOME=... PATH="$PATH" CI=true JOBS=2
nice -n 5 taskset -c 0,1 bash .ci/run`` on a clean clone of 2987f05, which
differs from b17d207 in documents only), with two layout runs on the other
six cores, it passed in 2,489 s (41 min 29 s) and 4,689 CPU-s: ``make
lint`` 11 s and 6 CPU-s, ``make test`` 985 s and 1,534 CPU-s (442 passed, 0
failed), ``make elab`` 7 s and 6, ``make mutants`` 1,479 s and 2,696 CPU-s
(49 killed, 9 proved equivalent, 2 waived), ``make coverage`` 7 s and 4,
``make formal`` beside them 483 s and 440 CPU-s (20 passed). Against the
run at 8844c00 above, the proofs, which have not changed, took 440 CPU-s
against 957, so most of the drop from 74 minutes is the host, and a host
of the earlier speed may again take over an hour.

On the same host with all eight cores idle, ``.ci/run`` passed on a clean
clone of 64f4084 (documents changed only since b17d207) in 691 s (11 min 31
s) and 4,686 CPU-s: ``make test`` 248 s and 1,618 CPU-s (442 passed, 0
failed), ``make mutants`` 426 s and 2,597 CPU-s (49 killed, 9 proved
equivalent, 2 waived), ``make formal`` 436 s and 453 CPU-s (20 passed), the
other steps 17 s together.

After the repairs of the release (the read-ahead UL scheduler, the
timebase's step and stop, the check's build bound and clock margin, the
empty last beat, the servo's enable and the merge's close of a cut frame)
and 95 more tests, ``.ci/run`` passed on a clean clone of 9cadb25 with an
empty HOME and ``JOBS=8``, beside two layout runs, a gate-level run and a
synthesis (load average 28 at the end). It took 814 s (13 min 34 s) and
3,879 CPU-s: ``make test`` 340 s and 1,491 CPU-s (537 passed, 0 failed),
``make mutants`` 448 s and 2,082 CPU-s (50 killed, 9 proved equivalent, 1
waived), ``make formal`` 354 s and 289 CPU-s (20 passed), coverage 99.6% of
3,647 lines, 98.9% of 1,002 branches and 111 of 111 cover points, and lint
and elab 10 s together.

On two cores (``env -i HOME=... PATH="$PATH" JOBS=2 nice -n 5 taskset -c
0,1 bash .ci/run`` on a clean clone of 61f4ccc, which differs from 9cadb25
in documents only), with three or four layout runs on all eight cores and
not kept off those two (load average about 12), it passed in 2,914 s (48
min 34 s) and 4,180 CPU-s: ``make lint`` 8 s, ``make test`` 1,268 s and
1,591 CPU-s (537 passed, 0 failed), ``make elab`` 4 s, ``make mutants``
1,621 s and 2,229 CPU-s (50 killed, 9 proved equivalent, 1 waived), ``make
coverage`` 13 s, and ``make formal`` beside them 538 s and 346 CPU-s (20
passed).
