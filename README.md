# Mevagissey-FH

Mevagissey-FH is a radio-unit fronthaul burst scheduler for 16 spatial layers
on one 100 Gb/s Ethernet port, written in SystemVerilog for one 320 MHz clock.
Its corner-turn buffer turns one-layer fronthaul packets into all-layer
resource-element beats for the precoder, and all-layer combiner beats back
into one-layer packets for the uplink. Carrier size (up to 275 PRBs), layer
count and symbol timing are chosen at run time through APB registers.

```
            +-----------+   row writes   +--------+  column reads  +---------+
 MAC  ----> |  ingress  | -------------> | DL CTB | -------------> | playout | ----> precoder
 (AXIS)     +-----------+                +--------+                +---------+
               |     \ descriptors                                     ^
               |      v                                                 |
               |   +---------------+        +----------+   instants     |
               |   | section table | <----- | timebase | ---------------+
               |   +---------------+        +----------+ <---- PTP time, step
               |                                  |
 MAC  <---- +--------+ <- +----------+  row reads  +--------+  column writes
 (AXIS)     | egress | <- | UL sched | <---------- | UL CTB | <------------- combiner
            +--------+    +----------+             +--------+
                ^  pacer      ^
                +-------------+          regs (APB) configures everything
```

The buffer stores element (layer l, RE k) in bank (k + l) mod 16 at word
l x 207 + floor(k / 16), so a 16-RE row of one layer at any start and a
16-layer column at one RE each touch 16 distinct single-port banks. The
permutation in both formats is a rotation, done by a log-depth rotator.

## Features

- Corner-turn buffer (`mfh_ctb`), one parameterized module placed twice: the
  downlink with three slots (row writes, column reads) and the uplink with
  two (column writes, row reads). Sixteen single-port banks per slot, per-bank
  address generation, lane enables for partial rows, a log-depth rotator on
  each side, slot ownership by a modulo ring, and a clear engine that zeroes a
  whole slot in 3,312 cycles, several slots in parallel.
- Timebase: block time from `time_ns_i` six cycles back, alignment by a
  sequential divider on enable, after a time step and on a slot-period
  change, a symbol generator with per-symbol configuration snapshots, and
  trackers that fire window open and close, prefetch, play-out and symbol
  start on exact cycles. A time step abandons every symbol in flight and the
  schedule resumes 11,000 ns later.
- Ingress: 512-bit AXI4-Stream with `tready` high in every cycle outside
  reset, the five checks in order with one counter per outcome, sequence
  state per message type and stream, and row writes straight into the buffer.
- Section table: 64 direct-mapped descriptors per DL context, packets of a
  section in ascending PRB order, missing sections counted at prefetch.
- Play-out: prefetch, fill and hold, the first precoder beat on the exact
  cycle of the play-out instant and one beat per RE after it, with an abort
  beat on a time step.
- Registers: APB4 slave with shadow and active sets, COMMIT applied at the
  timebase's slot boundary, the configuration check with eleven refusal
  codes, level interrupts and 19 saturating counters. The C header is
  `sw/mfh_regs.h`.

The interface is specified in `doc/interface.rst`. The uplink scheduler,
pacer and egress framer are specified there but not built yet (see known
issues).

## Layout

| path | contents |
|---|---|
| rtl/ | the design, one module per file, file list rtl/mfh_top.f |
| dv/ | unit testbenches, the top-level testbench and reference model, mutants |
| formal/ | SymbiYosys proofs |
| model/ | Murphi models of the DL and UL slot rings |
| syn/ | OpenROAD-flow-scripts configuration and constraints for ASAP7 |
| sw/ | C register header |
| doc/ | interface specification, design review, test plan, results |

## Running

The test command is `make lint test elab mutants coverage formal`, which is what CI
runs. Builds and test runs go side by side on `JOBS` jobs, the core count unless it
is set (`make test JOBS=2`).

| target | what it does |
|---|---|
| make lint | Verilator -Wall and slang on the full-size and 64-PRB builds, and the Verible format check of every RTL file |
| make test | every unit test and the top-level tests, each bench built once, one total line |
| make elab | Yosys read_slang on the whole design, fails on a latch, loop, undriven or multiply driven net |
| make mutants | planted one-line faults, each built into its row's unit bench and run there, for units whose own tests pass |
| make coverage | line and branch coverage of rtl/ over the unit and top-level tests against 90%, and the test plan's cover points (exclusions in dv/coverage/exclusions.tsv) |
| make formal | every SymbiYosys proof |
| make model | Murphi models of the slot rings (outside CI, needs the rumur package) |
| make synth | full-size synthesis on ASAP7 with timing and the rotator area share (outside CI) |
| make pnr | place and route on ASAP7 at MAX_PRB_P = 64 from the same config (outside CI) |

Verilator 5, slang, Yosys with read_slang, SymbiYosys and OpenROAD-flow-scripts
are expected on PATH. `.ci/run` installs the Debian packages it needs.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| stall cycles, one row write and one column read per clock, offsets 0 to 15, layers 1 to 16 | 0 | 0 | make test-ctb |
| ingress stall cycles and play-out gaps at the top level | 0 | 0 | make test-top |
| first DL beats on the exact cycle of their instant | all | 1,121 of 1,121 | make test-top |
| rotators' share of standard-cell area, macros excluded | under 15% | 4.79% (downlink only) | make synth |
| worst setup slack at the slow corner, full size, after synthesis | 0 or more | +462.3 ps | make synth |
| skew and address functions conflict-free and injective | proved | proved at full size | make formal-ctb |
| nothing lost or duplicated through the DL buffer, 4 banks, 4 layers, 8 elements | proved | bounded, depth 24 | make formal-ctb |
| play-out starts on its instant and runs without a gap | proved | bounded, depth 45 | make formal-playout |
| DL and UL slot ring models | no error | no error, 201,527 and 36,584 states | make model |
| planted one-line faults caught | all, at most two waived | 29 of 30 killed, 1 proved equivalent (eqy) | make mutants |

The synthesis figures are in `doc/results.rst`, the test plan in
`doc/test_plan.rst`, the review findings and the tests that cover them in
`doc/design_review.rst`, and the ring models in `doc/models.rst`.

## Known issues

- The uplink scheduler, pacer and egress framer are not built. `comb_ready_o`
  stays 0, the MAC transmit port stays idle, and the uplink buffer sits in
  `mfh_top` with idle ports.
- UL C-plane descriptors pass checks 1 to 4 and count as stored, but no UL
  context keeps them, so a second descriptor for one entry is not refused.
- The uplink acceptance figures (a full symbol within 1.05 times its line
  time, the pacer's 1 us window) and the proof that egress sequence numbers
  rise per stream are not measured, because the uplink is not built.
- `make pnr` has not completed. At `MAX_PRB_P = 64` the block is still about
  144,000 cells, because only the macros shrink with the carrier, so a
  layout split by unit is needed. The run was stopped in global placement.
  The gate-level run from X in Icarus has not been run.
- The `make synth` figures cover the downlink only. Synthesis removes the
  uplink buffer while its ports are idle.
- The DL no-loss proof is bounded at depth 24, which does not reach the reuse
  of a slot after its clear (about 29 cycles at the proof size). An
  unbounded run with abc pdr did not finish. Slot reuse is covered by
  simulation only.
- A packet whose slot is taken while its beats are stalled is counted in
  `DL_UNDERRUN` when its next beat arrives, so one whose tail never arrives
  is not counted.
- The coverage target (90% of lines and branches) is not built yet.
- CI runs well past its ten-minute aim: `.ci/run` took 27 minutes on an
  8-core machine, of which `make mutants` took 14 and `make test` 13, most of
  it Verilator builds.
- The top-level tests keep out stimulus where the specification leaves the
  cycle open: clearing ENABLE during a play-out, frames while the timebase
  aligns, and an abandon within 8 cycles of a frame's first beat.
