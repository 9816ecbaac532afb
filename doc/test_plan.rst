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
       A step starts a new timeline forward or back with ``time_step_i`` set
       in its first cycle.
   * - APB master
     - Reads and writes with one idle cycle between transfers. It keeps its
       own copy of the shadow registers and of the busy state, checks
       ``PSLVERR`` on every transfer against the register map, and checks
       ``pready_o`` in the access phase.
   * - precoder sink
     - Records the precoder port in every cycle, valid or not.
   * - combiner
     - Idle. ``comb_ready_o`` must stay 0 while the uplink is not built.
   * - MAC transmit sink
     - Toggles ``m_axis_tready_i`` at random and expects no frame while the
       uplink is not built.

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

Two rules keep the model independent of the design's internal latencies.

- The model runs 16,384 cycles behind the block. A commit under a running
  schedule is resolved by reading ``APPLIED_SLOT`` once ``STATUS.BUSY``
  falls, and the model applies the new set at the slot boundary that the
  register names. The EtherType and MTU of the format check are not part of
  a symbol's snapshot, so the model switches them in the cycle ``BUSY`` was
  seen falling, which can be several symbols before that boundary.
- Where the specification leaves a cycle open (when the timebase sees
  ``ENABLE``, when a cleared slot turns FREE within its 16-cycle margin, how
  long a row write waits in the ingress delay line), the tests keep their
  stimulus out of that range. If a test lands in it anyway, the model reports
  undecided stimulus and the test fails, so the case is never checked
  silently against a guess.

The bench checks:

- every cycle of the precoder port against the model (valid, first, last,
  abort, symbol number and all 16 lanes, and zeros between symbols)
- the concurrent assertion ``a_first_beat_on_instant``, which requires every
  first beat in the first cycle whose block time is at or past the symbol's
  play-out instant, computed from the symbol number and the committed offset
  table. The model comparison covers the other direction, a first beat that
  is missing or late.
- all 19 counters through APB at the end of every test and at checkpoints,
  and in directed tests the values the test itself intends
- the port states in reset and after it, that sidebands and ``irq_o`` are
  never unknown, and every RTL assertion (``--assert``)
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
       ``APPLIED_SLOT`` after every enable.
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
     - A forward time step while a 49-beat packet is arriving, the next window
       opening 2 ns after the hold-off, with data on its first cycle.
     - A7, time step
   * - ``top_step_playout``
     - A forward step in the middle of a play-out, a backward step in the
       middle of the next one, and a step between prefetch and play-out, each
       followed by data in the first symbol after the hold-off.
     - A7, time step, ``dl_step_during_fill_then_play``
   * - ``top_stalled_packet_reuse``
     - A packet held by the MAC from before its prefetch until after its slot
       has been given to the symbol three later, then the same across a time
       step. Its tail must not be written anywhere.
     - ``dl_stalled_packet_after_reuse``
   * - ``top_prefetch_on_last_beat``
     - A changeover that puts a prefetch on or before the previous symbol's
       last beat (abandoned), and one that puts it one cycle after (played).
     - A9, B5, ``dl_prefetch_on_last_beat``
   * - ``top_step_pending_commit``
     - A time step while a committed set waits for its slot boundary. The
       set must apply at the first boundary after the new alignment.
     - concurrent requests, time step
   * - ``top_ctrl_enable_commit``
     - One CTRL write clearing ENABLE and setting COMMIT (the schedule stops,
       then the set applies at once), and one setting both (the enable comes
       first, the set applies at a later slot boundary).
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
     - A set just inside the play-out spacing rule (K x 3.125 + PREFETCH_LEAD
       equal to the shortest symbol) runs back to back, and one 1 ns outside
       is refused with code 11.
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
     - Random carrier and layer count, eight time steps of random size
       forward and back at random cycles between bursts of traffic.
     - time step, random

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
   * - ``pslverr_unmapped``, ``pslverr_read_only``,
       ``pslverr_shadow_while_busy``, ``pslverr_commit_while_busy``
     - ``top_reset_values``, ``top_shadow_busy``

Not covered
-----------

The uplink scheduler, pacer and egress framer are not built, so these cases
are planned and not run:

- UL context expiry with descriptors for five symbols the combiner never
  sends, then normal UL traffic (A5)
- the pacer's 1 us window at MTU 1,500 and 9,000 from a full bucket (A8)
- a UL slot released under a frame on the wire, ending with zero payload and
  ``tuser`` (B3), also with ``m_axis_tready_i`` low while the slot is
  refilled (``ul_release_under_stalled_frame``)
- the combiner's last column in the first frame of a symbol
  (``ul_full_after_last_column``)
- a full UL symbol within 1.05 of its line time, EDF order, UL overrun,
  incomplete and long combiner symbols, egress sequence numbers
- UL C-plane conflicts, which need the UL contexts

At the top level we also leave out counter saturation (2^32 events) and a
clearing write in the cycle of an event, which the register unit tests
cover; clearing ``ENABLE`` during a play-out and a commit pending across a
time step, which the tests keep away from; and frames in the cycles while the
timebase aligns, which the model reports as undecided.
