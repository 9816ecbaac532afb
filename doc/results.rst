Measured results
================

Synthesis
---------

``make synth`` runs the stock OpenROAD flow scripts on ASAP7 at full size
(``MAX_PRB_P = 275``) from ``syn/config.mk`` and ``syn/constraints.sdc``. Yosys
reads the RTL through slang with ``SYNTHESIS`` defined, and the RAM wrapper
maps every bank to ``fakeram7_2048x39`` macros. The netlist is then timed in
OpenSTA with ideal wires at the slow (WC) and fast (BC) corners, and
``syn/report.py`` prints the figures below from the Yosys statistics and the
timing report. It fails on a figure it cannot read, on a rotator share of 15%
or more, and on negative setup slack at WC.

The constraints have one 320 MHz clock (3,125 ps) with 50 ps of uncertainty.
Every input and output has a maximum delay of 30% of the period. The minimum
input delay is 10% of the period and the minimum output delay is zero.
Before placement the synchronized reset is a single unbuffered net to every
flop, so paths launched by the reset synchronizer are excluded until clock
tree synthesis (``syn/reset_timing.tcl``).

We keep every ``mfh_rotator`` instance as a module of its own
(``syn/keep_rotators.tcl``), so that its cell area can be read from the
statistics. The rotator share is the summed area of those modules over the
standard-cell area of the whole block, macros excluded.

.. list-table:: make synth, full size
   :header-rows: 1

   * - figure
     - value
   * - standard cells
     - 146,588
   * - standard-cell area
     - 20,057.6 um2
   * - macro area
     - 322,314.3 um2
   * - rotator instances
     - 4
   * - rotator area
     - 960.6 um2
   * - rotator share (limit under 15%)
     - 4.79%
   * - worst setup slack at WC
     - +462.3 ps
   * - worst hold slack at BC
     - -47.4 ps

The figures were measured on the design as committed with the uplink
scheduler, pacer and egress framer not yet built. The top level ties the
uplink buffer's requests to zero, so Yosys removes that buffer with its banks
and rotators, and the table covers the downlink path alone: 48 banks of two
``fakeram7_2048x39`` each, one ``fakeram7_256x32`` for the section table, the
downlink write and read rotators and their two 16-lane enable rotators. The
worst setup path is the APB read multiplexer from ``paddr_i`` to
``prdata_o``, which sits between the 30% input and output budgets. Hold slack
before clock tree synthesis is reported but not checked, because hold is
repaired in layout. Synthesis took about 16 minutes on a shared 8-core
machine.

Layout
------

``make pnr`` runs the same config and constraints through placement, clock
tree synthesis and routing at ``MAX_PRB_P = 64``, where the wrapper maps a
bank to three ``fakeram7_256x32`` macros. ``syn/report.py`` then checks the
router's DRC count, that every signal net has wires, and the setup and hold
slack at both corners with extracted parasitics.

The layout has not been completed, so no layout figure is claimed. At
64 PRBs the synthesized block still has 144,427 cells, because only the
macros shrink with the carrier. A smaller carrier therefore does not bring
the block under 40,000 cells, and the layout has to be split by unit
instead, which is not built yet. A run of ``make pnr`` got through
synthesis, floorplan (176,592 um2 core at 40% utilization, 145 macros placed)
and into global placement before it was stopped. The flow itself was checked
on a reduced corner-turn buffer alone (``LANES_P = 4``, 8 PRBs, 9,500 cells)
through floorplan, placement, clock tree synthesis with the reset exception
removed, and global route. Its detailed route was stopped at 80% to free
memory.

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
       ``a_div_remainder_below_divisor`` assertion
   * - registers
     - m26 to m30
     - ``test-timebase``
     - 4 killed, 1 equivalent
     - m26, m27 and m28 by configuration-check assertions
       (``a_check_mul_overlap``, ``a_check_div_owner``,
       ``a_check_div_idle_count``), m30 by ``regs_reset_values`` and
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
