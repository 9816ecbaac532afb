Top-level test plan
===================

The top-level testbench in ``dv/tb`` drives ``mfh_top`` through behavioural
models of the MAC, the precoder, the combiner, the PTP time source and an APB
master, and checks every precoder beat and every counter against a
transaction-level reference model. The model and the tests are written from
``interface.rst`` alone. ``make test-top`` builds the bench with Verilator
(``--binary --timing --assert``) and runs each test below in its own process
on its own fixed seed, from random initial state
(``+verilator+rand+reset+2``), two at a time. Each test prints ``PASS name``
or ``FAIL name reason``, and the runner ends with ``N passed, M failed``.
``make test-top-64`` builds the same bench around the layout build
(``MAX_PRB_P = 64``) and runs the ``top64_*`` tests of ``tests_64.txt``.

Testbench
---------

.. list-table:: Port models
   :header-rows: 1

   * - model
     - behaviour
   * - MAC source
     - Sends frames from a queue on the receive AXI4-Stream, either a beat
       every clock or with random idle cycles. Header-only frames are padded
       to 60 bytes unless a test asks for another length, and ``tkeep`` is
       set on the last beat only. A test can place a first beat on an exact
       cycle or hold a frame for a number of cycles before a given beat. A
       beat presented while ``tready`` is low stays presented.
   * - time source
     - Drives ``time_ns_i`` from a fractional accumulator of 3.125 ns per
       cycle, from a start time chosen per test (above 2^62 ns in one test).
       A test can run it a whole number of ppm fast or slow against
       ``clk_i``. A step starts a new timeline forward or back with
       ``time_step_i`` set in its first cycle, at the same rate.
   * - APB master
     - Reads and writes with one idle cycle between transfers. It keeps its
       own copy of the shadow registers and of the busy state, checks
       ``PSLVERR`` on every transfer against the register map, and checks
       ``pready_o`` in the access phase.
   * - precoder sink
     - Records the precoder port in every cycle, valid or not.
   * - combiner
     - Sends queued symbols one column beat per cycle, ``K`` beats of the
       symbol's own snapshot or as many as a test asks (short and long
       symbols), with or without a first beat, also for symbol numbers that
       were never scheduled, and on an exact cycle such as the first cycle
       after reset. Lane ``l`` of column ``k`` of symbol ``n`` holds a value
       made of ``n``, ``l`` and ``k`` that no other RE shares. Between beats
       the symbol number and the data are random, so the block must ignore
       them.
   * - MAC transmit sink
     - Drives ``m_axis_tready_i`` high in every cycle, at random per beat, or
       in bursts with low stretches of 50 to 500 cycles. A test can hold it
       low until a given cycle, or for a given number of cycles from the
       first or the last beat of a frame. It checks the AXI4-Stream rules (a beat offered is held with
       its data, ``tkeep``, ``tlast`` and ``tuser`` until taken), logs every
       frame with the cycle its first beat was offered and the cycle its last
       beat was taken, and runs the pacer window check below.

The reference model (``mfh_top_tb_model_pkg.sv``) keeps block time as
``time_ns_i`` six cycles back, and builds the symbol schedule from the slot
period and offset table: slot and symbol numbers, the instants W, C, F, P and
S, the hold-off after an enable or a step, and the order, slot and play-out
rules at a changeover. The DL slot ring is modelled by the cycle each slot
becomes FREE after its clear. Every frame goes through the five ingress
checks in order, with the sequence state per message type and stream and the
section table of each symbol. Accepted rows are written into a per-symbol
copy of the slot, so the model predicts every RE of every layer of every
beat, and every counter with the window in which it may move.

The model follows the cycles the specification gives for starting and
stopping the schedule and for a slot that leaves RECEIVING under traffic.

- An enable written in APB access cycle ``w`` aligns at the block time of
  ``w + 1`` and runs from ``w + 2``. A cleared ``ENABLE`` abandons in
  ``w + 2`` as a time step does, without counting a step. Every alignment
  lasts 256 cycles, and a frame without an open window during it is early.
- A step or a stop puts its abandons in ``ABANDONED`` at the end of
  ``A - 1`` and a step in ``TIME_STEPS`` at the end of ``A``. The skipped
  symbols of every step, counted with the active set, go in at the end of
  ``A + 256``, six a cycle, unless a step up to ``A + 256`` or an enable
  written up to ``A + 253`` starts a new alignment first. A set that becomes
  active while the schedule is stopped inside that window is an undecided
  stimulus. A read the test places on an exact cycle is checked against
  these cycles without slack, and every other read allows three cycles
  either way.
- Each row write reaches the slot 8 cycles after its beat was taken, and
  only while the slot is RECEIVING. When the slot leaves, the model counts
  each packet that loses a beat once in ``DL_UNDERRUN``, in the leaving
  cycle or in the cycle of its first lost beat, as the specification
  states. A held tail counts whether it comes or not.
- A frame whose slot leaves 1 to 4 cycles after its first beat keeps the
  outcome of checks 1 to 4, and if it reaches the section table it becomes
  unmatched (U-plane) or a conflict (DL C-plane) and writes nothing. A UL
  descriptor is decided by the UL model against its context instead, which
  a step or a stop frees in the cycle before the DL slot leaves.
- A commit must give the first failing rule of the committed set as its
  ``CHECK_CODE``. When the schedule runs as the check ends, which the bench
  takes to be the case whenever ``ENABLE`` is 1 after the commit's own
  write, rule 14 is checked last against the active set. The model works
  the rules in integers, with a cycle of 3.125 x 513 / 512 ns in rules 6,
  8, 10, 11 and 13, the PRB limit of the build in rule 2 and its clear time
  ``16 x ceil(12 x MAX_PRB_P / 16)`` in rule 8. A commit whose code would
  differ with a cycle of 3.125 ns prints both codes.

The uplink model (``mfh_top_tb_ul_model_pkg.sv``) runs in step with the
downlink model and takes the symbol schedule, block time and active set from
it. It gives each symbol that gets a DL slot one of four UL contexts, stores
or refuses each UL descriptor that passes checks 1 to 4 (and recounts the
outcome the downlink model gave), and follows the combiner port column by
column: the slot ring, completion, short, long and context-less symbols,
overruns and expiry.

A context is freed in the cycle the specification gives for its cause. At
expiry that is the cycle before ``E(n)`` is reached, whatever else is freed
in that cycle. A time step frees it in the cycle before the step cycle, a
cleared ``CTRL.ENABLE`` in the cycle before the abandon cycle, and a first
beat in cycle ``b`` that ends its symbol in ``b + 1``, unless the context
falls due at expiry in ``b`` itself, where it is freed in ``b``. The model
then counts the dropped sections in ``UL_OVERRUN``, as the intake rules do
for a context that had expired but was not yet freed. The specification gives no exact cycle for a drain, and
the model takes the cycle the last beat of the symbol is taken. A UL
descriptor whose beat comes in cycle ``t`` is decided in ``t + 3`` against the
contexts live in that cycle, so the model holds it until it has seen every
free up to ``t + 3``.

Every frame on the transmit port is checked against the model:

- the header (addresses and EtherType of the active set, type 0x04, stream,
  symbol, section, start PRB and count of the section's next packet at the
  MTU's packet limit, per-stream sequence, reserved bytes zero), the payload
  of every beat from the combiner's columns, ``tkeep``, ``tlast`` and
  ``tuser``,
- the start rules: a packet starts after its symbol completed and no earlier
  than ``S(n) + UL_TX_OPEN``, can finish by its deadline, and does not start
  after the cycle its context is freed. The model takes the range of
  possible start cycles from the specification alone. The latest is the
  first offer minus 8. An earlier start ``t`` needs ``m_axis_tready_i`` low
  in some cycle from ``t`` to ``t + 7``, because the offer is exactly
  8 cycles after the start when it is high. No start comes while more than
  8 beats of earlier frames wait to be taken, before the previous packet's
  start plus its beats less one (one read per beat, and a killed frame
  reads nothing more), before the symbol completed or before
  ``S(n) + UL_TX_OPEN``. A frame whose range is empty is an error, and every
  rule is checked for all starts in the range,
- earliest deadline first. A frame is an error when another class with an
  earlier deadline (ties to the older symbol, then the lower stream) had
  been eligible for 16 cycles before the earliest possible start and still
  had a section whose next packet could finish in time. Sections of the
  frame's own class that it skipped must have been too late to finish. Order
  is not checked in the 16 cycles after a set with another deadline table
  became active,
- sections counted at a free: when an overrun, an expiry, a time step or a
  cleared ``CTRL.ENABLE`` frees a context,
  frames of its sections that started before may still be held by a stalled
  port. The model accepts them when their start can lie before the free, and
  counts a section only if it still has a packet that never started, once
  the port has had time to show the held frames,
- killed frames: ``tuser`` only after the frame's context was freed, and
  each payload beat either its own data or zero, with the header intact. A
  frame whose context was freed before it could have started must not end
  as a good frame,
- the pacer bucket at every start: for each cycle of a packet's start range
  the model keeps the most the bucket can hold after a start in that cycle,
  over every choice of earlier starts within their ranges, from an empty
  bucket at reset. A packet is an error when ``b(t) + PACER_RATE`` holds
  its charge in no cycle ``t`` of its range. With ``m_axis_tready_i`` high
  every range is one cycle and the bucket is followed exactly. Within 64
  cycles of a newly active set the bucket is taken as full,
- the UL counters: ``UL_INCOMPLETE``, ``UL_LATE``, ``UL_OVERRUN``,
  ``UL_PACKETS``, ``UL_BYTES`` and ``UL_KILLED``. A section that is pending
  when an overrun drops its symbol, but could no longer finish by its
  deadline, may already have been dropped as late, so it is allowed in
  either counter. A symbol whose remaining sections all became too late is
  taken as drained once the scheduler has had time to reach them (400
  cycles, one pacer refill and twice the stall cycles since).

Both models hold their counter events in one shared class
(``tb_count_model`` in ``mfh_top_tb_model_pkg.sv``). An event is kept as the
span of cycles in which the block may count it, a clearing write keeps the
events counted in its own cycle, and a read must fall between the events
that must and may have been counted by then. A DL underrun of cycle ``X`` is
held at ``X + 1``, the cycle the specification has the counter take it.

Two rules keep the model independent of the design's internal latencies.

- The model runs 16,384 cycles behind the block. A commit under a running
  schedule is resolved by reading ``APPLIED_SLOT`` once ``STATUS.BUSY``
  falls, and the model applies the new set at the slot boundary that the
  register names. The EtherType and MTU of the format check are not part of
  a symbol's snapshot, so the model switches them in the cycle ``BUSY`` was
  seen falling, which can be several symbols before that boundary.
- Where the specification leaves a cycle open (when a cleared slot turns
  FREE within its 16-cycle margin, and when a context is freed by a drain),
  the tests keep their stimulus out of that range. If a test lands in it
  anyway, the model reports undecided stimulus and the test fails, so the
  case is never checked silently against a guess.

The bench checks:

- every cycle of the precoder port against the model (valid, first, last,
  abort, symbol number and all 16 lanes, and zeros between symbols)
- the concurrent assertion ``FirstBeatOnInstant``, which requires every
  first beat in the first cycle whose block time is at or past the symbol's
  play-out instant, computed from the symbol number and the committed offset
  table. The model comparison covers the other direction, a first beat that
  is missing or late.
- all 21 counters through APB at the end of every test and at checkpoints,
  and in directed tests the values the test itself intends
- the port states in reset and after it, that sidebands and ``irq_o`` are
  never unknown, and every RTL assertion (``--assert``)
- the pacer window over every test: the bytes of frames whose first beat was
  offered in any 320 cycles (1 us), each with ``PACER_OVERHEAD`` added, are
  at most ``PACER_RATE x 320 / 16`` plus one largest packet. The check uses
  the offer cycle, which is the start plus 8 while ``m_axis_tready_i`` is
  high. A stalled MAC holds a started frame back and then lets it go with
  the next, so a window that begins within 600 cycles after a stalled beat
  is allowed two more largest packets and 16 more beats with their
  overhead, which is what the egress pipeline can hold back. The UL tests
  print the fullest
  window as a share of the limit, and the pacer tests require it above 70%
  with ``m_axis_tready_i`` high, so the check meets full windows
- stall cycles (``s_axis_tready_o`` low with ``tvalid`` high outside reset)
  and play-out gaps, which must both be zero. Each test prints them with the
  number of first beats checked and the slots of each offset table in which
  they were checked.

A cycle watchdog ends a hung test as a failure. A value belongs to the cycle
during which it is held, as the specification defines, so a first beat of
cycle ``P(n)`` is sampled at the edge that ends ``P(n)``.

``rst_ni`` falls 1 ns after time zero, before the first clock edge, and the
outputs of the first two cycles are not checked. With random initial state
the simulator applies an asynchronous reset only at an edge of the reset net,
so a flop behind a synchronizer that starts at 0 keeps its random value until
the first clock edge. Every later reset is checked from its first cycle.

Tests
-----

The review rows A1 to A9 and B1 to B6 are those of ``design_review.rst``.
Cases from the slot ring models of ``models.rst`` are named after their
counterexamples.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - test
     - stimulus and checks
     - covers
   * - ``top_reset_values``
     - An AXIS beat and an APB read in the first cycle after reset. Reset
       values of every register and active copy, ``PSLVERR`` on unmapped
       addresses and read-only registers, byte strobes, address bits 1:0,
       ``READY`` after the initial clear, a refused set raising ``irq_o``, a
       time step while stopped, a counter cleared by a write.
     - reset, registers
   * - ``top_normal_cp``
     - The 30 kHz normal-CP reset offset table with a small carrier, started
       late in a slot so first beats are checked in three slots.
     - exact-cycle play-out
   * - ``top_unequal_offsets``
     - An offset table of our own with symbol lengths of 4,700 to 5,000 ns
       over three slots.
     - exact-cycle play-out
   * - ``top_layers_1_to_16``
     - Each layer count from 1 to 16 committed while stopped, two symbols of
       traffic each, beat every clock and random gaps alternately. Checks
       ``APPLIED_SLOT`` after every enable. ``ENABLE`` is cleared 40 cycles
       after the second play-out, wherever the later symbols are then.
       Passes.
     - requirement 1, layer counts
   * - ``top_rotation_all``
     - 16 layers, sections starting at PRBs 0 to 3 modulo 4 (every row start
       modulo 16) on every stream, so every write rotation occurs, with
       overlapping descriptors and packets of 2 and 30 PRBs.
     - rotations, all 16 start offsets
   * - ``top_prb274_midrow``
     - 275 PRBs: sections ending mid-row in PRB 274, a one-PRB section at
       274, a 275-PRB section in two packets.
     - corner case PRB 274
   * - ``top_split_mtu9000``, ``top_split_mtu1500``
     - 275-PRB DL and UL descriptors and sections split into packets at MTU
       9,000 and 1,500, and a packet one PRB over the limit (malformed).
     - A2
   * - ``top_window_edges``
     - Frames one cycle before the window, on its first cycle, on its last
       cycle and on the closing cycle, then the next packet of the late
       stream in sequence on time.
     - A7, window edges
   * - ``top_missing_duplicate``
     - A section without data, a duplicated packet, a repeated packet with a
       new number (duplicate by PRB), a gap, a conflicting descriptor, three
       kinds of unmatched packet, a number 64 and 65 behind.
     - B2, missing and duplicated sections
   * - ``top_cplane_padding``
     - DL and UL header-only frames of 32, 33, 44, 59 and 60 bytes (stored)
       and of 31, 61, 64, 65 and 100 bytes (malformed).
     - A3
   * - ``top_seq_restart``
     - A DU restart numbering from 0, and a stray number far ahead.
     - B6
   * - ``top_layers_change``
     - Under traffic, 16 layers to 4, back to 16 with descriptors but no data
       on layers 4 to 7 and nothing on 8 to 15, then 8 PRBs to 16. High
       layers must play zero after the change.
     - A4, layer count under traffic
   * - ``top_step_receive``
     - 2 layers by 64 PRBs, symbols 4,800 ns apart, ``RX_EARLY`` 1,560 ns
       (rule 8 allows 1,575 ns). A forward time step while a 49-beat packet
       is arriving, the next window opening 2 ns after the hold-off, with
       data on its first cycle.
     - A7, time step
   * - ``top_step_playout``
     - The set of ``top_step_receive``. A forward step in the middle of a
       play-out, a backward step in the
       middle of the next one, and a step between prefetch and play-out, each
       followed by data in the first symbol after the hold-off.
     - A7, time step, ``dl_step_during_fill_then_play``
   * - ``top_stalled_packet_reuse``
     - A packet held by the MAC from before its prefetch until after its slot
       has been given to the symbol three later, then the same across a time
       step. Its tail must not be written anywhere.
     - ``dl_stalled_packet_after_reuse``
   * - ``top_prefetch_on_last_beat``
     - Three changeovers from one-layer 152-PRB symbols 6,000 ns apart with
       ``PREFETCH_LEAD`` 288 ns, on the limit of rule 11, to 8-PRB symbols.
       The short set's lead (307, 304 and 300 ns, found by search) puts the
       prefetch of its first symbol one cycle before, on and one cycle after
       the last beat of the long symbol before it. The play-out rule must
       abandon it in the first two cases and play it in the third. No passing
       set alone can bring a prefetch that close at a nominal clock, because
       rule 11 leaves at least ``K / 512`` cycles. The test checks the
       precoder sidebands of every cycle from the long symbol's first beat to
       40 cycles after the short one's last, ``ABANDONED``, ``DL_PLAYED``,
       and ``DL_MISSING``, which must count the short symbol's section
       without data only when it plays.
     - A9, B5, ``dl_prefetch_on_last_beat``
   * - ``top_prefetch_on_last_beat_fast``
     - The long set of ``top_prefetch_on_last_beat`` alone with PTP time
       2,400 ppm fast, beyond the 1,953 ppm that the check protects, and
       traffic on 28 symbols. The phase of block time puts each prefetch on
       the last beat of the play-out before it or one cycle after. The test
       works out from the cycles of the instants which symbols the play-out
       rule abandons (11 of 29, each on a last beat, and 6 prefetches one
       cycle after one) and expects exactly that many in ``ABANDONED``. The
       model checks every beat and first-beat cycle.
     - A9, play-out rule within one set
   * - ``top_step_pending_commit``
     - A time step while a committed set waits for its slot boundary. The
       set must apply at the first boundary after the new alignment.
     - concurrent requests, time step
   * - ``top_ctrl_enable_commit``
     - One CTRL write clearing ENABLE and setting COMMIT (the schedule stops,
       then the set applies at once), and one setting both (the enable comes
       first, the set applies at a later slot boundary). The first write
       comes right after the third play-out, whatever the schedule is doing.
       Passes.
     - concurrent requests, registers
   * - ``top_descriptor_burst``
     - 64 descriptors in 64 consecutive cycles, then one-PRB packets back to
       back, and descriptors each followed by their packet one cycle later.
     - concurrent requests, one decision per cycle
   * - ``top_wrap_high_time``
     - A start time above 2^62 ns a slot before a symbol-number wrap, 30
       symbols across it.
     - A1
   * - ``top_reset_traffic``
     - Reset while a packet is on the wire, the held beat taken in the first
       cycle after reset together with an APB read, then a new configuration
       and traffic, then a reset in the middle of a play-out.
     - reset in mid-traffic
   * - ``top_back_to_back``
     - 2 layers by 152 PRBs, symbols 6,000 ns apart, ``PREFETCH_LEAD``
       288 ns, just inside rule 11 (``K x 3.125 x 513 / 512 +
       PREFETCH_LEAD`` is 5,999.1 ns). 30 symbols play back to back, every
       first beat on its instant and none abandoned. The same set with
       289 ns is refused with code 11.
     - A9
   * - ``top_period_change``
     - A slot period of 67,200 ns changed to 61,600 ns under traffic. Symbol
       numbers afterwards must follow whole periods since time zero.
     - B1
   * - ``top_shadow_busy``
     - One refused set for each check code 1 to 11, ``CHECK_CODE`` kept
       after a pass, then a commit under a running schedule with shadow
       writes and a second ``COMMIT`` while busy (``PSLVERR``, no change).
     - B4, configuration check
   * - ``top_timing_changeover``
     - Play-out advance changed twice under a running schedule so that the
       play-out, slot and order rules each drop a symbol.
     - B5
   * - ``top_full_carrier``
     - 16 layers of 275 PRBs, a beat every clock, three symbols.
     - requirement 1, zero stall
   * - ``top_random_1`` to ``top_random_5``
     - Random carrier, layer count and MTU, then 28 symbols of random
       traffic: sections in random packet sizes, missing data, bad lengths,
       repeated packets, conflicting descriptors, bad lengths of header-only
       frames, streams and PRBs outside the snapshot, early and late symbols,
       numbers far ahead, UL descriptors, another configured EtherType,
       foreign EtherType, unknown types, streams above 15, zero PRBs.
     - random traffic
   * - ``top_random_full``
     - 16 layers of 275 PRBs, up to four sections per layer in random packet
       sizes, some sections without data, five symbols.
     - requirement 1, random traffic
   * - ``top_random_commits_1``, ``top_random_commits_2``
     - Five random sets (carrier, layer count, MTU, some refused) committed
       under traffic that follows each slot's set.
     - A4, commits under traffic
   * - ``top_random_timing``
     - As above, with random play-out advance, early limit and prefetch lead
       in each set, so changeovers meet the order, slot and play-out rules.
     - B5, commits under traffic
   * - ``top_random_steps_1``, ``top_random_steps_2``
     - Random carrier and layer count, ten abandons at random cycles after
       bursts of traffic, with frames still on the wire and any instant or
       play-out in the abandon cycle. About one in three is a cleared
       ``ENABLE`` followed by an enable on a random cycle, the others are
       time steps of random size forward and back. Descriptors for the first
       symbol and the three before it follow each abandon, so many arrive
       while the timebase aligns. Passes, and so did 40 further seeds.
     - time step, stop, random
   * - ``top_underrun_tail_never``
     - A packet held by the MAC after its fourth beat whose tail never
       comes. ``DL_UNDERRUN`` must read 0 before the prefetch and 1 from two
       cycles after it, later symbols play while the port is blocked, and a
       reset forgets the frame. Passes.
     - underrun of a stalled packet
   * - ``top_underrun_tail_late``
     - A tail held until its symbol has played (not counted one cycle after
       the prefetch, counted four cycles after it, and not again when the
       tail comes), then four-beat packets whose last beat comes 6, 9, 8 and
       5 cycles before the prefetch: lost and seen from four cycles after the
       prefetch, written whole, lost, and lost and seen from two cycles after
       the prefetch. Passes.
     - underrun of a stalled packet, row-write timing
   * - ``top_stop_during_playout``
     - ``ENABLE`` cleared with its abandon cycle inside a play-out, on its
       last beat, one cycle after it, on the play-out instant, on the
       prefetch and one cycle after it, and while a packet and descriptors
       arrive. Then time steps on a last beat and one cycle after it. Checks
       the abort beat, ``DL_PLAYED``, ``DL_MISSING`` of a section without
       data when the stop meets the prefetch, and that a stop sets no
       ``IRQ_STATUS.TIME_STEP``. Passes.
     - ENABLE cleared during a play-out, abandon on a last beat
   * - ``top_frames_while_aligning``
     - One descriptor per enable on cycles ``w + 1``, ``w + 2``, ``w + 64``,
       ``w + 257`` (early, whatever its symbol) and ``w + 258`` (late for an
       older symbol, early for the first one), ``STATUS.RUNNING`` read in
       ``w + 2``, and two enables on a symbol edge that tell ``T_a`` of cycle
       ``w + 1`` from those of ``w`` and ``w + 2``. Then one descriptor per
       time step in cycles ``A``, ``A + 64``, ``A + 255`` and ``A + 256``,
       for an older, a skipped and the first scheduled symbol. Passes.
     - frames while the timebase aligns
   * - ``top_abandon_near_first_beat``
     - One frame per abandon: one-PRB packets 1 to 10 cycles before a time
       step, eight-PRB packets 4 and 5 cycles before, descriptors 0, 1, 4 and
       5 cycles before, and a packet 5 cycles and a descriptor 0 cycles
       before a cleared ``ENABLE``. The test checks its own count of every
       outcome and of ``DL_UNDERRUN`` after each abandon. Passes.
     - abandon within 8 cycles of a first beat
   * - ``top_abandon_at_refusal``
     - A changeover from 152-PRB symbols (``PREFETCH_LEAD`` 288 ns, on the
       limit of rule 11) to 8-PRB symbols whose prefetch lead is
       chosen so that the prefetch of the first short symbol falls exactly on
       the last beat of the long one, where the play-out rule refuses it. The
       abandon cycle is placed on that last beat and one cycle after it, each
       by a cleared ``ENABLE`` and by a time step. On the last beat the beat
       must carry ``pre_last_o`` and ``pre_abort_o``, ``ABANDONED`` rise by 2
       and ``DL_PLAYED`` by 0. One cycle later the symbol plays whole,
       ``ABANDONED`` rises by 1 and ``DL_PLAYED`` by 1. The refused symbol
       holds a section without data, which ``DL_MISSING`` must never count.
       The test checks the precoder sidebands of every cycle from the play-out
       instant to 300 cycles after the abandon, and adds the symbols a step
       skips to its expected ``ABANDONED``. Passes.
     - play-out rule and abandon in one cycle
   * - ``top_abandon_before_instant``
     - Abandon cycles one and two cycles before a prefetch and before a
       play-out instant, by cleared ``ENABLE`` and by time steps, with a
       section of the symbol left without data. The symbol must count once
       in ``ABANDONED``, never in ``DL_PLAYED``, and in ``DL_MISSING`` only
       when its prefetch came before the abandon. No beat may leave from 40
       cycles before the prefetch to 300 cycles after the abandon. Passes.
     - abandon just before an instant

   * - ``top_ul_full_mtu9000``, ``top_ul_full_mtu1500``
     - A full UL symbol, 16 layers by 275 PRBs, at ``PACER_RATE`` 625 with
       ``m_axis_tready_i`` high. Prints the drain time as ``FIGURE
       ul_drain_mtu9000`` and ``ul_drain_mtu1500`` (first offer to last take,
       both included), which must be at most 5,677 cycles, and the drain time
       that the pacer rules alone allow.
     - acceptance figure, requirement 6
   * - ``top_ul_pacer_mtu1500``, ``top_ul_pacer_mtu9000``
     - Eight layers of 100 PRBs per symbol at ``PACER_RATE`` 625, three idle
       symbols that fill the bucket, then a burst of three sections per
       layer. The fullest 1 us window must reach 70% of the limit.
     - A8
   * - ``top_ul_edf_distinct``, ``top_ul_edf_equal``
     - Two sections on each of four streams, deadlines falling with the
       stream or all equal. The test checks the stream and entry order of
       every frame itself. With equal deadlines ``UL_TX_OPEN`` is 1,500 ns,
       after the symbol completes, and no frame may be offered before it.
     - EDF order
   * - ``top_ul_edf_two_pending``
     - Two symbols pending at once, stream 0 of the newer one due before
       streams 1 to 3 of the older one, which it must overtake.
     - EDF order, two FULL slots
   * - ``top_ul_edf_commit``
     - Twelve symbols drain while a commit reverses the deadline table. The
       first symbol leaves from stream 0, the last from stream 3.
     - EDF order, deadline table change
   * - ``top_ul_split_mtu9000``, ``top_ul_split_mtu1500``
     - A 275-PRB section on each of two streams, split at 187 and at 30 PRBs,
       with ``m_axis_tready_i`` at random. The test checks the packets'
       PRB ranges itself.
     - A2, MTU split
   * - ``top_ul_prb274_midrow``
     - Sections ending mid-row in PRB 274, one PRB at 274, sections starting
       mid-row, one split in two packets.
     - corner case PRB 274
   * - ``top_ul_overrun_killed``
     - A 76-beat frame held on the stalled port while the combiner sends
       ``n + 1`` and ``n + 2``. The frame must end killed, three sections
       count as overrun, and both later symbols are sent.
     - B3, UL overrun
   * - ``top_ul_expiry``
     - Descriptors for five symbols the combiner never sends, then two
       symbols of normal traffic that must drain.
     - A5
   * - ``top_ul_deadline_late``
     - The last column lands 600 ns before the deadline. The first section
       fits, the second (130 PRBs) cannot finish and is dropped, the third
       (one PRB) is sent.
     - packet start rule, ``UL_LATE``
   * - ``top_ul_short_long``
     - A short symbol followed by the next first beat, a long symbol, and a
       short symbol that is still filling when its context expires.
     - combiner intake, ``UL_INCOMPLETE``
   * - ``top_ul_no_context``
     - Combiner symbols never scheduled, sent a second time, and before
       their window opens, a second descriptor for one entry, and a
       descriptor after its symbol drained (both refused). A symbol sent
       inside its window gets a descriptor after it completed, which must
       be sent.
     - combiner intake, UL descriptor conflicts
   * - ``top_ul_layers_change``
     - Layer count 4 to 8 to 2 committed under UL traffic, descriptors on
       every layer of each slot's set.
     - layer count under traffic
   * - ``top_ul_step_midframe``
     - A time step while a frame waits on the stalled port and the next
       symbol fills, then traffic after the hold-off. The seven sections of
       both symbols that have no packet started count in ``UL_LATE``.
     - time step, B3
   * - ``top_ul_reset_both``
     - Reset with DL packets arriving, UL frames leaving and the combiner in
       mid-symbol. A combiner first beat, the held AXIS beat and an APB
       access in the first cycle after reset, then traffic in both
       directions.
     - reset in mid-traffic
   * - ``top_ul_full_after_last_column``
     - Six symbols whose only sections hold the last column, so the first
       frame after completion reads the column that arrived last.
     - ``ul_full_after_last_column``
   * - ``top_ul_release_under_stalled_frame``
     - A frame waits on the stalled port, its context expires, and the
       combiner refills its slot with a later symbol. The frame must end
       killed with its own data or zero.
     - ``ul_release_under_stalled_frame``, B3
   * - ``top_ul_random_1`` to ``top_ul_random_3``
     - Random carrier, layers, MTU, pacer rate, deadlines and transmit open,
       then 14 symbols with zero to four random sections per stream and
       normal, short, long, missing or unknown combiner symbols, with
       ``m_axis_tready_i`` at random or in bursts, and now and then held low
       for 1,500 to 5,000 cycles, which brings overruns, expiries and killed
       frames.
     - random UL traffic
   * - ``top_ul_random_stall_1`` to ``top_ul_random_stall_3``
     - As ``top_ul_random_1``, and the port is also held on the first or
       the last beat of every frame for a random 1 to 120 cycles. The third
       runs seed 8093, in which a section is dropped as late in the cycle
       after an overrun's first beat (see below).
     - random UL traffic under backpressure
   * - ``top_ul_stall_deadline``
     - The port stalls from beat 10 of the first frame until 5,000 ns past
       the deadline of the second class. No packet may start while more
       than 8 beats of earlier frames wait, so the second class starts too
       late and counts in ``UL_LATE``, and the later classes are sent.
     - start rules under backpressure
   * - ``top_ul_stall_first_beats``, ``top_ul_stall_last_beats``
     - Two symbols of eight split sections in 8-beat packets, the port
       stalled for 30 cycles on the first beat or for 20 cycles on the last
       beat of every frame, with ``PACER_RATE`` 100 and 120. The stalls are
       shorter than the bucket's refill, so every start waits on the pacer.
       All 48 packets must leave good.
     - pacer and start rules under backpressure
   * - ``top_ul_reset_under_stall``
     - Reset while the first frame of a symbol waits on the held port and
       seven sections are pending, then a new symbol after bring-up. Every
       stream's sequence restarts at 0 and the bucket starts empty.
     - reset in mid-traffic
   * - ``top_ul_expiry_on_held_last_beat``, ``top_ul_overrun_on_held_last_beat``
     - The last beat of a frame waits on the stalled port while its
       context expires or its slot is taken by an overrun. Its reads have
       reached the banks, so it must end good. The next section's frame is
       either killed or never started, in which case it counts in
       ``UL_LATE`` or ``UL_OVERRUN``.
     - frame kill rule
   * - ``top_ul_step_on_held_first_beat``
     - As ``top_ul_step_midframe``, with the port stalled on the first beat
       of the first frame. The frame must end killed with its header intact.
     - time step under backpressure
   * - ``top_ul_pacer_commit_under_stall``
     - A commit lowers ``PACER_RATE`` from 625 to 150 and the MTU to 10
       PRBs a packet while frames wait on a port that is ready half the time.
     - configuration change under backpressure
   * - ``top_ul_irq_bits``
     - A short symbol, an expiry with a section unsent and an overrun each
       set their own ``IRQ_STATUS`` bit and no other, ``irq_o`` follows
       ``IRQ_ENABLE``, and a write of 1 clears each bit.
     - UL interrupts
   * - ``top_ul_counter_clear_at_take``
     - A held port is released in a known cycle so that a frame's last beat
       is taken in cycle ``X``. A clearing write of ``UL_PACKETS`` in ``X - 2``
       to ``X`` must leave it at 1, and one in ``X + 1`` or ``X + 2`` at 0.
     - concurrent requests, counters
   * - ``top_counter_clear_same_cycle``
     - Packet tails held past the prefetch make underruns of the prefetch
       cycle ``X``. Clearing writes to ``DL_UNDERRUN`` land in ``X + 1``,
       ``X`` and ``X + 2`` after a first underrun left it at 1, and it must
       then read 1, 1 and 0.
     - concurrent requests, counters
   * - ``top_busy_writes``
     - A COMMIT, then back to back a shadow write, a COMMIT that clears
       ``ENABLE`` and a STATUS read, and the same writes three times while
       the checked set waits. Every write gets ``PSLVERR``, the schedule
       keeps running, and the checked set applies once with nothing of the
       refused writes.
     - concurrent requests, registers
   * - ``top_step_commit_waiting``
     - A time step 3,000 cycles after a COMMIT, once the check is over and
       before the earliest slot boundary the set could take. The set must
       apply to the first slot that starts at or after ``T_a``, and not to
       the slot in progress at the step.
     - concurrent requests, time step
   * - ``top_step_during_clear``
     - 16 layers of whole-carrier data, then a step in the cycle after a
       last beat and one in the middle of a play-out, each while the other
       slots clear. The three symbols after each hold-off write three PRBs
       of one layer and must play zero everywhere else.
     - concurrent requests, time step, clear
   * - ``top_section_back_to_back``
     - A descriptor and a packet of its entry in consecutive cycles, and
       packets of one section back to back: in order, overlapping
       (duplicate by PRB), with a gap (missing), and the lower half behind
       the upper (duplicate).
     - concurrent requests, section table
   * - ``top_ul_first_after_last_column``
     - The first beat of the next symbol in the cycle after the ``K``-th
       column, twice, and once in the cycle the ``K``-th column would have
       come.
     - concurrent requests, combiner intake
   * - ``top_ul_expiry_at_start``
     - A commit raises the UL deadlines after three contexts were
       allocated, so their packets may still start when the context expires.
       From the measured delay between the ``K``-th column and a packet
       start, the combiner completes each symbol so that its packet starts
       in the free cycle ``f`` (the cycle before ``E(n)`` is reached), in
       ``f - 1`` and in ``f + 1``. The first two must start there and be
       killed without a late count, the third must not start and counts in
       ``UL_LATE``.
     - concurrent requests, expiry
   * - ``top_ul_overrun_at_start``
     - A first pass measures when the first packet of stream 3 starts after
       the ``K``-th column. Four symbols later the combiner starts ``n + 2``
       one cycle before that start, so the overrun releases the slot in the
       start cycle.
     - concurrent requests, overrun
   * - ``top_ul_descriptor_at_free``
     - A symbol filling inside its window is ended by a repeated first beat
       in cycle ``b``, which frees its context in ``b + 1``. UL descriptors
       for it come at ``b - 3`` (decided in ``b``, stored), ``b - 2``
       (decided in the free cycle, a conflict), and ``b + 1``, ``b + 2`` and
       ``b + 10`` (conflicts). Twice, then later traffic drains.
     - concurrent requests, UL descriptors
   * - ``top_ul_descriptor_at_step``
     - A time step in cycle ``A`` frees the UL contexts in ``A - 1``. UL
       descriptors of the symbol in its window come at ``A - 5`` (stored,
       then late at the step), ``A - 4`` (decided in the free cycle, a
       conflict) and ``A - 1`` (a conflict). Traffic after the hold-off
       drains.
     - concurrent requests, UL descriptors, time step
   * - ``top_ul_expiry_window_changeover``
     - With DL and UL traffic in every symbol, two commits shorten
       ``PLAYOUT_ADVANCE`` and ``RX_EARLY`` and raise the UL deadlines to
       27,000 and 26,990 ns, which check 9 passes on its own. Against the
       active set an expiry would come 0 or 10 ns before a window open four
       symbols later, so both are refused with code 14. A third set moves
       symbols 1 to 3 and 10 to 13 earlier with deadlines of 20,990 ns, so
       that only the span from symbol 13 of the active set to symbol 3 of the
       next slot (26,000 ns) fails, and it is refused too. The test checks
       ``irq_o`` with REFUSED enabled, that ``APPLIED_SLOT`` and every active
       register keep their values, and that every symbol, including six
       after the refusals, sends its frame with no conflict, late section,
       incomplete symbol or abandon.
     - concurrent requests, check 14
   * - ``top_ul_expiry_before_window_changeover``
     - The same commit with deadlines of 26,989 ns, 1 ns inside check 14,
       is accepted. Contexts allocated under the new set for symbols of the
       old slot expire 11 ns before the window open four symbols later, and
       that symbol gets the freed context. Ten later symbols carry DL and UL
       traffic.
     - concurrent requests, check 14 margin
   * - ``top_ul_expiry_at_window_open``
     - Within one set with deadlines of 19,001 ns, each context is freed at
       expiry near the window open of the symbol three later. Offsets of
       8,003 and 7,995 ns after symbols 8 and 12 put the free of symbols 1,
       5 and 9 in the window-open cycle, one cycle before it and one cycle
       after it. Each expiring symbol is still filling, so its slot is freed
       with it. The symbol whose window opens must get a context and send
       all its frames, the expiring one counts four late sections and one
       incomplete symbol, and four symbols of the next slot show that every
       context and slot is still in use exactly once.
     - concurrent requests, expiry
   * - ``top_ul_expiries_together_4``, ``top_ul_expiries_together_5``
     - A commit at the start of a slot lowers every UL deadline by two symbol
       spacings (4,800 ns symbols), so the context of symbol ``n - 1``,
       allocated under the old table, expires in the same cycle as that of
       ``n + 1``, allocated under the new one, and ``n`` with ``n + 2``,
       where ``n`` is the last window under the old set. Four contexts are
       live at the first of these expiries. The old deadlines are set 11 or 13 ns
       inside check 14, so the window four symbols after each pair opens 4
       or 5 cycles after the free. The symbols from the commit to two after
       it get no combiner data. The test checks that both contexts of a pair
       expire in one cycle, that the window in the gap gets a context and
       every symbol after it sends its four frames, and that the held
       symbols count four late sections each, with no conflict.
     - concurrent requests, expiry
   * - ``top_ul_first_beat_at_expiry_m3`` to ``_p3``
     - A commit raises the UL deadlines to 14,000 ns and ``UL_TX_OPEN`` to
       12,600 ns after symbol ``n`` was allocated with deadlines of
       12,000 ns, so ``n``'s sections still fit their deadline when its
       context expires but cannot start before it. The combiner sends
       ``n``, ``n + 1`` and ``n + 2`` back to back, with the first beat of
       ``n + 2``, which falls on ``n``'s slot, 3 cycles before to 3 cycles
       after ``n``'s free cycle ``f`` (``_m3`` to ``_p3``). Up to ``f`` the
       first beat must drop ``n`` with two sections in ``UL_OVERRUN``, from
       ``f + 1`` the slot is free and they count in ``UL_LATE``. ``n`` sends
       nothing, ``n + 1``, ``n + 2`` and four later symbols send both their
       frames, and nothing is killed, incomplete or refused.
     - concurrent requests, overrun, expiry
   * - ``top_ul_short_back_to_back``
     - One UL symbol of 16 layers by 8 PRBs with four 1-PRB sections on
       every stream (start PRBs 0, 2, 4, 6), MTU 9,000, ``PACER_RATE`` 625,
       a full bucket and ``m_axis_tready_i`` high, so 64 frames of 80 bytes
       and two beats. The bucket loses 414/16 bytes a frame at a start every
       second cycle and never runs short. The frames must leave stream by
       stream, entries in order, with no idle cycle between them. The test
       follows the bucket from the starts seen and reports every frame that
       started later than the back-to-back cycle that the bucket and the
       start rules allowed.
       Fails on this RTL: the packets of one class start 7 cycles apart
       and a class change takes 11, 375 idle cycles in all.
     - back to back, short sections
   * - ``top_ul_short_symbol_change``
     - As above on two symbols, deadlines falling by 100 ns a stream. The
       combiner sends the newer symbol first, so it drains until the older
       one completes and goes ahead, and the frames change class and change
       symbol twice. Each symbol must leave in stream order 15 to 0, with no
       idle cycle where the bucket allowed a start and some symbol had been
       complete for 32 cycles.
       Fails on this RTL: 759 idle cycles over 128 frames, 125 of them
       gaps where a start was allowed. The order and both symbol changes
       are right.
     - back to back, EDF across symbols
   * - ``top_ul_short_no_loss``
     - 16 layers by 4 PRBs, MTU 66 (one PRB a packet), ``PACER_RATE`` 625,
       offsets 0, 550 and 1,100 ns and then 11,000 ns on in steps of
       4,000 ns, slot 62,000 ns. Symbols 0 to 2 of three slots each carry
       four 1-PRB sections on all 16 streams, with the combiner starting
       2 cycles after the symbol start. The pacer alone sets the pace, 64
       frames in 170.4 cycles against symbols 176 cycles apart. Every frame
       must leave: ``UL_OVERRUN``, ``UL_LATE`` and ``UL_KILLED`` 0,
       ``UL_PACKETS`` 576. The back-to-back check above also runs.
       Fails on this RTL: ``UL_OVERRUN`` 81, ``UL_KILLED`` 3,
       ``UL_PACKETS`` 492.
     - back to back, check 10 at its limit
   * - ``top_align_step_2`` to ``_260``
     - An enable in cycle ``w``, then a time step with its step cycle in
       ``w + 2``, 3, 8, 32, 64, 100, 256 and 257 (in the alignment) and
       258, 259 and 260 (after it). Three probes each: a step 1 ms ahead,
       2 ms back and 30 us ahead, each to 2 ns before the hold-off of a
       symbol. The schedule must come back through the step's alignment:
       the next two symbols play, ``ABANDONED`` counts the symbols of the
       skip window, ``TIME_STEPS`` the steps, and no RTL assertion fires.
       All pass.
     - time step during an alignment
   * - ``top_align_stop_2`` to ``_257``
     - An enable in cycle ``w`` and ``ENABLE`` cleared with its access phase
       in ``w + 2``, 3, 8, 32, 64, 100, 256 and 257, the first two back to
       back on APB. Three probes each, enabled again at once, after 400
       cycles and after the clear. The next two symbols must play, nothing
       counts in ``ABANDONED`` or ``TIME_STEPS``, and no RTL assertion fires.
       All pass.
     - stop during an alignment
   * - ``top_step_then_stop``, ``_100``, ``_254``
     - 2 layers by 4 PRBs, symbols 4,000 ns apart, running. A time step to
       500 ns before the window open of a symbol, so that its skip window
       holds three symbols, and ``ENABLE`` cleared with its access phase in
       the step cycle ``A``, in ``A + 100`` or in ``A + 254``, so the stop
       abandons in the step's alignment or in ``A + 256``. ``ABANDONED`` is
       read on exact cycles around each event cycle ``x`` of the table
       "Event cycles of a step and a stop": the step's abandons (``A - 2``,
       the symbols that held a DL slot in ``A - 1``), the stop's (none) and
       the three skipped symbols (``A + 255``). Four probes, reading in
       ``x + 1`` and ``x + 3``, then in ``x`` and ``x + 2``, so that each
       count must be seen first by the read in ``x + 2``. A read closer than
       two cycles to the stop's write is left out, so the base test cannot
       read in ``A - 1`` and ``A``. The reference model checks the same reads
       without slack, and ``ABANDONED`` and ``TIME_STEPS`` again 5,000 cycles
       after the step. Each probe is followed by a new enable.
       Passes.
     - time step, stop
   * - ``top_step_then_step_150``, ``_300``
     - As ``top_step_then_stop``, with a second time step in ``A + 150`` or
       ``A + 300`` instead of the stop, whose skip window holds two symbols.
       The step in ``A + 150`` drops the three skipped symbols of the first,
       and the one in ``A + 300`` comes after their count and keeps them.
       ``ABANDONED`` is read around ``A - 2``, the second step's abandon
       cycle less two, ``A + 255`` and the second step's cycle plus 255.
       Passes.
     - time step during an alignment
   * - ``top_step_stop_enable_253``, ``_254``
     - As ``top_step_then_stop``, with ``ENABLE`` set again with its access
       phase in ``A + 253`` or ``A + 254``. The enable in ``A + 253`` starts
       its alignment before the count and drops the three skipped symbols,
       and the one in ``A + 254`` keeps them. ``ABANDONED`` is read on exact
       cycles as above.
       Passes.
     - time step, stop, enable during an alignment
   * - ``top_check_rate_limits``
     - Sets just inside and just outside rules 6, 8, 10, 11 and 13 with a
       cycle of 3.125 x 513 / 512 ns, each outside set inside the rule with
       a cycle of 3.125 ns: ``RX_LATE`` 592 and 591 ns, ``RX_EARLY`` 3,679
       and 3,680 ns, symbols 4,409 and 4,408 ns apart at ``PACER_RATE`` 20,
       pairs of 275-PRB symbols 10,383 and 10,382 ns apart, and
       ``UL_TX_OPEN`` 9,536 and 9,537 ns. Each outside set must be refused
       with its code and each inside set pass.
       Passes.
     - check against the rate of PTP time
   * - ``top_check_rate_code11``
     - PTP time 100 ppm fast, 8 layers by 275 PRBs, ``PREFETCH_LEAD``
       50 ns, symbols in pairs 10,363 ns apart. The set must be refused with
       code 11. Then 28 symbols of the set with pairs 10,383 ns apart, with
       full DL traffic, must all play (``ABANDONED`` 0).
       Passes.
     - check against the rate of PTP time
   * - ``top_check_rate_inside_1000ppm``, ``_1953ppm``
     - The pairs 10,383 ns apart, just inside rule 11, with PTP time 1,000
       and 1,953 ppm fast and full DL traffic. 28 symbols must play, every
       first beat on its instant, none abandoned.
       Both pass on this RTL.
     - check against the rate of PTP time
   * - ``top_check_rate_drain``
     - The set just inside rule 10 above with PTP time 1,000 ppm fast, 20
       UL symbols of four 8-PRB packets at ``PACER_RATE`` 20. Every packet
       must leave, none late or overrun.
       Passes on this RTL.
     - check against the rate of PTP time
   * - ``top_uplane_empty_last_beat``
     - DL U-plane packets of 2, 6, 10 and 14 PRBs, whole beats long,
       followed by a last beat with ``s_axis_tkeep_i`` zero, so their length
       is ``32 + 48 x count``, on two symbols, one with random idle cycles.
       They must be accepted and played. A 2-PRB packet with two empty beats
       (192 bytes) and DL and UL header-only frames with an empty second
       beat (64 bytes, not one beat of 32 to 60) are malformed.
       Passes.
     - frame length
   * - ``top64_carrier_limit``
     - Layout build (``make test-top-64``, ``MAX_PRB_P = 64``). ``STATUS.READY``
       low 40 cycles before the 768-cycle initial clear ends and high 40
       cycles after, ``CARRIER`` and its active copy 16 layers by 64 PRBs
       after reset, 65, 275 and 0 PRBs refused with code 2 and the active
       set kept, 8 layers by 64 PRBs passed.
       Passes.
     - 64-PRB build
   * - ``top64_full_traffic``
     - Layout build. Full DL traffic at 16 layers by 64 PRBs, symbols
       6,000 ns apart, with sets of 65 and then 275 PRBs committed under it.
       Both must be refused with code 2, the active set kept, and every RE
       of every symbol played as written.
       Passes.
     - 64-PRB build
   * - ``top64_clear_time``
     - Layout build. 16 layers by 64 PRBs, symbols 4,800 ns apart,
       ``RX_EARLY`` 9,540 ns, on the limit of rule 8 with the 768-cycle
       clear, so every third window opens 3 cycles after the 16-cycle margin
       past the clear of its slot. 20 symbols with full traffic must get
       their slots and play.
       Passes.
     - 64-PRB build, DL clear time
   * - ``top64_step_skip_many``
     - Layout build. One layer by one PRB, symbols 1,000 ns apart with
       ``RX_EARLY`` 400 ns, which rule 8 passes only with the 768-cycle
       clear. A time step to 500 ns before a window open skips eleven
       symbols, which must count as six events of ``A + 255`` and five of
       ``A + 256``. ``ABANDONED`` is read on exact cycles around ``A - 2``
       and both skip cycles, in ``x + 1`` and ``x + 3`` in the first probe
       and in ``x`` and ``x + 2`` in the second, so the reads in ``A + 256``,
       ``A + 257`` and ``A + 258`` must see none, six and all eleven.
       Passes.
     - time step, more than six skipped symbols

Concurrent requests
-------------------

Every row of the table "Requests that meet on one resource" in
``interface.rst`` has a directed test. Where the ports allow it, the test
lands both requests in the cycle the row names and checks the row's
outcome, through the reference model and through counts the test expects
itself. Tests that were there before were
read for this and are listed only where they land the row's cycle. Where a
test aims at an exact cycle through the MAC model, the combiner or the APB
master, the bench fails the test if the request misses it.

.. list-table::
   :header-rows: 1
   :widths: 38 30 32

   * - row
     - test
     - note
   * - APB write clears a counter in the cycle it counts
     - ``top_counter_clear_same_cycle``, ``top_ul_counter_clear_at_take``
     - ``DL_UNDERRUN``, and ``UL_PACKETS``, which counts in the cycle a
       frame's last beat is taken
   * - commit while a check runs, or while a checked set waits
     - ``top_busy_writes``
     - the check alone takes about 200 cycles with the schedule stopped,
       and the set cannot apply before ``S(q, 5)``, so the writes 2,000 to
       6,000 cycles after the COMMIT meet a waiting set
   * - shadow write during a commit
     - ``top_busy_writes``, ``top_shadow_busy``
     -
   * - time step while a set waits for its slot boundary
     - ``top_step_commit_waiting``, ``top_step_pending_commit``
     - ``top_step_commit_waiting`` steps after the check,
       ``top_step_pending_commit`` during it
   * - time step during a clear
     - ``top_step_during_clear``
     -
   * - C-plane write and U-plane lookup of one entry in consecutive cycles
     - ``top_section_back_to_back``, ``top_descriptor_burst``
     -
   * - two U-plane packets of one section back to back
     - ``top_section_back_to_back``
     -
   * - window close in the cycle of a frame's first beat
     - ``top_window_edges``
     -
   * - window open in the cycle of a frame's first beat
     - ``top_window_edges``
     -
   * - DL slot leaves RECEIVING 1 to 4 cycles after a frame's first beat
     - ``top_abandon_near_first_beat``
     - by steps and stops. A prefetch cannot come there, because check 6
       puts the window close at least ``beats + 16`` cycles before it
   * - DL slot leaves RECEIVING 5 or more cycles after a frame's first beat
     - ``top_abandon_near_first_beat``
     -
   * - prefetch or abandon while a packet is arriving or held back
     - ``top_underrun_tail_late``, ``top_underrun_tail_never``,
       ``top_step_receive``
     -
   * - abandon in the cycle of a symbol's last precoder beat
     - ``top_stop_during_playout``, ``top_abandon_at_refusal``
     - by a stop and by a time step. ``top_abandon_at_refusal`` also has
       the next symbol's prefetch, refused by the play-out rule, in that cycle
   * - abandon in the cycle of a prefetch that the play-out rule refuses
     - ``top_abandon_at_refusal``
     - by a stop and by a time step, with the refused prefetch on the last
       beat of the symbol before
   * - ENABLE cleared during a play-out
     - ``top_stop_during_playout``
     -
   * - frame during the 256 alignment cycles
     - ``top_frames_while_aligning``
     -
   * - ENABLE cleared and COMMIT set in one write
     - ``top_ctrl_enable_commit``
     -
   * - combiner first beat for a slot whose frame is on the wire
     - ``top_ul_overrun_killed``
     -
   * - context expiry in the cycle its symbol's last packet starts
     - ``top_ul_expiry_at_start``
     - the free cycle, the cycle before ``E(n)`` is reached
   * - combiner first beat and the ``K``-th column in one cycle
     - ``top_ul_first_after_last_column``
     - not possible, see below
   * - overrun and the start of a packet of the dropped symbol in one cycle
     - ``top_ul_overrun_at_start``
     -
   * - UL descriptor for a drained symbol, or decided as its context is
       freed
     - ``top_ul_no_context``, ``top_ul_descriptor_at_free``
     - the free after a repeated first beat, and the free by a time step
       (``top_ul_descriptor_at_step``). An expiry cannot be landed, because
       a descriptor after the window close is late
   * - UL context expiry and a window open in one cycle
     - ``top_ul_expiry_at_window_open``
     - within one set, where at most three contexts are live and the
       window gets another. Across a changeover checks 9 and 14 refuse it
       (``top_ul_expiry_window_changeover``,
       ``top_ul_expiry_before_window_changeover``)
   * - several UL contexts fall due in one cycle
     - ``top_ul_expiries_together_4``, ``top_ul_expiries_together_5``
     - two expiries, the most that a passing set brings into one cycle, see
       below. Four expiries, two of them on both slots, in
       ``ul_ctx_expiries_together_1`` to ``_4`` (unit)

One row cannot be landed exactly from the ports, and another only in part.

- A combiner first beat and the ``K``-th column cannot share a cycle,
  because the combiner port carries one beat per cycle and the first beat
  is itself a column. The test puts the next first beat in the cycle right
  after the ``K``-th column, where the symbol must complete and the next one
  fill the other slot, and once in the ``K``-th column's own cycle, where
  the filling symbol is incomplete.
- Within one set the expiries of two symbols lie a symbol spacing apart,
  at least 77.5 ns by checks 5 and 11. A set changes at a slot boundary of
  14 symbols, and at most four contexts are live, so only two contexts,
  one from each deadline table, can expire in one cycle at the ports. Four
  expiries in one cycle are landed in the unit bench, which gives four
  contexts one symbol start. At the ports the free cycle of the second
  context of a pair is not seen directly, because its window has closed
  long before and no packet can meet its deadline so near the expiry. The
  test checks the outcome the row protects, the context given to the window
  in the gap.

A combiner first beat on the slot of a pending symbol in the cycle its
context falls due at expiry meets two rules that claim the same sections.
Expiry comes first (Concurrent requests), so the sections count late, and
from one cycle earlier they count as an overrun.
``top_ul_first_beat_at_expiry_m3`` to ``_p3`` land the first beat around
that cycle. The free cycle itself is not seen at the ports there, and
the tests check the counter each section goes to and that every context and
slot is in use again afterwards.

Uplink results
--------------

Measured with ``make test-top``. Every UL test ends with the model's
frame-by-frame comparison and a read of all 21 counters, and the directed
ones also check the counts they mean to cause.

.. list-table::
   :header-rows: 1

   * - test
     - outcome
   * - ``top_ul_full_mtu9000``
     - passes, 32 packets drained in 5,319 cycles (``FIGURE
       ul_drain_mtu9000``), target 5,677
   * - ``top_ul_full_mtu1500``
     - passes, 160 packets drained in 5,618 cycles (``FIGURE
       ul_drain_mtu1500``), target 5,677
   * - ``top_ul_random_stall_3``
     - passes. An overrun's first beat in cycle ``b`` frees the older
       context in ``b + 1``, and the scheduler dropped one of its sections as
       late in ``b + 1``, when its deadline fit failed in that very cycle.
       The model had taken the fit at ``b`` and so expected that section in
       ``UL_OVERRUN``. It now takes the fit at ``b + 1``, as the
       specification's free cycle gives.
   * - every other ``top_ul_*`` test above
     - passes

Both drain times equal those of the specified bucket run alone, cycle by
cycle and apart from the design, which each of the two tests also prints.

With the start ranges and the bucket check above, ``make test-top`` passed
all 103 tests and the cover points. Over the whole list the model checked
the bucket at 2,952 starts, 1,401 of them with a range longer than one
cycle. We also ran a copy of the bench whose model takes three quarters of
``PACER_RATE``. It failed ``top_ul_stall_first_beats``,
``top_ul_stall_last_beats`` and ``top_ul_pacer_commit_under_stall`` on the
bucket check, so the check can fail under backpressure. The copy is not
part of the repository.

Cover points
------------

Every test prints a ``COVER name count`` line for each cover point below,
counted by the model and the APB master. The runner sums them over all
tests and adds the result ``top_cover_points``, which fails and names the
points that no test hit.

.. list-table::
   :header-rows: 1

   * - cover points
     - meant to be hit by
   * - ``outcome_RX_*``, each of the nine ingress outcomes
     - ``top_random_*``, and a directed test for each
   * - ``playout_layers_1`` to ``playout_layers_16``
     - ``top_layers_1_to_16``
   * - ``write_rotation_0`` to ``write_rotation_15``, the write rotation
       (k_s + l) mod 16 of accepted packets
     - ``top_rotation_all``
   * - ``first_beats_two_slots_normal_cp_table``,
       ``first_beats_two_slots_unequal_table``
     - ``top_normal_cp``, ``top_unequal_offsets``
   * - ``frame_on_window_open_cycle``, ``frame_on_window_last_cycle``,
       ``frame_on_window_close_cycle``
     - ``top_window_edges``
   * - ``aborted_playout``, ``underrun``, ``step_forward``,
       ``step_backward``, ``symbol_skipped_in_holdoff``
     - ``top_step_playout``, ``top_step_receive``,
       ``top_stalled_packet_reuse``
   * - ``symbol_dropped_by_order_rule``, ``symbol_dropped_by_slot_rule``,
       ``symbol_dropped_by_playout_rule``
     - ``top_timing_changeover``, ``top_prefetch_on_last_beat``
   * - ``symbol_number_wrap``, ``packet_ending_in_prb_274``,
       ``slot_period_change_applied``
     - ``top_wrap_high_time``, ``top_prb274_midrow``,
       ``top_period_change``
   * - ``check_code_1`` to ``check_code_11``
     - ``top_shadow_busy``, ``top_back_to_back``
   * - ``check_code_14``
     - ``top_ul_expiry_window_changeover``
   * - ``pslverr_unmapped``, ``pslverr_read_only``,
       ``pslverr_shadow_while_busy``, ``pslverr_commit_while_busy``
     - ``top_reset_values``, ``top_shadow_busy``
   * - ``underrun_tail_not_taken``, ``underrun_at_first_lost_beat``,
       ``slot_left_during_lookup``, ``abort_on_last_beat``,
       ``playout_stopped_by_enable``, ``frame_while_aligning``,
       ``late_frame_after_alignment``
     - ``top_underrun_tail_never``, ``top_underrun_tail_late``,
       ``top_abandon_near_first_beat``, ``top_stop_during_playout``,
       ``top_frames_while_aligning``, ``top_random_steps_*``
   * - ``ul_symbol_complete``, ``ul_symbol_short``, ``ul_symbol_long``,
       ``ul_symbol_no_context``, ``ul_symbol_freed_while_filling``
     - ``top_ul_short_long``, ``top_ul_no_context``,
       ``top_ul_step_midframe``
   * - ``ul_overrun``, ``ul_overrun_with_frame_on_wire``,
       ``ul_frame_killed``, ``ul_release_under_frame_overrun``,
       ``ul_release_under_frame_expiry``, ``ul_release_under_frame_step``
     - ``top_ul_overrun_killed``, ``top_ul_release_under_stalled_frame``,
       ``top_ul_step_midframe``
   * - ``ul_first_beat_in_expiry_free_cycle``, a first beat on the slot of
       a symbol in the free cycle of its context's expiry
     - ``top_ul_first_beat_at_expiry_0``
   * - ``ul_late_at_deadline``, ``ul_late_at_expiry``,
       ``ul_late_at_abandon``
     - ``top_ul_deadline_late``, ``top_ul_expiry``, ``top_ul_step_midframe``
   * - ``ul_expiry_at_window_open``
     - ``top_ul_expiry_at_window_open``
   * - ``ul_packet_split``, ``ul_packet_ending_in_prb_274``,
       ``ul_frame_at_small_mtu``
     - ``top_ul_split_*``, ``top_ul_prb274_midrow``, ``top_ul_pacer_mtu1500``
   * - ``ul_newer_symbol_first``
     - ``top_ul_edf_two_pending``
   * - ``ul_descriptor_conflict``, ``ul_descriptor_without_context``,
       ``ul_descriptor_while_pending``
     - ``top_ul_no_context``
   * - ``ul_descriptor_at_free``, ``ul_descriptor_before_free``,
       ``ul_descriptor_at_abandon``
     - ``top_ul_descriptor_at_free``, ``top_ul_descriptor_at_step``
   * - ``ul_pacer_checked``, a start checked against the model's bucket
     - the UL tests with ``m_axis_tready_i`` high
   * - ``ul_pacer_checked_under_stall``, ``ul_start_range_under_stall``, a
       start whose range is longer than one cycle
     - ``top_ul_stall_first_beats``, ``top_ul_stall_last_beats``,
       ``top_ul_random_*``
   * - ``ul_comb_beat_after_reset``, ``ul_tready_stall``
     - ``top_ul_reset_both``, the tests with a stalled port

Not covered
-----------

The UL tests leave out these cases:

- valid combiner beats without a first beat while no symbol fills, which
  the specification does not count and the model ignores
- a UL descriptor for an entry whose section has already been sent, which
  the specification calls occupied but the scheduler may have cleared
- the pacer bucket while the port stalls. The model follows the bucket only
  while every start is known to the cycle, and again after an idle gap long
  enough to fill it
- the exact cycle a context is freed by drain or a late drop. The model
  reports a descriptor or a fifth context that depends on it as undecided
- a UL descriptor decided in the cycle an overrun frees its context. The
  window of ``n`` must still be open when the combiner starts ``n + 2``,
  which needs ``RX_EARLY - RX_LATE`` above two symbol periods, and check 8
  then asks for long symbols
- egress sequence wrap (65,536 frames of one stream)

At the top level we also leave out counter saturation (2^32 events), which
the register unit tests cover.

The abandons around a refused prefetch are landed only in
``top_abandon_at_refusal``, on one changeover from one-layer 152-PRB to
one-layer 8-PRB symbols. It puts the abandon on the refused prefetch and one
cycle after it, not one cycle before it. Whether a prefetch started before an
abandon is seen at the ports only through ``DL_MISSING`` and the precoder
port, so ``top_abandon_before_instant`` gives each symbol a section without
data.

Unit benches
------------

The hardest units also have benches of their own. Each is built once and run
by ``make test``, from random initial state with assertions on, and prints
its PASS and FAIL lines and its total through one shared package
(``dv/common/mfh_unit_result_pkg.sv``). The benches
of the UL contexts, the scheduler, the egress, the PTP exchange and the
servo were written by the authors of those units from the specification, so
they are not independent of the design in the way the top-level model is.

Three unit tests cover cases that the top-level benches did not reach:

- ``ingress_empty_last_beat`` sends U-plane packets of 2, 6, 10 and 14 PRBs
  whose data fill whole beats and end on one more beat with ``tkeep`` 0,
  which are accepted, and wrong lengths and a header-only frame with an
  empty last beat, which are malformed. The random ingress tests end one in
  four of the packets whose data fill whole beats on an empty beat.
- ``servo_enable_mid_sample`` clears ``SERVO_EN`` at 16 points through the
  processing of a near ms found in ACQUIRE with ``STEP_EN`` set, and checks
  that the PHC does not step, the PI acts and FREE_RUN follows. It also
  clears and sets the bit again within one sample, after which the servo
  starts again from its rate.
- ``tx_scheduler_reset_mid_frame`` resets the scheduler model after 40 beats
  of a 141-beat frame with a Delay_Req raised in the next cycle, holds it for
  20,000 cycles and then sends a 3-beat frame. It then cuts 60 frames at
  random beats under backpressure, with short resets and Delay_Reqs around
  them. The cut frame must end with the closing beat, the Delay_Req must
  leave during the reset, and the next frame must pass as a frame of its own.

.. list-table::
   :header-rows: 1

   * - bench
     - target
     - tests
     - outcome
   * - corner-turn buffer, DL and UL, and the address properties
     - ``make test-ctb``
     - 22
     - pass
   * - timebase and registers, with the configuration check
     - ``make test-timebase``
     - 67
     - pass
   * - ingress with the section table
     - ``make test-ingress``
     - 18
     - pass
   * - play-out
     - ``make test-playout``
     - 15
     - pass
   * - UL contexts and combiner intake
     - ``make test-ul-ctx``
     - 57
     - pass
   * - UL scheduler and pacer
     - ``make test-ul-sched``
     - 42
     - pass
   * - egress framer
     - ``make test-egress``
     - 16
     - pass
   * - PTP exchange, with the report matching properties of its proof
     - ``make test-ts-proto``
     - 24
     - pass
   * - PTP servo
     - ``make test-ts-servo``
     - 19
     - pass
   * - PTP RX tap and TX merge, with the order check of the merge proof
     - ``make test-ts-rxtx``
     - 20
     - pass
   * - PHC, with the servo's step checks, and the core's registers
     - ``make test-ts-phc``
     - 20
     - pass

The register bench is built twice, at ``MAX_PRB_P = 275`` and at the 64 PRBs
of the layout build. The 64-PRB build runs the five tests whose sets fit its
carrier, with ``_prb64`` added to their names. The check model
(``dv/regs/check_model.svh``) follows the check-code table, with the PRBS
bound and ``CLEAR`` of the build and a cycle of 12,825 / 4,096 ns, in
integers. These tests aim at the configuration check:

- ``regs_check_codes`` puts each rule just outside and just inside its limit
  at 275 PRBs, codes 6, 8, 10, 11 and 13 at two settings each. Code 10 is
  also tried exactly at its limit (20,520 ns at ``PACER_RATE = 520``), which
  passes.
- ``regs_check_build`` (both builds) refuses PRBS one above ``MAX_PRB_P``,
  275 PRBs at 64 and 511, passes a whole carrier and one PRB less, and puts
  code 8 with the build's ``CLEAR`` and code 11 for one layer of a whole
  carrier 1 ns each side of their limits.
- ``regs_check_latency`` (both builds) holds the 204 cycles from the
  ``COMMIT`` access cycle to an active set, a waiting set and a refusal by
  code 14.
- ``regs_check_random`` compares 150 random sets near the limits with the
  model, and ``regs_reset_values`` reads the ``CARRIER`` reset of the build.

A check bounded by ``MAX_PRB`` of the package instead of ``MAX_PRB_P``, or
one that counts a cycle as 3.125 ns, fails ``regs_check_codes``,
``regs_check_build`` and four of the five 64-PRB tests.

The timebase bench puts steps and stops on every stage of an alignment, on a
schedule whose skip window holds three symbols:

- a stop from two cycles before the step cycle to the end of the step's hold
  (``timebase_stop_*``). The skipped symbols count in cycle ``A + 256`` at
  the outputs, that is as events of ``A + 255``, unless the stop came before
  the step was acted on
- a second step 20, 150, 256 and 257 cycles after the first, and a re-enable
  after a stop 100, 254 and 255 cycles after the step
  (``timebase_step_*_step_*``, ``timebase_reenable_*``). A new alignment that
  starts before the count drops it
- a step in the cycle the enable is seen and in the three running cycles after
  it (``timebase_enable_step_*``), and a stop or step at points of the
  enable's hold up to one cycle past its end (``timebase_stop_enable_*``,
  ``timebase_step_enable_*``). These also check the next window, the first
  symbol of the new alignment and the single ``APPLIED_SLOT`` report
- a step while a set waits, where the skipped symbols are counted against the
  set of their own slot (``timebase_step_with_pending*``)

Nine tests of the scheduler's bench run sections of two-beat packets as
fast as the egress takes them. Seven check that they follow each other
without a gap, ``sections_mtu_change`` allows the two cycles of a resize,
and ``sections_overtaken`` checks that the sections read ahead give way to
a symbol with earlier deadlines. The bench logs the cycle
of every start and drop, and each test also passes the bench's checks of
EDF order, the start rules and the pacer bucket.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - pass when
   * - ``sections_back_to_back_one_symbol``
     - 16 streams of four 1-PRB sections at MTU 9,000, ``PACER_RATE`` 625
       with a full bucket, deadlines in an order other than the streams'
     - 64 starts, every one 2 cycles after the last
   * - ``sections_back_to_back_two_symbols``
     - two symbols 50 ns apart with two 1-PRB sections per stream, so that
       the classes of the two symbols alternate in deadline order
     - 64 starts 2 cycles apart, alternating between the symbols class by
       class
   * - ``sections_back_to_back_symbol_change``
     - a second symbol with later deadlines turns complete after the first
       has started 20 of its 64 one-PRB sections
     - 128 starts 2 cycles apart
   * - ``sections_overtaken``
     - a second symbol with earlier deadlines turns complete after the first
       has started 20 of its 64 one-PRB sections
     - 128 starts, every one in EDF order once the second symbol has been
       eligible for ``UL_CHOICE_LAT`` cycles
   * - ``sections_overtaken_back_to_back``
     - as ``sections_overtaken``, with deadlines falling by stream, so that
       every class of the older symbol goes ahead of those taken from the
       newer one
     - 128 starts 2 cycles apart with no idle cycle while the egress is
       ready, the older symbol's 64 starts in one run
   * - ``sections_back_to_back_mtu_split``
     - MTU 66 (one PRB per packet) and sections of one to three PRBs
     - 127 starts 2 cycles apart
   * - ``sections_mtu_change``
     - 16 streams of four 2-PRB sections, one packet each, with the MTU
       lowered to 66 (one PRB per packet) after 20 starts
     - every section started in full, none late, and no two starts more
       than 4 cycles apart
   * - ``sections_back_to_back_with_drops``
     - four streams late from the start, and deadlines that rise by 20 ns a
       class while a class takes 25 ns, so that later classes turn late part
       way
     - every section started or dropped, some of both, and one of them every
       2 cycles
   * - ``sections_paced_symbols``
     - three symbols 550 ns apart of 16 streams by four 1-PRB sections at
       MTU 66 and ``PACER_RATE`` 625, the third in the first one's slot
     - 192 starts, the first symbol drained before the third turns complete,
       and no cycle in which the pacer and the egress allow a start passes
       without one

The egress and the pacer set the pace in these tests, with the descriptor
port free in every cycle.

Gate-level run
--------------

``make gls`` runs one top-level case on the synthesized netlist, started from
X, in Icarus Verilog. The netlist is the one that ``make synth-units`` writes
at ``MAX_PRB_P = 64`` (``1_2_yosys.v``, which the flow reads into
``1_synth.odb``, about 257,000 cells), so that synthesis must have been run
first. The cells are simulated with the ASAP7 RVT models and ``empty.v`` from
the platform in ``FLOW_HOME``, and the two RAM macros with our own models in
``dv/gls/fakeram_models.v``. The run is outside CI.

The RAM models follow the Liberty of ``fakeram7_2048x39`` and
``fakeram7_256x32``: single port, no write mask, read data updated at the
rising clock and held while ``ce_in`` is low. Their contents start as X. The
Liberty does not say what ``rd_out`` shows after a write, so the models drive
X there, and an unknown enable or address corrupts the words it could have
written.

The testbench (``dv/gls/mfh_gls_tb.sv``) is a plain directed bench, because
Icarus takes little of the class-based top-level bench. It has a time source,
an APB master, a MAC source and sink, a combiner and a precoder sink of its
own, and it works out every expected value from ``interface.rst``. The case
is ``gls_one_symbol``:

- Every input, flop and RAM word starts as X. ``rst_ni`` is asserted while
  the inputs are still X, the inputs go idle four cycles later, and reset is
  released after twelve cycles in all.
- Through APB we read ``ID``, set ``IRQ_ENABLE``, write 2 layers by 2 PRBs,
  ``PLAYOUT_ADVANCE = 1,000`` ns, ``RX_EARLY = 3,000`` ns and the two MAC
  addresses, and commit. ``CHECK_CODE``, the active ``CARRIER``,
  ``PLAYOUT_ADVANCE`` and ``RX_EARLY``, ``IRQ_STATUS.APPLIED`` and ``irq_o``
  are checked, and ``irq_o`` must drop when the bit is cleared.
- ``CTRL.ENABLE`` is written in cycle 1,000 at a block time near 1,000 s,
  placed so that the first scheduled window opens 150 ns after the
  11,000 ns hold-off.
- 50 ns into that window the MAC sends, back to back, DL C-plane descriptors
  for layer 0 over PRBs 0 and 1 and for layer 1 over PRB 1, their two
  U-plane packets, and a UL C-plane descriptor for layer 1 over PRB 1. The
  combiner then sends the symbol's 24 columns.

The bench checks:

- in every cycle from the release of ``rst_ni``, that no control output is
  X or Z: ``pre_valid_o``, ``pre_first_o``, ``pre_last_o``,
  ``pre_abort_o``, ``m_axis_tvalid_o``, ``m_axis_tlast_o``,
  ``m_axis_tuser_o``, ``s_axis_tready_o``, ``comb_ready_o``, ``pready_o``,
  ``pslverr_o`` and ``irq_o``
- the port values in the last cycle of reset, and ``s_axis_tready_o``,
  ``comb_ready_o`` and ``pready_o`` high from the first cycle after reset
- every cycle of the precoder port: the first beat on the cycle of the
  play-out instant, 24 beats with ``first``, ``last`` and the symbol number,
  layer 0 in lane 0 on every RE, layer 1 in lane 1 on REs 12 to 23 only, and
  zero everywhere else. Outside the symbol the port must be idle and zero
- the one UL frame on the transmit port: its two beats with the header
  (MAC addresses, EtherType, type 0x04, stream, symbol, section, PRBs,
  sequence 0), layer 1's REs 12 to 23 in their lanes, zero elsewhere,
  ``tkeep``, ``tlast`` and no ``tuser``. Its first beat may not come before
  8 cycles after ``S(n)`` is reached, and its last beat must leave by the
  deadline. No other beat may appear
- ``PSLVERR`` on every transfer, ``STATUS`` after the enable and at the end,
  and all 21 counters after both frames (``RX_FRAMES`` 5, ``RX_ACCEPT_U`` 2,
  ``RX_ACCEPT_C`` 3, ``DL_PLAYED`` 1, ``UL_PACKETS`` 1, ``UL_BYTES`` 80, the
  others 0)

A cycle watchdog at 9,000 cycles ends a hung run as a failure, and a run
that ends without its ``PASS`` or ``FAIL`` line fails. ``make gls`` fails
as well when the netlist, a RAM model or a cell model is missing, when the
netlist is older than a file in ``rtl/``, or when it does not build. ``make gls-rtl`` runs the same bench on the RTL in
Verilator. It is two-state, so it only serves to debug the bench, and the
unknown checks mean something only in the gate-level run.

.. list-table:: Gate-level results
   :header-rows: 1

   * - run
     - result
     - time
   * - ``make gls``, ``gls_one_symbol`` on the 64-PRB netlist of the
       release RTL (260,674 cells from ``make synth-units``)
     - pass, control outputs known from cycle 13, 5,926 cycles, 24 of 24
       precoder beats and 2 of 2 UL beats as expected
     - 961 s, 53 s of it to build, beside three layout runs
   * - ``make gls-rtl``, the same bench on the RTL
     - pass
     - under 2 min with the Verilator build

The run is short on purpose. It plays one symbol at 2 layers and 2 PRBs and
sends one UL packet, so it says little about larger carriers, backpressure,
time steps or resets under traffic, which the RTL tests cover. It is a
zero-delay run of the netlist before placement, without clock tree, hold
buffers or SDF timing, and Icarus ignores the timing checks of the cell
models.

Time-sync core
--------------

The top-level testbench in ``dv/ts`` drives ``mfh_ts_top`` through models of
a PTP master, the link, the MAC and an APB master, and checks every sample,
timestamp, path delay, offset, rate, state and counter against a bit-exact
transaction-level reference model written from ``ts_interface.rst`` alone.
``make test-ts`` builds the bench once with Verilator (``--assert -O2``) and
runs each test in its own process on its own fixed seed, from random initial
state, ``JOBS`` at a time. Each test prints ``PASS name`` or
``FAIL name reason``, a cycle watchdog ends a hung test as a failure, and the
runner ends with ``N passed, M failed``.

We count true time in 2^-32 ns from cycle 0 of the run, in 128-bit integers,
with the core's clock at exactly 3.125 ns. The master's time is
``start + tau + floor(tau x ppb / 10^9)`` of true time ``tau``, so it keeps
sub-picosecond precision at 1.7e9 s.

.. list-table:: Models
   :header-rows: 1

   * - model
     - behaviour
   * - master
     - Sends a Sync every N cycles with a random sub-cycle departure, one-step
       or two-step (Follow_Up 300 cycles later, the correction split between
       both), tagged or not. Its timestamps carry optional uniform noise. The
       wire timestamp is the time rounded down to a nanosecond, and the
       fraction goes into the correctionField (added for Sync, taken off for
       Delay_Resp). An optional residence time per frame is added to the
       delay and to the correction. It answers each Delay_Req with a
       Delay_Resp after 320 cycles.
   * - link
     - A fixed one-way delay in each direction, exact to 2^-32 ns.
   * - MAC receive
     - Latches ``time_bus_o`` in the cycle the start of frame reaches its
       reference point (line time plus the true RX latency) with the exact
       8-bit phase, and delivers the frame 20 cycles later on the tap with
       ``rx_ts_i`` on its first beat. It can drop frames after the latch,
       mark them bad on the last beat, and adds random frames of another
       protocol.
   * - MAC transmit
     - Drives ``m_axis_tready_i`` at random (80% by default). A Delay_Req
       reaches the reference point 12 cycles after it is taken, at a random
       sub-cycle phase, and its report follows 16 cycles later. It can lose a
       report or the frame on the link.
   * - egress source
     - Random frames of 1 to 1,536 bytes, one in twenty with the discard bit,
       with random idle cycles inside frames.

Checkers that run in every test:

- the PHC image: the bench keeps the PHC with its 32-bit fraction and
  compares ``time_bus_o`` with it in full every cycle. Without a step it is
  the last value plus ``INC_NOMINAL + rate_o``. A step must be one that
  software commanded for that cycle or one that the model predicted, with
  its exact value, and raises the epoch by one
- ``time_ns_o`` and ``time_step_o`` against the image four cycles back
- ``rate_o`` and ``lock_o`` against the model once 160 cycles have passed
  since the last event
- every ``t2`` and ``t3`` against the exact line time, from the image and
  ``rate_o`` at the latch
- the MAC port: egress beats unchanged and in order, each Delay_Req beat
  exactly as specified and only between frames, and a stalled beat held
- in the closed-loop tests, the k-th Delay_Req leaves no earlier than k
  ``DREQ_INTERVAL`` after the first Sync reached the tap and at most 400
  cycles later (the latency and one egress frame under backpressure, at most
  39 cycles were seen)
- after every sample (``run_syncs``), ``CMD.SAMPLE`` and a read of STATUS and
  every last-sample register against the model, in a stretch with no event
  in flight
- at the end of every test, all 25 counters against the model
- where a test says so, the time error ``T(t)`` minus the master's time at
  the start of cycle ``t`` in every cycle from the 128th Sync on

The random tests (``ts_random_mix_*``) also read counters and
``IRQ_STATUS`` while traffic runs, at random cycles about 45 cycles apart,
half the reads on the counter of the latest event, and clear counters and
``IRQ_STATUS`` bits at random. The model logs every
counter and interrupt event with the cycles in which the core may count it.
A read in access cycle ``r`` after a clear in access cycle ``w`` must lie
between the events that must have counted in ``w`` to ``r - 1`` and those
that may have. ``DELAY_REQ_TX`` (the cycle the MAC takes the Delay_Req),
``SERVO_STEP`` and ``STEP_DROPPED`` (one cycle after the PHC takes or drops
the step) and ``IRQ_STATUS.STEP`` (the step cycle) have exact windows. The
specification does not give the count cycle of the other counters, so the
bench assumes windows of its own, which are not rules of the core: the last
beat plus 0 to 8 cycles for the tap's checks, plus 1 to 12 for the exchange
and the Sync timeout, plus 1 to 240 for the servo (three samples of at most
64 cycles each behind the exchange), and up to 400 cycles before the
Delay_Req leaves for ``DELAY_RESP_TIMEOUT``. A read outside a window fails.
So the monitor checks counts in busy traffic, and the count cycles are
checked exactly only where the specification gives them, in
ts_step_count_cycle and ts_dreq_timer. We made sure the monitor can fail:
a copy of the bench whose model left half the RX_MALFORMED events out of
its log failed ts_random_mix_s31 at the first such read.

.. list-table:: Closed-loop and timestamp tests
   :header-rows: 1

   * - test
     - checks
   * - ts_timestamps
     - Software mode, Sync and Delay_Req every 2,048 cycles, rates 0,
       +13,421,773, -13,421,773 and +671,089, tagged and untagged. Before
       six Syncs in ten the MAC receives a frame of another protocol 150 to
       300 ns ahead, which it drops after its latch or marks bad about half
       the time. Every ``t2`` and ``t3`` within one phase step plus the
       interpolation error at the rate and two 2^-16 ns roundings of the
       exact line time
   * - ts_lock_p50_short_ahead
     - +50 ppm, 0.5 us each way, one-step, PHC 2 us ahead, noise 0.25 ns.
       LOCKED within 64 Syncs, time error under 1 ns from the 128th Sync
   * - ts_lock_m50_short_behind
     - -50 ppm, 0.5 us, two-step, tagged, PHC 2 us behind, as above
   * - ts_lock_p50_long_behind
     - +50 ppm, 50 us each way, two-step, residence up to 100 ns, PHC 3 us
       behind, Delay_Req every 33,000 cycles (just over the round trip), as
       above
   * - ts_lock_m50_long_ahead
     - -50 ppm, 50 us, one-step, tagged, PHC 3 us ahead, as above
   * - ts_lock_m50_long_ahead_seed13
     - The same case on seed 13, on which the time error once reached 1.12 ns
       while an sm was paired with the latest ms at its Delay_Resp
   * - ts_lock_asym_ahead
     - 0 ppm, 12 us master to slave and 8 us back with ASYMMETRY 2 us, slave
       rate +30 ppm before the servo starts, PHC 1.5 us ahead, as above
   * - ts_lock_asym_behind
     - The same link, slave rate -30 ppm, two-step, PHC 1.5 us behind
   * - ts_power_up_far
     - PHC at 0 after reset, master at 1.7e9 s and -50 ppm, 2 us link, no
       SET. The far start step, then LOCKED and the time error as above
   * - ts_first_step_pd
     - 3 us link, PHC 4 us behind. From the second Sync on each Delay_Req
       leaves 1,000 cycles after a Sync and its Delay_Resp returns before the
       next one, so the sm after the first step has only the ms from before
       the step to pair with. That sm must count ``PD_UNPAIRED``, and every
       path delay after the step must lie within 1 ns of the link's
   * - ts_adjust_locked
     - The same link at +20 ppm. ADJUST of +4 us, -4 us and +250 us under a
       locked servo, each 150 cycles after a Sync and before its Delay_Req.
       Each must leave an unpaired sm, every path delay after it within 1 ns
       of the link's, and LOCKED again
   * - ts_holdover
     - Syncs stop for 5 N cycles. HOLDOVER with ``rate_o`` equal to the
       integral and ``lock_o`` low, one Sync timeout, LOCKED again after the
       Syncs return
   * - ts_software_mode
     - Servo off. Software reads each offset and writes RATE with its own PI
       loop for 80 Syncs and holds the offset under 1 ns. RATE refused while
       SERVO_EN is set, clamped to the limit in software mode, and the
       servo's step and LOCKED after it is enabled again
   * - ts_random_mix_s31 to ts_random_mix_s34, ts_random_mix_long_s35
     - Closed loop on the test's seed, 150 Syncs (400 in the long one):
       frequency within plus or minus 50 ppm, link 0.5 to 4 us, PHC 0.5 to
       4 us either side, one-step or two-step, residence time or none, and a
       second boundary of the master 0.1 to 1.8 ms into the run with
       ``pps_o`` checked against the time bus in every cycle. Each Sync and Delay_Resp tagged or
       not at random, ``rx_tvalid_i`` low in 5 to 25% of the cycles inside
       RX frames, ``CTRL.VLAN_EN``, VLAN_TCI, the MAC addresses and TIME_LEAD
       changed at random after Delay_Reqs, and about one error frame per 1,400 cycles,
       tagged or not: malformed
       (version, length, nanoseconds), bad, foreign (domain, port,
       requester), Sync without a timestamp, unmatched Delay_Resp and
       Follow_Up, and another message type. MAC ready 50% with stalls of up
       to 120 cycles, egress load 20%. Every checker on, the counter and
       ``IRQ_STATUS`` monitor, LOCKED at the end and the time error under
       1 ns from the 128th Sync
   * - ts_gain_change_locked
     - Locked at +30 ppm, tagged. Gains written in another form of the same
       value and then halved, RATE_LIMIT lowered to half the rate (``rate_o``
       unchanged until the next PI update, RATE_CLAMP after it),
       INC_NOMINAL 10 ppm fast, PD_FILTER_SHIFT 0 and 8, UNLOCK_THRESH 1,
       LOCK_THRESH 0, LOCK_COUNT 0, ASYMMETRY 100 ns, and ASYMMETRY -500 ns
       and back with STEP_THRESH 300 ns, which the servo steps. Each change
       in a quiet stretch, every sample read back, LOCKED again after each

Every closed-loop test uses the recommended settings for N = 4,096 cycles
(``KP`` 2,147,483,648 and ``KI`` 536,870,912 with shifts of 28,
``PD_FILTER_SHIFT`` 4, ``SYNC_TIMEOUT`` 12,288), master timestamp noise of
plus or minus 0.25 ns, the MAC's ``tready`` at 80% and egress traffic with
random gaps. The 0 ppm master is run on the asymmetric link only, where the
slave's own rate before the servo starts gives both signs of frequency
error. A symmetric link at 0 ppm is not run.

.. list-table:: Results of ``make test-ts`` for the tests of ``dv/ts/tests.txt``
   :header-rows: 1

   * - test
     - LOCKED after the first Sync
     - max time error from the 128th Sync
     - timestamp error (exact minus stamp)
     - run time
   * - ts_timestamps
     - software mode
     -
     - -2.4 to +13.9 ps, 161 RX and 160 TX
     - 10 s
   * - ts_lock_p50_short_ahead
     - 49,183 cycles (12 Sync intervals)
     - 0.263 ns
     - 0.1 to 12.4 ps
     - 19 s
   * - ts_lock_m50_short_behind
     - 41,295 cycles (10 Sync intervals)
     - 0.187 ns
     - 0.0 to 12.1 ps
     - 21 s
   * - ts_lock_p50_long_behind
     - 98,622 cycles (24 Sync intervals)
     - 0.382 ns
     - 0.3 to 12.1 ps
     - 15 s
   * - ts_lock_m50_long_ahead
     - 106,528 cycles (26 Sync intervals)
     - 0.134 ns
     - 0.0 to 12.1 ps
     - 21 s
   * - ts_lock_m50_long_ahead_seed13
     - 98,333 cycles (24 Sync intervals)
     - 0.252 ns
     - 0.3 to 12.0 ps
     - 14 s
   * - ts_lock_asym_ahead
     - 49,182 cycles (12 Sync intervals)
     - 0.200 ns
     - 0.1 to 12.2 ps
     - 20 s
   * - ts_lock_asym_behind
     - 49,484 cycles (12 Sync intervals)
     - 0.285 ns
     - 0.1 to 12.2 ps
     - 18 s
   * - ts_power_up_far
     - 49,184 cycles (12 Sync intervals)
     - 0.219 ns
     - -0.1 to 12.1 ps
     - 16 s
   * - ts_first_step_pd
     - 39 path delays after the step checked
     -
     - 0.5 to 12.2 ps
     - 4 s
   * - ts_adjust_locked
     - 32 path delays after each of 3 ADJUSTs checked
     -
     - 0.0 to 12.3 ps
     - 21 s
   * - ts_holdover
     -
     -
     - 0.1 to 12.3 ps
     - 9 s
   * - ts_software_mode
     -
     -
     - -0.5 to 12.2 ps
     - 10 s
   * - ts_random_mix_s31 (-43.5 ppm, 2.26 us, one-step)
     - LOCKED in cycle 41,864 of the run
     - 0.259 ns
     - -0.1 to 12.1 ps, 149 RX and 148 TX
     - 21 s
   * - ts_random_mix_s32 (+20.5 ppm, 3.37 us, two-step)
     - LOCKED in cycle 42,515
     - 0.189 ns
     - 0.1 to 12.2 ps
     - 22 s
   * - ts_random_mix_s33 (+25.2 ppm, 0.68 us, one-step)
     - LOCKED in cycle 41,367
     - 0.195 ns
     - 0.1 to 12.1 ps
     - 25 s
   * - ts_random_mix_s34 (+28.1 ppm, 2.5 us, one-step)
     - LOCKED in cycle 41,955
     - 0.220 ns
     - 0.1 to 12.2 ps
     - 22 s
   * - ts_random_mix_long_s35 (+21.7 ppm, 0.51 us, two-step, 400 Syncs)
     - LOCKED in cycle 41,603
     - 0.275 ns over 1,114,729 cycles
     - 0.0 to 12.2 ps
     - 64 s
   * - ts_gain_change_locked
     - LOCKED again after each change
     -
     - 0.0 to 13.2 ps
     - 30 s

``make test-ts`` at c6e03f7 ran all 64 tests of ``dv/ts/tests.txt`` and
``dv/ts/tests_err.txt``: 64 passed, 0 failed.

We also ran the two 50 us cases on seeds 5, 11, 12 and 13, with the bench of
``make test-ts`` and ``+verilator+seed``. The maximum time error was 0.40,
0.41, 0.28 and 0.27 ns at +50 ppm and 0.13, 0.22, 0.30 and 0.25 ns at
-50 ppm.

The targets are LOCKED within 64 Syncs of the first, a time error under 1 ns
in every cycle from the 128th Sync on, and a timestamp error within one phase
step (12.2 ps) plus the interpolation error (up to 3.1 ps at the rate clamp)
and two 2^-16 ns roundings (the bus fraction and ``I(p)``). Run times are
wall-clock seconds of one test on a shared machine, two tests at a time.

Error, merge, register and reset tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests run on the same bench from ``dv/ts/tests_err.txt``. Most of them
send hand-made frames on the tap at chosen cycles, with the master silent, so
that each counter moves only by the stimulus of the test. Each test reads the
counters it expects to move and compares them with its own count, and the
bench then compares all 25 with the model as in every test.

Where the ports do not fix the cycle in which two requests meet inside the
core, we sweep their distance one cycle at a time. The test checks that every
outcome is one of the two the specification allows and that the outcome
changes exactly once along the sweep. Such a sweep does not show on which
side of the meeting cycle the change falls. The Sync timeout is the exception,
since both of its events come through the same path and the change must fall
between distances 0 and 1. The tests ts_exact_report_resp, ts_exact_resp_dreq
and ts_pair_gap fix the cycle where the specification gives the latencies of
both requests.

.. list-table:: Error and counter tests
   :header-rows: 1

   * - test
     - checks
   * - ts_rx_no_ts
     - A Sync without a timestamp counts RX_NO_TS and forms nothing, a two-step
       one leaves no Follow_Up awaited, Follow_Up and Delay_Resp need none,
       and a foreign Sync without one counts RX_FOREIGN
   * - ts_rx_bad
     - Frames marked bad count RX_BAD ahead of malformed and foreign, other
       message types and other protocols count nothing, and twelve master
       Syncs each after a frame the MAC drops after its latch (and some after
       one marked bad) keep ``t2`` on the exact line time
   * - ts_rx_malformed
     - Version 1 and 3, wrong messageLength for each type, short frames with
       and without a tag, nanoseconds of 10^9 and more, each counted once in
       RX_MALFORMED ahead of foreign and missing timestamp. A frame of exactly
       ``h + 44`` bytes, 999,999,999 ns, a tag and a minor version are taken
   * - ts_rx_foreign
     - Domain, parent clockIdentity and portNumber, and requestingPortIdentity
       mismatches count RX_FOREIGN. An awaited Follow_Up and an outstanding
       Delay_Req stay open through a foreign one and end on the right one
   * - ts_sync_replaced
     - A two-step Sync replaced by another (SYNC_DISCARDED), the sum of both
       corrections in the ms, a Follow_Up with none awaited, one with another
       sequenceId ending the wait and discarding the held Sync, and a one-step
       Sync replacing an awaited one
   * - ts_delay_resp_errors
     - A duplicate Delay_Resp, one with another sequenceId while one is
       outstanding, a Delay_Req lost on the link (DELAY_RESP_TIMEOUT, then
       its late answer unmatched and its report stale), a lost report
       (TX_REPORT_MISSING), a report after its Delay_Resp, a second report,
       and a Delay_Req the MAC loses
   * - ts_discard_before_dreq
     - Six Delay_Reqs each right after a discarded egress frame: only the
       Delay_Req is reported, every ``t3`` is on the exact line time and every
       exchange forms an sm
   * - ts_epoch_discard
     - ADJUST while a Follow_Up is awaited and while a Delay_Req with its
       ``t3`` is outstanding, and a Sync latched before a SET and delivered
       after it, each counted once in EPOCH_DISCARD. MS_VALID clears at the
       step
   * - ts_sync_timeout
     - Syncs stop under a locked servo: no SYNC_TIMEOUT before SYNC_TIMEOUT
       cycles, one after, HOLDOVER with ``rate_o`` at the integral, one per
       silence, back through ACQUIRE when Syncs return, none with
       SYNC_TIMEOUT 0
   * - ts_pd_outliers
     - Software mode, a 2 us step of the link: PD_OUTLIER per rejected
       sample and a restart after PD_RESTART (3) in a row, then no restart
       with PD_RESTART 0
   * - ts_offset_rate_clamp
     - Locked servo with STEP_EN clear and a 3 us jump of the master:
       OFFSET_CLAMP and RATE_CLAMP, no step, ``rate_o`` at the clamp, then
       within a lowered RATE_LIMIT
   * - ts_sample_overrun
     - Five Syncs on five cycles: two samples dropped in SAMPLE_OVERRUN
   * - ts_sample_freeze
     - The last-sample registers keep their copy through four samples until
       the next SAMPLE
   * - ts_sample_limits
     - Software mode, hand-made Syncs with a known ``t2`` and Delay_Resps for
       a known ``t3``, whose corrections put an ms at 2^47 - 1, 2^47, -2^47
       and -2^47 - 1, seconds differences of plus and minus one and two, and
       sm samples at the same limits. Far samples read 0 with their flag.
       Path delays from two samples at 2^47 - 1, at -2^47 and one of each,
       and offsets saturated at both ends
   * - ts_pd_restart_run
     - Software mode, the link back to the master 400 ns longer so that every
       sm is rejected (PD_OUTLIER 100 ns). PD_RESTART lowered from 50 to 5
       under a run of 10 restarts the filter at the next rejection. With
       PD_RESTART 0 the run saturates at 255 over 300 rejections, and
       PD_RESTART 255 then restarts at the next one
   * - ts_epoch_discard_pair
     - Three one-step Syncs on consecutive cycles and a held two-step Sync,
       an ADJUST while the samples wait in the servo, and the Follow_Up swept
       over 153 distances across the cycles in which the servo drops them:
       EPOCH_DISCARD is the count without the Follow_Up plus one at every
       distance, also where the exchange and the servo count in one cycle

.. list-table:: Steps, PPS and snapshots
   :header-rows: 1

   * - test
     - checks
   * - ts_step_dropped
     - Runs from reset with frames at fixed cycles find the cycle of the
       servo's step. An ADJUST in that cycle: STEP_DROPPED, no SERVO_STEP,
       the PHC at the ADJUST's value and the servo in ACQUIRE. An ADJUST one
       cycle after: both steps taken. One cycle before: both taken, or the
       stepping sample dropped for its epoch (EPOCH_DISCARD), since the ports
       do not show whether the servo finishes it before or after the step
   * - ts_pps_rollover
     - ``pps_o`` against the time bus in every cycle: a pulse per second
       reached by counting, none from a step taken in the cycle whose count
       would roll over, a step inside a pulse, a new second inside a pulse
       restarting it, PPS_WIDTH 0. SNAPSHOT with SET holds the time before
       the step
   * - ts_snapshot_atomic
     - The snapshot registers read across a rollover give ``T(w + 1)`` and its
       epoch at a nonzero rate, and hold until the next SNAPSHOT
   * - ts_sample_cmd_cycle
     - Software mode, runs from reset with two Syncs on the same cycles.
       ``irq_o`` with only NEW_SAMPLE enabled rises in the cycle after the
       second sample finishes. SAMPLE acting two cycles and one cycle before
       that finish copies the first sample's ``t2``, in the finish cycle and
       after it the second's
   * - ts_step_count_cycle
     - Runs from reset with frames on fixed cycles, the servo's step taken in
       cycle ``t``: SERVO_STEP reads 0 in ``t + 1`` and 1 in ``t + 2`` and
       ``t + 3``, a clear in ``t`` or ``t + 1`` keeps it and one in ``t + 2``
       clears it, STATUS in ``t + 5`` (ACQUIRE, new epoch, PD_VALID, no
       MS_VALID), an ``IRQ_STATUS.STEP`` clear in ``t + 1`` keeps the bit and
       one in ``t + 2`` clears it, SNAPSHOT taken in ``t`` holds the time
       before the step and in ``t + 1`` the stepped time and epoch. With an
       ADJUST taken in ``t``, STEP_DROPPED likewise in ``t + 1`` to ``t + 3``
       and cleared in ``t + 1`` and ``t + 2``
   * - ts_stamp_limits
     - INC_NOMINAL 255.99 ns, RX_LATENCY and TX_LATENCY 0xFFFFFFFF and phase
       255 on latched stamps chosen so that ``t2`` borrows a second and
       ``t3`` carries one, each read back. Two-step Syncs whose corrections
       are both 2^63 - 1 or both -2^63 are far, because the sum is exact,
       and -2^63 with 2^63 - 1 is near
   * - ts_far_start_limits
     - Servo enabled in FREE_RUN, Syncs whose ``t1`` is 2, -2, 1,000,
       -1,000, 2^47 and -(2^47 - 3) seconds from ``t2``: each far ms steps
       the PHC by minus its seconds and nanoseconds difference, checked on
       the time bus, and leaves the servo in FREE_RUN
   * - ts_adjust_limits
     - INC_NOMINAL 255.99 ns and the rate at -13,421,773. ADJUSTs taken on
       chosen PHC times: nanoseconds and fraction all at their largest (two
       carries into the seconds), one fraction unit back, one second back
       from 0, the largest positive and negative seconds (seconds modulo
       2^48), and counting over the seconds wrap with a PPS pulse. The time
       bus every cycle and SNAPSHOT taken with each ADJUST

.. list-table:: Transmit merge
   :header-rows: 1

   * - test
     - checks
   * - ts_merge_backpressure
     - 70,000 cycles of frames up to 9,000 bytes with the discard bit, gaps
       and 55% MAC ready, Delay_Reqs every 1,000 cycles: every beat unchanged
       and in order, Delay_Reqs only after a last beat, DELAY_REQ_TX equal to
       the Delay_Reqs seen
   * - ts_merge_dreq_jumbo
     - A Delay_Req due in the middle of a 9,000-byte frame leaves right after
       its 141st beat and ahead of a second one offered back to back, at full
       and at 60% ready
   * - ts_merge_dreq_first
     - One-beat and then two-beat frames offered back to back: each Delay_Req
       goes ahead of the first beat offered with it and holds
       ``s_axis_tready_o`` low for exactly one cycle
   * - ts_dreq_replaced
     - DREQ_INTERVAL 100, below the longest frame, which the specification
       does not allow, to see the replacement it describes: during each of
       four frames of 300 beats Delay_Reqs fall due and replace the one
       waiting, so one follows each frame and the replaced numbers are
       missing on the wire. DELAY_REQ_TX equals the Delay_Reqs on the wire
       and DELAY_RESP_TIMEOUT the number of the last one
   * - ts_dreq_timer
     - Idle port, MAC always ready: Delay_Reqs exactly DREQ_INTERVAL apart
       from a fixed latency after the Sync that starts the timer, later
       Syncs not moving it. DELAY_REQ_TX read in the cycle the MAC takes a
       Delay_Req shows the count before it and one cycle later the count
       with it, and a clear in that cycle keeps it. None with DREQ_EN cleared and none after it is
       set again until the next Sync, which restarts the timer with the same
       latency. DREQ_INTERVAL 1,500, then 0 (none). The MAC stalled across a
       due Delay_Req and the next: the offered beat held, both leave, one
       DELAY_RESP_TIMEOUT

.. list-table:: Registers, interrupts and reset
   :header-rows: 1

   * - test
     - checks
   * - ts_regs
     - Reset value of every register and counter, every writable field with
       all ones and a pattern, PSLVERR with no effect for read-only and
       unmapped addresses, RATE with the servo enabled and refused commands,
       RATE clamped in software mode, counters kept by a read and cleared by
       a write, ``pstrb_i`` ignored
   * - ts_irq
     - Each IRQ_STATUS bit from its event, ERROR only from error counters,
       write-one-to-clear with a write of 0 clearing nothing, and ``irq_o``
       as the enabled OR from the cycle after each write
   * - ts_sw_mode_rate
     - RATE clamped to the smaller of RATE_LIMIT and 13,421,773, a far ms in
       software mode only counted, and a step from the first offset after
       SERVO_EN is set
   * - ts_reset_traffic
     - Reset with an egress frame on the MAC port, an RX frame half received
       and exchanges open. Every output in reset and in the cycle the
       synchronizer still holds it, a write in the first cycle after reset,
       the time bus at time zero with the step bit, ``time_ns_o`` 0 for four
       cycles, then 31 with ``time_step_o`` and 34. The rest of the egress
       frame leaves as a frame of its own and traffic goes on after
       programming
   * - ts_reset_phases
     - Reset of the core with a Follow_Up awaited, a Delay_Req offered to a
       stalled MAC, a Delay_Req outstanding before and after its report, and
       a Sync whose sample steps the PHC 1 to 41 cycles before the reset.
       Outputs in reset, STATUS 0, no step after the reset, no Delay_Req
       before a new Sync, the Follow_Up, report and Delay_Resp that come after
       counted as unmatched or stale, every counter read, the first
       Delay_Req after reset with sequenceId 0, and sm samples again after
       the last reset

.. list-table:: Same-cycle sweeps
   :header-rows: 1

   * - test
     - checks
   * - ts_same_cycle_report_resp
     - A report 4 cycles before to 4 after its Delay_Resp: an sm, or
       TX_REPORT_MISSING with a stale report
   * - ts_same_cycle_resp_dreq
     - A Delay_Resp 12 cycles before to 2 after the next Delay_Req leaves: an
       sm, or a timeout with the Delay_Resp unmatched
   * - ts_same_cycle_sync_timeout
     - A second Sync SYNC_TIMEOUT - 3 to SYNC_TIMEOUT + 3 cycles after the
       first: no timeout up to the cycle it would fire, one after it
   * - ts_same_cycle_clear
     - A counter clear and an IRQ_STATUS clear 0 to 12 cycles after the beat
       of a bad frame: the event kept or cleared
   * - ts_same_cycle_servo_en
     - SERVO_EN cleared 0 to 40 cycles after a Sync whose offset steps: the
       step made or not
   * - ts_same_cycle_queue_step
     - Three Syncs on three cycles and an ADJUST 0 to 40 cycles after the
       first: MS_VALID clear after the step, each sample finished or counted
       once in EPOCH_DISCARD, all three with the first beat, none once they
       have finished, and never more for a later ADJUST
   * - ts_same_cycle_servo_en_acquire
     - The servo in ACQUIRE after its first step, a Sync with an offset of
       a few ns and a CTRL write that keeps STEP_EN and clears SERVO_EN 0
       to 96 cycles after its beat, one run per cycle: no step, FREE_RUN
       and ``lock_o`` low after it, and the rate either as it was or the
       sample's PI rate from the model, one change along the sweep, the PI
       rate at the far end, and the sample read back
   * - ts_same_cycle_servo_en_locked
     - The same sweep with the servo in LOCKED (``LOCK_COUNT`` 1,
       ``LOCK_THRESH`` 10 ns, ``UNLOCK_THRESH`` 20 ns)
   * - ts_same_cycle_step_en
     - The servo in ACQUIRE, a Sync with an offset of about 5 us and
       STEP_EN cleared 0 to 40 cycles after its beat: either the step
       (SERVO_STEP, rate 0, a new epoch) or the clamped offset (OFFSET_CLAMP,
       a PI rate, the same epoch), never a mix, no STEP_DROPPED, one change
       along the sweep
   * - ts_same_cycle_timeout_sample
     - The servo in HOLDOVER, then a Sync with SYNC_TIMEOUT 1 to 64: the
       timeout first (HOLDOVER kept, the sample to ACQUIRE with its PI rate)
       or the sample first (ACQUIRE, then HOLDOVER with the rate at the
       integral), no third outcome, one change along the sweep
   * - ts_exact_report_resp
     - The sweep of ts_same_cycle_report_resp, with the outcome fixed at each
       distance: an sm while the report is on the port no later than the
       Delay_Resp's last beat, TX_REPORT_MISSING and a stale report after it
   * - ts_exact_resp_dreq
     - A Delay_Resp whose last beat is -2 to 6 cycles from DREQ_INTERVAL
       x (m + 2) cycles after the beat of the Sync that started the timer,
       so that the exchange takes it -2 to 6 cycles from the due cycle of
       Delay_Req m + 1: an sm up to and in that cycle, a timeout and an
       unmatched Delay_Resp from the next cycle on
   * - ts_pair_gap
     - Software mode, so PD reads (pair + sm) >>> 1. A Sync with an ms of
       1 us long before the report of a Delay_Req and one with an ms of
       3 us whose beat is 2 to 10 cycles before that report: the second is
       the pair from 6 cycles on, the first below

Integration with the scheduler
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make test-ts-int`` builds ``dv/ts_int``, where ``mfh_ts_top`` drives
``time_ns_i`` and ``time_step_i`` of a full-size ``mfh_top`` and takes its
uplink port as the egress stream. The PTP side uses the master, link and MAC
models and the reference model of ``dv/ts``, and the scheduler side the
configuration, frame, traffic and reference model packages of ``dv/tb``. The
scheduler's model reads the time the core drove in each cycle, so it
predicts every instant, abandon and alignment from the core's real time.

The two blocks have separate resets. The scheduler's ``rst_ni`` also drives
the core's ``s_axis_rst_ni``, and the core's ``rst_ni`` follows it except
in the tests that reset the scheduler alone. There the scheduler's model
restarts as in its own bench, and the core's model leaves the egress
stream to a checker of the merge in the integration bench:

- every beat the core takes from the scheduler reaches the MAC in order and
  unchanged, Delay_Reqs aside
- a frame open at the core's input when the scheduler's reset falls ends at
  the MAC with one beat that has ``tlast`` and the discard bit (a held beat
  turned into the last one, or one extra beat), and its other held beats
  are dropped
- from 4 cycles after the reset falls (the bench's bound on the
  synchronizer of ``s_axis_rst_ni``), the first beat newly offered for
  that frame is the close, and ``s_axis_tready_o`` is low until the reset
  rises
- the scheduler's transmit port keeps the rules of its own bench, and the
  core's MAC port holds a stalled beat unchanged

Checks in every cycle:

- every first downlink beat leaves in the first cycle whose block time, the
  core's ``time_ns_o`` six cycles earlier, is at or past its play-out
  instant (also as an assertion)
- the block time equals ``floor(T(t))`` of the time bus in ns, except for
  ten cycles after a step and, by one ns, where the bus's fraction lies
  within ten times the largest ``|rate_o|`` of those cycles of a whole ns
- every precoder beat and every scheduler counter against the scheduler's
  model, and the core's time bus, time outputs and counters against the
  core's model

.. list-table:: Integration tests
   :header-rows: 1

   * - test
     - checks
   * - ts_int_adjust_and_servo_step
     - Master 1,000 s ahead at +20 ppm, 1.5 us link. The core locks from the
       far start, the schedule runs 16 symbols on its time, an ADJUST of
       +20 us while a symbol holds a DL slot abandons it, the servo's step
       back at the next Sync abandons the symbol of the new schedule, and
       14 symbols from the first one the scheduler takes after it play on
       their instants
   * - ts_int_sched_reset_midframe
     - The core in software mode with Delay_Reqs every 4,096 cycles, the
       scheduler with one stream of 200 PRBs at an MTU of 9,000. A frame of
       187 PRBs (141 beats) has 40 beats taken when the scheduler alone is
       reset for 16 cycles, in the cycle before a Delay_Req falls due. The
       cut frame ends at the MAC with its close within 7 cycles, at least 4
       Delay_Reqs leave on their timer in the next 20,000 cycles, each with
       its report and Delay_Resp, and the scheduler's next frame (3 PRBs, 3
       beats, sent after those 20,000 cycles) reaches the MAC as a frame of
       its own with its own header and sequence 0
   * - ts_int_sched_reset_idle
     - The scheduler alone reset with no frame open, a combiner beat and a
       MAC frame in the first cycle after its reset, an APB access whose
       setup is in that cycle, and every scheduler counter read. No beat
       reaches the MAC for the reset, ``s_axis_tready_o`` is low in the
       reset and high again within 12 cycles of its end, and the next frame
       is whole and of its own
   * - ts_int_sched_reset_stalled
     - The long frame with 40 beats taken, the core's MAC holding
       ``tready`` low from then on, the scheduler's reset 8 cycles later
       and ``tready`` high again 100 cycles after it. The beat on the MAC
       port stays until taken, the close follows within 4 cycles of the
       MAC taking beats again, and the next frame is whole and of its own

Gate-level run of the core
~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gls-ts`` runs one case, ``gls_ts_one_exchange``, on the netlist that
``make synth-ts`` writes (``build/syn_ts/results/asap7/mfh_ts_top/base/1_2_yosys.v``,
72,476 cells) in Icarus Verilog, started from X, with the ASAP7 RVT cell
models of ``make gls``. The core has no macros. ``make gls-ts-rtl`` runs the
same testbench (``dv/gls/mfh_gls_ts_tb.sv``) on the RTL in Verilator, where it
is two-state, so its unknown checks mean something only in the gate-level
run. Both are outside CI. ``make gls-ts`` fails when the netlist or a cell
model is missing, when the netlist is older than a file in ``rtl/``, when it
does not build, at the cycle watchdog (3,000 cycles) and when the run ends
without its ``PASS`` line.

The testbench is a plain directed one, like the scheduler's, with its own
APB master, RX tap source, egress source, MAC transmit sink and report, and a
model of the PHC. It works out every expected value from
``ts_interface.rst``. The case:

- Every flop and input starts as X. ``rst_ni`` is asserted at 1 ns while the
  inputs are still X, the inputs go idle four cycles later, and reset is
  released after twelve cycles.
- Through APB we read ``ID`` and write the parent and own port identities,
  the source MAC address, ``RX_LATENCY`` (123.456 ns), ``TX_LATENCY``
  (45.5 ns), ``ASYMMETRY`` (-1.25 ns), ``DREQ_INTERVAL`` (200),
  ``IRQ_ENABLE`` and ``PPS_WIDTH`` (4). One two-beat egress frame with its
  discard bit set then passes the merge.
- SET takes the PHC to 1,000 s and 999,999,700 ns, so it crosses a second 96
  cycles later, and ``CTRL`` gets ``SERVO_EN`` and ``DREQ_EN``.
- A two-step Sync and its Follow_Up (``t1`` 5 us before ``t2``, corrections
  1.5 and 0.125 ns), the Delay_Req, a report whose time bus the MAC
  latched 3 cycles after it took the Delay_Req and which it returns 3
  cycles later, and a Delay_Resp with ``t4`` 4 us after ``t3``. ``DREQ_EN`` is
  then cleared, so no second Delay_Req falls due.
- A one-step Sync with ``t1`` 4.7 us before ``t2``. Its offset is the
  servo's first, which steps the PHC by minus the offset and takes the servo
  to ACQUIRE.
- SNAPSHOT and SAMPLE commands, then the registers below.

The bench checks:

- in every cycle from the fifth cycle of reset, that no control output is X
  or Z, naming each one that is: ``s_axis_tready_o``, ``m_axis_tvalid_o``,
  ``m_axis_tlast_o``, ``m_axis_tuser_o``, the step bit and epoch of
  ``time_bus_o``, ``time_step_o``, ``pps_o``, ``lock_o``, ``irq_o``,
  ``pready_o`` and ``pslverr_o``
- the port values in the last cycle of reset
- in every cycle after reset, ``time_bus_o`` against the PHC model, which
  counts 3.125 ns from time zero in the first cycle after reset, takes the
  SET in the cycle the specification gives and the servo's step where the
  step bit shows it, within 100 cycles of the Sync's last beat. Also
  ``time_ns_o`` and ``time_step_o`` four cycles behind with the 31.25 ns
  lead, ``pps_o`` from the model's seconds, and ``rate_o`` and ``lock_o``
  at 0
- the egress frame's two beats unchanged with ``tuser`` carrying only the
  discard bit, then exactly one Delay_Req beat with every byte, ``tkeep``,
  ``tlast`` and ``tuser`` (timestamp request, tag 0), within 8 cycles of
  its due cycle
- ``SNAP_*``, ``T1`` to ``T4``, ``MS``, ``SM``, ``PD``, ``OFFSET``,
  ``SAMPLE_RATE``, ``SAMPLE_FLAGS``, ``STATUS`` (ACQUIRE, epoch 2,
  ``PD_VALID``), ``IRQ_STATUS`` and ``irq_o`` before and after the clear,
  and all 25 counters (``SYNC_RX`` 2, ``FOLLOW_UP_RX``, ``DELAY_REQ_TX``,
  ``DELAY_RESP_RX`` and ``SERVO_STEP`` 1, the others 0)
- one second rollover with one PPS pulse, and two steps in all

To see that the bench can fail, we ran ``make gls-ts-rtl`` once on each of
two copies of the RTL with a planted fault: the PPS counter counting down by
two, and the TX latency subtracted instead of added. The first failed on
``pps_o``, the second on the time bus after the servo's step.

.. list-table:: Gate-level results of the core
   :header-rows: 1

   * - run
     - result
     - time
   * - ``make gls-ts``, ``gls_ts_one_exchange`` on the netlist of
       ``make synth-ts`` (72,476 cells)
     - pass, 536 cycles, every control output known from cycle 4 (reset
       released in cycle 13), servo step 30 cycles after the Sync's last
       beat
     - 56 s, 14 s of it to build, beside two layout runs
   * - ``make gls-ts-rtl``, the same bench on the RTL
     - pass, 536 cycles
     - about 1 min with the Verilator build

The first run on the netlist failed. ``m_axis_tlast_o`` and
``m_axis_tuser_o`` were unknown from cycle 4, in reset, to cycle 45, the
cycle before the first transmit beat, and every other check passed (42
errors, all of them those cycles). The merge's registers for ``tkeep``,
``tlast`` and ``tuser`` (``out_keep_q``, ``out_last_q``, ``out_user_q`` and
their skid copies in ``mfh_ts_tx``) had no reset, so they held X until the
first beat was loaded. They are now reset, as in the scheduler's egress,
and the data registers are not.

The run is short on purpose. It has no VLAN tag, no backpressure, no rate
change (the PI loop never runs, because the one offset steps the PHC), no
error frames and no reset under traffic, which the RTL tests cover. It is a
zero-delay run of the netlist before placement, without clock tree, hold
buffers or SDF timing.
