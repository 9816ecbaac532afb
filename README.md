# Mevagissey-FH

This repository holds two blocks of a massive-MIMO radio unit, both in
SystemVerilog on one 320 MHz clock and one 100 Gb/s Ethernet port: the
fronthaul burst scheduler (`mfh_top`) and the time-sync core
(`mfh_ts_top`), the PTP slave port whose clock drives the scheduler's time.

## Fronthaul scheduler

Mevagissey-FH is a radio-unit fronthaul burst scheduler for 16 spatial layers
on one 100 Gb/s Ethernet port, written in SystemVerilog for one 320 MHz clock.
Its corner-turn buffer turns one-layer fronthaul packets into all-layer
resource-element beats for the precoder, and all-layer combiner beats back
into one-layer packets for the uplink. Carrier size (up to 275 PRBs), layer
count and symbol timing are chosen at run time through APB registers.

This is release 1.0. Every feature below is built and runs at the top level,
every acceptance figure of the specification is measured by the make target
named beside it, and every test passes. The layout of the block on ASAP7
has not been completed. The known issues below describe it with the best
figures reached.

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

### Features

- Corner-turn buffer (`mfh_ctb`), one parameterized module placed twice: the
  downlink with three slots (row writes, column reads) and the uplink with
  two (column writes, row reads). Sixteen single-port banks per slot, per-bank
  address generation, lane enables for partial rows, a log-depth rotator on
  each side, slot ownership by a modulo ring, and a clear engine that zeroes a
  whole DL slot in 16 x ceil(12 x `MAX_PRB_P` / 16) cycles (3,312 at 275
  PRBs, 768 at 64), several slots in parallel.
- Timebase: block time from `time_ns_i` six cycles back, alignment by a
  sequential divider on enable, after a time step and on a slot-period
  change, a symbol generator with per-symbol configuration snapshots, and
  trackers that fire window open and close, prefetch, play-out and symbol
  start on exact cycles. A time step abandons every symbol in flight and the
  schedule resumes 11,000 ns later. The symbols it skips are counted together
  at the end of its alignment, also when the schedule is stopped meanwhile.
- Ingress: 512-bit AXI4-Stream with `tready` high in every cycle outside
  reset, a last beat that may carry no bytes, the five checks in order with
  one counter per outcome, sequence state per message type and stream, and
  row writes straight into the buffer.
  A packet cut by its slot is counted as an underrun in the cycle of the cut,
  even when the MAC never sends its tail.
- Section table: 64 direct-mapped descriptors per DL context, packets of a
  section in ascending PRB order, missing sections counted at prefetch.
- Play-out: prefetch, fill and hold, the first precoder beat on the exact
  cycle of the play-out instant and one beat per RE after it, with an abort
  beat on a time step or a cleared enable.
- UL contexts and combiner intake (`mfh_ul_ctx`, `mfh_ul_intake`): four
  contexts with their descriptors in RAM, column writes at one per clock,
  completion after exactly K columns, short, long and context-less symbols
  discarded and counted, overrun of a pending symbol, and expiry at the
  largest UL deadline.
- UL scheduler (`mfh_ul_sched`, `mfh_ul_sort`, `mfh_ul_edf`): earliest
  deadline first over (symbol, stream) classes, the deadline table sorted
  after each change, the classes of each symbol walked in deadline order and
  merged across symbols, sections read up to four ahead of the packet offered
  so that one-PRB sections start every second cycle, MTU split, and the
  transmit-open and deadline rules.
- Pacer (`mfh_pacer`): token bucket in 1/16 bytes, capped at one largest
  packet's charge.
- Egress (`mfh_egress`): header and per-stream sequence numbers, one row read
  per beat, a skid buffer for `m_axis_tready_i`, and frames whose slot is
  released mid-frame ended with `m_axis_tuser_o`.
- No path between flops runs combinationally through more than one unit
  boundary. The scheduler, pacer, egress and play-out drive other units from
  registers, the play-out deciding its requests a cycle ahead from events
  that the timebase announces two cycles before their instants, and the stop
  of a cleared `CTRL.ENABLE` is applied by a few gates in `mfh_top`.
- Registers: APB4 slave with shadow and active sets, COMMIT applied at the
  timebase's slot boundary, the configuration check with fourteen refusal
  codes, level interrupts and 21 saturating counters. The check bounds the
  carrier by the build's `MAX_PRB_P`, and its rules that count cycles hold
  while PTP time runs up to 1,953 ppm faster than `clk_i`. The C header is
  `sw/mfh_regs.h`.

The interface is specified in `doc/interface.rst`, and the file list is
`rtl/mfh_top.f`.

## Time-sync core

The time-sync core (`mfh_ts_top`) is the radio unit's PTP slave port in
hardware, on the scheduler's 320 MHz clock and 100 Gb/s port. It keeps the
PTP hardware clock, timestamps PTP frames at the line to 1/256 of a cycle,
runs the delay request-response exchange with one master, and steers the
clock with a PI servo. Its time drives the scheduler's `time_ns_i` and
`time_step_i`. Software runs the best-master choice and port state, and
reads samples, counters and time over APB.

```
 MAC RX (+ rx_ts_i) --+------------------------------------------> scheduler ingress
                      |  +-------+  messages  +-------+  samples  +-------+
                      +->| ts_rx |----------->| proto |---------->| servo |
                         +-------+            +-------+           +-------+
                                         Delay_Req |  ^ t3            | rate, step
 scheduler egress -----> +-------+ <---------------+  |               v
 MAC TX reports -------> | ts_tx | -------------------+           +-------+
                         +-------+ ----> MAC TX                  |  phc  | ----> time bus to the MAC
                                                                 +-------+ ----> time_ns, step, PPS
                                     regs (APB): configuration, commands, samples, counters
```

- PHC (`mfh_ts_phc`): seconds, nanoseconds and a 32-bit fraction, nominal
  increment plus a signed rate, carry-select rollover in one cycle, SET,
  ADJUST and servo steps with normalization, a 2-bit step epoch, the time
  bus from the clock's own registers, `time_ns_o` through a four-stage
  pipeline with a programmed lead, and PPS.
- RX tap (`mfh_ts_rx`, `mfh_ts_interp`): a beat in every cycle with no
  ready, the timestamp from the MAC's latched time bus and phase on the
  frame's first beat less the RX latency, a two-beat parse with or without
  one 802.1Q tag, and the checks in order with a counter each.
- TX merge (`mfh_ts_tx`): the one-beat Delay_Req placed between egress
  frames, first when both start together, a skid buffer for the MAC's
  backpressure at full throughput, the timestamp request and tag in
  `tuser`, a discard beat that ends a frame cut by the scheduler's own
  reset (`s_axis_rst_ni`), and tagged reports turned into `t3`.
- Exchange (`mfh_ts_proto`): one-step and two-step Sync, Follow_Up pairing,
  the Delay_Req timer and sequence, Delay_Resp and report matching,
  timeouts, epoch checks and the exact sample arithmetic with its far rule.
- Servo (`mfh_ts_servo`, `mfh_ts_servo_mul`): a two-sample queue, path delay
  filter with outlier rejection, offset with asymmetry, far start,
  first-offset step, PI with clamped integral and rate on one shared
  pipelined multiplier, FREE_RUN, ACQUIRE, LOCKED and HOLDOVER, and software
  mode.
- Registers (`mfh_ts_regs`): APB4 with commands, an atomic time snapshot, a
  frozen copy of the last sample, 25 saturating counters and level
  interrupts. The C header is `sw/mfh_ts_regs.h`.

The interface is specified in `doc/ts_interface.rst`, and the file list is
`rtl/mfh_ts_top.f`.

## Repository

| path | contents |
|---|---|
| rtl/ | both designs, one module per file, file lists rtl/mfh_top.f and rtl/mfh_ts_top.f |
| dv/ | unit testbenches, the top-level testbenches and reference models of both blocks (dv/tb, dv/ts), the integration bench (dv/ts_int), mutants |
| formal/ | SymbiYosys proofs |
| model/ | Murphi models of the DL and UL slot rings and of the PTP exchange |
| syn/ | OpenROAD-flow-scripts configuration and constraints for ASAP7 |
| sw/ | C register headers, sw/mfh_regs.h and sw/mfh_ts_regs.h |
| doc/ | interface specifications (interface.rst, ts_interface.rst), design review, test plan, results |

## Running

The test command is `make lint test elab mutants coverage formal`, which is what
CI runs through `.ci/run`. Builds and test runs go side by side on `JOBS` jobs,
the core count unless it is set (`make test JOBS=2`). `.ci/run` prints the wall
time and the CPU seconds of every step. The model code of the unit benches and
the integration bench is compiled at `-O0`, because their C++ builds cost far
more CPU time than their runs, and that of the buffer and top-level benches at
`-O1`. The Verilator runtime library is compiled at `-O2` in every bench,
because every assertion calls it in every evaluation (`dv/common/common.mk`).
A mutant row builds and runs the benches of its target one at a time, those
that read the mutated file first, and stops at its first failing test. The
unmutated result of each target is taken from `make test` when no file has
changed since (`doc/results.rst`, CI run time). On two cores `.ci/run` took
48 min 34 s (measured with `env -i ... JOBS=2 nice -n 5 taskset -c 0,1 bash .ci/run`
on a clean clone, see known issues).

| target | what it does |
|---|---|
| make lint | Verilator -Wall and slang on the scheduler's full-size and 64-PRB builds and on the time-sync core, and the Verible format check of every RTL file |
| make test | every unit test and the top-level tests of both blocks and their integration test, each bench built once and the scheduler's top-level bench also at `MAX_PRB_P = 64`, one total line |
| make elab | Yosys read_slang on each top, fails on a latch, loop, undriven or multiply driven net |
| make mutants | planted one-line faults, each built into its row's unit bench and run there, for units whose own tests pass |
| make coverage | line and branch coverage of rtl/ from the runs of make test against 90%, and the test plan's cover points (exclusions in dv/coverage/exclusions.tsv) |
| make formal | every SymbiYosys proof |
| make model | Murphi models of the slot rings and the PTP exchange (outside CI, needs the rumur package) |
| make synth | full-size synthesis on ASAP7 with timing and the rotator area share (outside CI) |
| make synth-ts | synthesis of the whole time-sync core on ASAP7 with timing at both corners (outside CI) |
| make synth-ts-units | the core's unit table from the netlist of make synth-ts, each layout unit checked under 40,000 cells (outside CI) |
| make synth-ts-paths | combinational paths between flops through more than one layout unit of the core, from the RTL (outside CI) |
| make synth-units | synthesis by unit at MAX_PRB_P = 64, each layout unit checked under 40,000 cells (outside CI) |
| make synth-paths | combinational paths between flops through more than one layout unit, from the RTL (outside CI) |
| make pnr | place and route on ASAP7 of both blocks, unit by unit from the same config and SDC, the scheduler at MAX_PRB_P = 64 (outside CI) |
| make gls | the test `gls_one_symbol` in Icarus on the netlist of make synth-units, started from X (outside CI) |
| make gls-ts | the test `gls_ts_one_exchange` in Icarus on the netlist of make synth-ts, started from X (outside CI) |

Verilator 5, slang, Yosys with read_slang, SymbiYosys, eqy, Verible, Icarus
Verilog and OpenROAD-flow-scripts are expected on PATH. `.ci/run` installs the
Debian packages it needs.

## Measured results

### Scheduler

| figure | target | measured | make target |
|---|---|---|---|
| stall cycles, one row write and one column read per clock, offsets 0 to 15, layers 1 to 16 | 0 | 0 | make test-ctb |
| ingress stall cycles and play-out gaps at the top level | 0 | 0 | make test-top |
| first DL beats on the exact cycle of their instant | all | 2,254 of 2,254 | make test-top |
| full UL symbol, 16 layers by 275 PRBs at PACER_RATE 625, first beat to last beat taken | at most 5,677 cycles (1.05 x 16.896 us) | 5,319 cycles at MTU 9,000, 5,618 at MTU 1,500 | make test-top |
| bytes started in any 1 us window (320 cycles) | at most PACER_RATE x 20 plus one largest packet | within the limit in every UL test, fullest window 99.9% of it | make test-top |
| unit and top-level tests | all pass | 537 passed, 0 failed, both blocks (`.ci/run` at 9cadb25) | make test |
| top-level tests of the scheduler with the cover-point result | all pass | 140 passed, 0 failed, every cover point hit, and 4 of 4 in the 64-PRB build | make test-top, make test-top-64 |
| rotators' share of standard-cell area, macros excluded, four data and four enable rotators | under 15% | 5.65% | make synth |
| worst setup slack at the slow corner, full size, after synthesis | 0 or more | +542.9 ps | make synth |
| largest flop array | at most 4,096 bits | 3,078 bits (CTB read buffer) | make synth |
| paths between flops through two or more layout units | none | none (65 before the downlink was registered, 198 before the uplink) | make synth-paths |
| every layout unit routed, no DRC, no negative setup or hold slack at WC and BC | all 12 units | 9 of 12, all laid out again with the 30 ps minimum input delay (`u_pacer`, `u_ingress`, `u_playout`, `u_egress`, `u_sect_table`, `u_ul_ctx`, `u_ul_sched`, `u_check`, `u_regs`), setup at least +47.0 ps and hold at least +2.3 ps over both corners; missed after two attempts each: `u_ul_ctb`, `u_timebase`, `u_dl_ctb` at 8 lanes (known issues) | make pnr |
| netlist from X: control outputs known after reset, one top-level case passes | pass | pass: `gls_one_symbol` at MAX_PRB_P = 64, control outputs known from cycle 13, 5,926 cycles, 24 precoder and 2 UL beats checked | make gls |
| skew and address functions conflict-free and injective | proved | proved at full size | make formal-ctb |
| nothing lost or duplicated through the DL buffer, 4 banks, 4 layers, 8 elements | proved | proved, unbounded (k-induction, depth 6) | make formal-ctb |
| play-out starts on its instant and runs without a gap, K = 12 | proved | proved, unbounded (k-induction, depth 14) | make formal-playout |
| egress sequence numbers rise by one per stream | proved | proved, unbounded (induction) | make formal-egress |
| DL and UL slot ring models | no error | no error, 201,527 and 39,542 states (the DL ring not rerun in this release) | make model |
| lines and branches of rtl/ covered (both blocks), and the test plan's cover points | 90%, all | 99.6% of 3,647 lines, 98.9% of 1,002 branches, 111 of 111 cover points | make coverage |
| planted one-line faults caught (46 rows) | all, at most two waived | 39 killed, 6 proved equivalent (eqy), 1 waived (m41) in `.ci/run` at 9cadb25 | make mutants |
| `.ci/run`, clean clone, empty HOME | far inside 120 minutes, aim 30 on 8 cores and well under 60 on 2 | passed in 13 min 34 s and 3,879 CPU-s on 8 cores at 9cadb25 beside two layout runs, and in 48 min 34 s and 4,180 CPU-s on 2 cores at 61f4ccc (`JOBS=2 nice -n 5 taskset -c 0,1`, layout runs on all eight cores, see known issues) | .ci/run |

The synthesis, path, layout, proof and mutant figures are in
`doc/results.rst`, the test plan and the gate-level run in
`doc/test_plan.rst`, the review findings and the tests that cover them in
`doc/design_review.rst`, and the ring models in `doc/models.rst`.

`make pnr` lays the block out unit by unit at `MAX_PRB_P = 64` from the same
`syn/config.mk` and `syn/constraints.sdc`, because the whole block has about
261,000 cells even at 64 PRBs. Each instance in `PNR_UNITS` (`syn/syn.mk`) is
laid out alone in `build/pnr/<instance>`, the downlink buffer at the reduced
size of 8 lanes, which brings it from 44,570 to about 21,900 cells. The
port delays of a unit laid out alone are referred to the clock at one of its
own flops, because inside `mfh_top` its neighbours share one balanced clock
tree. The configuration check is a layout unit of its own inside the
registers. The split and the cell counts are in `doc/results.rst` (`make
synth-units`).

### Time-sync core

| figure | target | measured | make target |
|---|---|---|---|
| unit, top-level and integration tests of the core | all pass | 153 passed, 0 failed (66 top-level, 4 integration with the scheduler, 83 unit) | make test-ts-rxtx, test-ts-phc, test-ts-servo, test-ts-proto, test-ts, test-ts-int |
| RX and TX timestamp error against the exact line time, random phases, tagged and untagged | one phase step (12.2 ps) plus the interpolation error (3.1 ps at the clamp) and 2^-16 ns rounding | -2.4 to +13.9 ps at the rate clamp, 0 to 12.4 ps elsewhere | make test-ts |
| time error in every cycle from the 128th Sync, -50, 0 (asymmetric link) and +50 ppm, links of 0.5 and 50 us, noise of plus or minus 0.25 ns | under 1 ns | 0.13 to 0.38 ns over the eight closed-loop cases (a symmetric link at 0 ppm is not run) | make test-ts |
| LOCKED after the first Sync | within 64 Syncs | 10 to 26 Sync intervals | make test-ts |
| power-up with the PHC at 0 and the master at 1.7e9 s, no SET | locks | LOCKED after 12 Sync intervals, time error at most 0.219 ns | make test-ts |
| first downlink beats on the exact cycle of their instant under the core's PHC, and a servo step abandoning the schedule | all, resumes | pass | make test-ts-int |
| worst setup slack at the slow corner, whole core, after synthesis | 0 or more | +612.3 ps (72,476 cells) | make synth-ts |
| largest flop array | at most 4,096 bits | 812 bits (register configuration) | make synth-ts |
| every layout unit of the core under 40,000 cells | all 6 | all 6, the largest the servo with 23,185 cells alone | make synth-ts-units, make pnr-synth-ts_u_servo |
| paths between flops through two or more layout units | none | none (6 before the PHC took over the servo's step checks) | make synth-ts-paths |
| every layout unit of the core routed, no DRC, no negative setup or hold slack at WC and BC | all 6 units | all 6, laid out again with the 30 ps minimum input delay, setup at least +180.2 ps and hold at least +16.4 ps over both corners | make pnr |
| netlist from X: control outputs known after reset, one top-level case passes | pass | pass: `gls_ts_one_exchange`, control outputs known from cycle 4 (in reset), 536 cycles | make gls-ts |
| PHC nanoseconds below 10^9, time rising except in step cycles, step bit exactly then | proved | proved, unbounded (k-induction) | make formal-ts-phc |
| TX merge loses, duplicates or reorders no egress beat, no Delay_Req inside a frame, a frame cut by the scheduler's reset closed by a discard beat | proved | proved, unbounded (k-induction, depth 6) | make formal-ts-tx |
| a TX report and a Delay_Resp taken only for the outstanding Delay_Req | proved | proved, unbounded (k-induction, depth 2) | make formal-ts-proto |
| servo integral and rate within their clamps | proved | proved, unbounded (induction), RATE_LIMIT held constant | make formal-ts-servo |
| PTP exchange model: no sample from two exchanges, always back to waiting | no error | no error, 479,544 states | make model |
| planted one-line faults in the core's units caught (14 rows, m56 to m70 without m58) | all, at most two waived in the whole table | 11 killed, 3 proved equivalent (eqy), none waived (`.ci/run` at 9cadb25) | make mutants |

`make pnr` lays the core out unit by unit as well, from the same config and
SDC, because it has 72,476 cells. Its six units are the layout units
`ts_u_phc`, `ts_u_rx`, `ts_u_tx`, `ts_u_proto`, `ts_u_servo` and `ts_u_regs`
(`TS_PNR_UNITS` in `syn/syn.mk`), named with a `ts_` prefix because both
blocks have a `u_regs`, and `make pnr-ts_u_servo` and so on runs one. The
reset synchronizer and counter sums of `mfh_ts_top` are not laid out. The
split and the cell counts are in `doc/results.rst` (Layout, Time-sync core),
and the gate-level run of the core in `doc/test_plan.rst`.

## Known issues

- `make pnr` has completed for nine units of twelve, so the release
  criterion of a routed layout of every unit is not met. All nine were laid
  out again on the release RTL with the 30 ps minimum input delay (the
  pacer, the ingress, the play-out, the egress, the section table, the UL
  contexts, the UL scheduler, the configuration check and the registers),
  each with no DRC violation, no unrouted net and no negative slack. Three
  units missed after two attempts each, all in detailed route with
  setup and hold closed at global route, and were not laid out again. The
  uplink buffer (+918.2 ps, +5.1 ps at 33e05ae) was killed out of memory at
  12.8 GB. The timebase (+526.3 ps, +5.9 ps at 33e05ae, before this
  release's changes to its step and stop handling) was stopped in its
  second pass with 2,736 violations left after two hours. The downlink
  buffer at 8 lanes (+909.5 ps, +18.0 ps at 35e8798) was stopped at 20% of
  its first pass at 17.2 GB and rising. Each needs a machine with the
  memory for its detailed route alone. Timing of the whole block is known
  only from `make synth`, with ideal clocks and wires (`doc/results.rst`,
  Layout). A path between two units is timed in two halves, each against
  the port delays that stand in for the other side (`doc/results.rst`,
  Port hold), and the block has not been timed as a whole.
- The registers have 40,602 cells at 64 PRBs, over the 40,000 of a layout
  unit, so the configuration check (`u_check`, 20,007 cells) is laid out
  apart from the rest of the registers (`u_regs`, 20,595 cells), which are
  synthesized around it as a black box. The check's result code depends
  combinationally on the timebase's running flag, which the registers pass
  to it unregistered, so that path crosses the boundary between the two
  twice and each layout times only its own part of it. `make synth-paths`
  treats the check as part of the registers and does not report it.
- The drain rule of the configuration check (code 10) counts one section per
  stream covering its PRBs once, because descriptors arrive at run time and
  the check sees only the registers. Every further section of a stream adds
  a packet header and `PACER_OVERHEAD`, and overlapping sections send their
  PRBs twice. Software that splits or overlaps sections must keep its own
  descriptors' drain time within the shortest symbol period. Otherwise
  sections are dropped at their deadline or by an overrun and counted in
  `UL_LATE` or `UL_OVERRUN`.
- The pacer bounds packet starts to `PACER_RATE` x T / 16 bytes plus one
  largest packet's charge in any window of T cycles, which is the
  requirement's one packet over rate (`make test-top` checks the bucket at
  every start). Counted at the cycle each frame's first beat is offered, the
  MAC sees the same bound while it holds `m_axis_tready_i` high. After it
  holds `m_axis_tready_i` low, the frames held back leave back to back, and a
  window can carry up to one largest frame plus 512 bytes more. A MAC that
  stalls its transmit side must buffer that burst.
- UL packets do not always leave back to back. A set with another UL
  deadline table makes the UL scheduler give back every section it has read
  ahead and sort the table again, which holds starts for 28 cycles, and a
  symbol that loses its context while its sections are read ahead holds
  them for 11 (`doc/interface.rst`, Uplink, Scheduling, for these and the
  cases that lengthen them). These figures are read from the RTL and were
  seen in traces of the unit bench's table-change and context-loss cases;
  no test asserts them. A section dropped at its deadline holds starts for
  two cycles. The UL contexts answer one descriptor read every second cycle
  and none in a cycle with a UL C-plane lookup, so each lookup during a
  drain of one-packet sections of 1 or 2 PRBs can cost one idle cycle (4
  cycles over 64 packets with the port busy in 5% of cycles, in the unit
  bench). All are allowed by the specification.
- The UL scheduler's unit bench takes `max_pkt_prbs` and a context's
  liveness in the cycle a start is reported, one cycle after the start. A
  test that changes the MTU, or frees a context, in the cycle after a start
  would fail although the RTL is right. No test does so. Its EDF check
  exempts only the other class's change of eligibility, which is stricter
  than the specification.
- The configuration check's rules that count cycles hold while PTP time runs
  up to 1,953 ppm faster than `clk_i`. Beyond that a set that passed can
  lose symbols to the play-out rule (`top_prefetch_on_last_beat_fast`, at
  2,400 ppm).
- A later alignment drops the symbols that a step skipped from `ABANDONED`
  (a step with its step cycle at or before `A + 256`, or `CTRL.ENABLE` set
  with its access at or before `A + 253`), and a set that becomes active
  while the schedule is stopped during the skip window leaves their number
  unspecified. Both are written in the specification. The top-level model
  counts skipped symbols under the active set and does not model that those
  of a later slot follow a waiting set. The tests that step with a set
  waiting change only the layer count, so their count does not depend on it.
- The egress assertion `PacketFits` bounds a packet by the package's
  `MAX_PRB` and not by the build's `MAX_PRB_P`, so at 64 PRBs it is looser
  than it could be.
- The proofs leave out the RTL's own assertions, because read_slang defines
  `SYNTHESIS` and the `MFH_ASSERT` macros are then empty. The element proof
  covers the DL buffer only, at 4 banks, and the play-out proof covers
  one-PRB symbols with read ports that never stall and prefetch leads up to
  31 cycles. The UL buffer's element checker runs in simulation only
  (`doc/results.rst`, Formal proofs).
- Under MAC backpressure the specification fixes a UL packet's start cycle
  only within a range, which the top-level model derives from the start
  rules. EDF, the start rules and the pacer bucket are checked against every
  start in that range, so they are exact only with `m_axis_tready_i` high.
  The pacer check passes a start when some choice of earlier starts within
  their ranges leaves the bucket enough. The unit benches of the scheduler
  and the egress were written by the RTL's authors.
- CI on two cores is not well under 60 minutes. `.ci/run` on a clean clone
  at 61f4ccc (`env -i ... JOBS=2 nice -n 5 taskset -c 0,1 bash .ci/run`)
  passed in 48 min 34 s and 4,180 CPU-s, with layout runs on all eight
  cores and not kept off its two (load average about 12): `make test`
  1,268 s and 1,591 CPU-s (537 passed, 0 failed), `make mutants` 1,621 s
  and 2,229 CPU-s (60 rows: 50 killed, 9 proved equivalent, 1 waived),
  `make formal` beside them 538 s and 346 CPU-s (20 passed), and lint,
  elab and coverage 25 s together. An earlier run at 8844c00 took 74 min 25
  s on a slower host, so a slow two-core host may take over an hour. The
  rows that end in an eqy proof and the rebuild of a unit bench in every
  killed row are most of the mutant step. On 8 cores, beside two layout
  runs, `.ci/run` passed at 9cadb25 in 13 min 34 s and 3,879 CPU-s.
- The eqy proofs of equivalent mutants are bounded at depth 2 from reset.
  The sat strategy at that depth passed planted faults on registers without
  reset in the ingress and the UL contexts, so m50, m52 and m53 now use the
  sby strategy, which fails on those faults. The sat proofs of m33, m45 and
  m57 failed on their planted faults as they should, and so did the sby
  proof of m29 (`doc/results.rst`, CI run time).
- The gate-level run is zero-delay on the netlist of `make synth-units`,
  before placement, with no clock tree, hold buffers or SDF timing. It runs
  one small case (2 layers by 2 PRBs, one UL packet) at `MAX_PRB_P = 64`,
  and took 16 minutes beside three layout runs after its synthesis. Its SRAM models drive X
  on read data after a write, because the Liberty does not say what the
  macro shows then. The core's run (`make gls-ts`) is zero-delay on the
  netlist of `make synth-ts` in the same way, and runs one exchange without
  a VLAN tag, backpressure, a rate change or error frames.
- Time-sync core: it has 72,476 cells after synthesis, over the 40,000 of
  a layout unit, so the architecture's target of `make pnr` on the whole
  core as one unit is not met. It is laid out as six units instead, each
  under 40,000 cells, and all six routed with no DRC violation and no
  negative slack. The reset synchronizer and counter sums of `mfh_ts_top`
  are not laid out, and the core has not been laid out as a whole.
- Time-sync core: the servo reads `STEP_THRESH` and `RATE_LIMIT` in two
  phases of one sample, and the gains, the asymmetry and the path delay
  settings as they are in each cycle, so a write during a sample can give it
  a mix of old and new values. The specification does not say which values
  a sample uses.
- Time-sync core: the epoch is a 2-bit count of steps, so an exchange that
  spans four or more steps is not seen as older. With `SYNC_TIMEOUT` at 0, a
  two-step Sync whose Follow_Up is lost stays held, and can pair with the
  Follow_Up of the Sync 2^16 later if every Sync and Follow_Up between is
  lost (`doc/models.rst`).
- Time-sync core: the unit benches of the PHC, the RX tap and TX merge, the
  exchange and the servo were written by the RTL's authors. The top-level
  reference model handles each event in the cycle it reaches the core's
  ports, so requests that meet within a few cycles inside the core are
  checked by sweeping their distance. Where the specification gives the
  latencies (a report against a Delay_Resp, a Delay_Resp against a due
  Delay_Req, the ms that pairs with a report, the count cycle of
  SERVO_STEP and STEP_DROPPED) the tests check the exact cycle. The sweeps
  of SERVO_EN and of a step against the servo's work, of a Sync timeout
  against a finishing sample and of counter and IRQ_STATUS clears against
  other events show the outcomes but not the cycle at which the outcome
  changes. The specification gives the count cycle of DELAY_REQ_TX,
  SERVO_STEP and STEP_DROPPED only, so reads of the other counters in busy
  traffic are checked against a window of cycles that the bench assumes.
