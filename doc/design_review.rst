Design review
=============

Before design work started, the architecture was worked through with
concrete failing cases: operations meeting on the same state, full queues,
errors and resets in mid-operation, and a recomputation of the budgets. Each
fault below was shown with such a case and is fixed in the architecture and
in the interface specification. Rows A1 to A9 come from the first round and
rows B1 to B6 from a second round on the plan, and rows C1 to C9 from a review of the uplink plan and its specification.
Rows C10 and C11 were found later, when a register changeover and a time
step were worked through the RTL of the UL contexts, and were not reviewed
by a separate round. Rows D1 to D4 come from a review of the downlink change that
registers the play-out's requests, announces the prefetch and play-out
events two cycles ahead and moves the stop out of the timebase. That review
worked the plan and the specification without the RTL.

The last column names the test or run that covers the case. Tests named
``top_*`` are top-level tests in ``dv/tb``, tests named ``playout_*`` are unit
tests of the play-out (``make test-playout``), ``ctb_*`` are unit tests of
the corner-turn buffer (``make test-ctb``), ``regs_check_codes`` and
``regs_check_changeover`` are unit tests of the registers (``make test-timebase``), ``egress_*`` and ``ul_ctx_*``
are unit tests of the egress framer (``make test-egress``) and the UL
contexts (``make test-ul-ctx``), ``make formal-playout`` is the
unbounded proof (k-induction) of the play-out timing for one-PRB symbols,
whose checker also runs in ``make test-playout`` and ``make test-top``, and
``make model`` runs the slot ring models described in ``models.rst``. Every test named here passes in
``make test``.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - A1
     - The symbol index was taken as the 16-bit symbol number modulo 14.
       Since 2^16 is not a multiple of 14, every instant was misplaced after
       the first wrap, and from the start when aligned at a real PTP time.
     - high
     - The generator keeps the slot count, slot start and a 0 to 13 index
       from the alignment divider. The symbol number is only a label,
       compared modulo 2^16.
     - ``top_wrap_high_time``
   * - A2
     - A 275-PRB descriptor at an MTU of 9,000 (187 PRBs per packet) failed
       the MTU check and was dropped, so its whole layer played zero.
     - high
     - The MTU limits U-plane packets only.
     - ``top_split_mtu9000``, ``top_split_mtu1500``
   * - A3
     - A header-only C-plane frame padded to 60 bytes by the sending MAC
       failed the length check, so every descriptor was dropped.
     - high
     - Header-only frames are 32 to 60 bytes and the pad is ignored.
     - ``top_cplane_padding``
   * - A4
     - With the layer count changed from 4 to 16, symbols of the first new
       slot were built under 4 layers while the ingress accepted streams 4
       to 15, and a clear sized to 4 layers left old IQ to play in place of
       zero.
     - high
     - Every per-symbol rule uses the symbol's snapshot, a commit applies at
       the generator's slot boundary, and the clear always covers the whole
       slot.
     - ``top_layers_change``, and at the unit level
       ``ctb_dl_partial_carriers_and_random_lanes`` (layer count and carrier
       change from symbol to symbol, every column read checks all 16 layers),
       and ``make formal-ctb`` (an element not written in a turn of its slot
       reads zero, unbounded, at 4 banks)
   * - A5
     - A UL context was freed only by drain, abandon or an incomplete
       symbol. Four symbols that the combiner skipped blocked every later UL
       descriptor.
     - high
     - A context expires at S(n) plus the largest UL deadline, and its
       unsent sections count as UL late.
     - ``top_ul_expiry``, ``top_ul_short_long``
   * - A6
     - A packet dropped one cycle after its window closed was dropped before
       its sequence number was seen, so the next packet, on time, looked out
       of sequence and was dropped too.
     - medium
     - The sequence state is updated by every well-formed frame, whatever
       the window, range and descriptor checks decide.
     - ``top_window_edges``
   * - A7
     - After a time step every DL slot went to CLEAR, a serial clear took
       9,936 cycles, and the first new window could open after about 100
       cycles with no slot free.
     - medium
     - Abandoned slots are cleared in parallel in 3,312 cycles, and the
       first symbol after a step is the first whose window opens 11,000 ns
       after it. Symbols skipped in between count as abandoned.
     - ``top_step_receive``, ``top_step_playout``, and at the unit level
       ``ctb_dl_abandon`` (three slots abandoned at once must all be FREE
       within two clear times)
   * - A8
     - A token bucket that could go negative, capped at one packet, let ten
       1,500-byte packets start within 1 us against 12,500 bytes allowed.
     - medium
     - A packet starts only when the bucket holds its whole charge, and the
       cap is one largest packet's charge.
     - ``top_ul_pacer_mtu1500``, ``top_ul_pacer_mtu9000``, and the 1 us
       window check and the model's bucket check in every UL test
   * - A9
     - The check allowed K up to the shortest symbol period, but the next
       prefetch starts PREFETCH_LEAD before its instant while the previous
       symbol is still being read.
     - medium
     - The configuration check refuses K x 3.125 ns + PREFETCH_LEAD above
       the shortest symbol period.
     - ``top_back_to_back``, ``playout_tightest_spacing``,
       ``regs_check_codes`` (refusal just outside the limit, pass just
       inside), ``make formal-playout``
   * - B1
     - A committed change of slot period left the slot and symbol numbers
       wrong, because the divider ran only on enable and after a step.
     - high
     - The timebase aligns again at the slot boundary with the new period,
       at q' = ceil(T_b / new period).
     - ``top_period_change``
   * - B2
     - A repeated packet made its section look complete, and the real data
       that followed was dropped.
     - high
     - A section's packets come in ascending PRB order. Each descriptor
       keeps its next PRB, and a packet starting below it is a duplicate.
     - ``top_missing_duplicate``
   * - B3
     - A UL slot could be released under a frame on the wire, and the frame
       then ended as a good frame.
     - high
     - A packet starts only if it can finish by its deadline, and a frame
       whose slot is released finishes with zero payload and tuser set.
     - ``top_ul_overrun_killed``, ``top_ul_release_under_stalled_frame``,
       ``top_ul_step_midframe``, ``top_ul_deadline_late``, ``make model``
       (``ul_ring``)
   * - B4
     - Shadow writes made after the configuration check could make an
       unchecked set active.
     - high
     - From COMMIT until the set is active or refused, shadow writes and a
       second COMMIT get PSLVERR and change nothing.
     - ``top_shadow_busy``
   * - B5
     - Two valid timing sets could make play-outs overlap at the
       changeover.
     - medium
     - The order, slot and play-out rules abandon and count a symbol that
       would collide.
     - ``top_timing_changeover``, ``top_prefetch_on_last_beat``,
       ``playout_guard_on_last_beat``, ``playout_guard_mid_symbol``,
       ``make formal-playout``
   * - B6
     - A DU restart, or one stray sequence number, silenced a stream for up
       to 32,767 packets.
     - medium
     - A duplicate is at most 64 behind. Anything else unequal is out of
       sequence and resynchronizes.
     - ``top_seq_restart``
   * - C1
     - The UL expiry and deadlines read the active set. A commit that
       lengthened UL_DEADLINE while four symbols held contexts moved their
       expiry past the window open of the symbols four later, which then got
       no context although both sets passed rule 9.
     - medium
     - The expiry instant is fixed when the context is allocated, from the
       table active then.
     - ``ul_ctx_expiry_fixed_at_alloc``, ``ul_ctx_expiry_exact_cycle``
   * - C2
     - Rule 10 divides by PACER_RATE, which had no range check. A rate above
       line rate passed sets that drain slower than the line, and a zero rate
       was never refused.
     - medium
     - Rule 12 refuses PACER_RATE outside 1 to 625, ahead of rule 10.
     - ``regs_check_codes``
   * - C3
     - Rule 10 counts one section per stream. Four sections per stream at
       MTU 1,500 need 192 packets, not 160, and a set that passes can fall
       behind.
     - low
     - None in hardware, because the check sees only the registers and not
       the descriptors. The rule's assumption is stated in the check table.
     - not applicable
   * - C4
     - Nothing related UL_TX_OPEN to UL_DEADLINE. With UL_TX_OPEN above a
       deadline no packet of that stream could ever start, and every section
       counted as late.
     - medium
     - Rule 13 refuses a UL_TX_OPEN that leaves a largest packet no start
       before the smallest deadline.
     - ``regs_check_codes``
   * - C5
     - Rule 9 had no margin. An expiry and the window open of the symbol
       four later could fall in one cycle, and the outcome was undefined.
     - low
     - Rule 9 keeps a margin of 10 ns, and a context freed in the cycle a
       window opens is not given to it.
     - ``regs_check_codes``
   * - C6
     - An overrun released a slot after a frame's last read was issued but
       before the read reached the banks. The read was discarded, yet the
       frame left as a good frame with a zero last beat.
     - medium
     - A frame counts as killed until its last read has reached the banks,
       and a read discarded there kills it.
     - ``egress_discard_after_last_read`` (unit), ``top_ul_overrun_killed``
   * - C7
     - ``busy`` was required only until a frame's last read. In the cycle
       after the start of a symbol's last packet nothing held the context,
       which could drain and kill that packet.
     - medium
     - The egress holds ``busy`` from the start cycle, combined with the
       scheduler's own until the start.
     - ``make test-egress`` (busy checked in every cycle)
   * - C8
     - After the MAC held tready low long enough for the bucket to refill,
       the frame already started and the next one reached the port within
       1 us, two packets over rate on the wire.
     - low
     - None in the pacer, because the bunching comes from the MAC's own
       backpressure. The bound is stated for packet starts.
     - ``top_ul_pacer_mtu1500`` (window check on starts)
   * - C9
     - A bucket capped at exactly one largest charge threw away the part of
       each cycle's gain that overshot the cap. Back-to-back 1,500-byte
       packets lost half a cycle's rate each, and a full symbol took 5,710
       cycles against 5,677.
     - medium
     - A start may spend the gain of its own cycle. The window bound is
       unchanged, because the cap still holds one largest charge.
     - ``top_ul_full_mtu1500``
   * - C10
     - Rule 9 held within one set only. A commit that raised ``RX_EARLY +
       PLAYOUT_ADVANCE`` and lowered the deadlines passed, yet at the
       changeover a context of the old set could expire in or after the open
       cycle of the window four symbols later, which then got no UL context.
     - medium
     - Rule 14 applies rule 9 to the larger figures of both sets and to the
       spans across their slot boundary while the schedule runs.
     - ``regs_check_changeover``, ``ul_ctx_expiry_meets_open_0`` to ``_8``
   * - C11
     - A time step freed the UL contexts without counting their unsent
       sections. A symbol whose downlink had already played was not counted
       in ``ABANDONED`` either, so its sections were lost without a count.
     - medium
     - Those sections count in ``UL_LATE``, one context per cycle after the
       abandon.
     - ``ul_ctx_abandon_counts_late``, ``ul_ctx_abandon_mid_fill``
   * - D1
     - The next symbol's prefetch falls on the last beat of the symbol
       playing and the play-out rule refuses it, and an abandon comes in
       that cycle or the next. The plan registers the refusal a cycle before
       the release it defers, so the next symbol could be counted in
       ``ABANDONED`` by the refusal and again by the ring's abandon.
     - medium
     - None needed. The test shows the symbol counted once, with the beat
       of ``A = Lb`` sent as last with abort. The outcome is now a row of
       the concurrent-request table.
     - ``top_abandon_at_refusal``
   * - D2
     - The unit interface tables used "abandon cycle" for the cycle in
       which ``ev_abandon`` is seen, one cycle before the abandon cycle
       ``A`` of the specification, so a reader could mask the play-out's
       start a cycle late and count ``DL_MISSING`` for a stop at ``F``.
     - low
     - The tables say "while ``ev_abandon`` is seen" and define it.
     - ``top_stop_during_playout``, ``top_abandon_before_instant``
   * - D3
     - The play-out's inputs in the unit interface tables left out
       ``ev_abandon``. Taken from the timebase's own register, without the
       stop, a stop two cycles before the last beat would send that beat
       without ``pre_abort_o``.
     - low
     - The table lists ``ev_abandon`` as ``mfh_top`` raises it.
     - ``top_stop_during_playout``
   * - D4
     - The stop clears the window events only in the cycle after the
       ENABLE write. That holds only if the timebase empties every event and
       announcement register when it sees ENABLE low, otherwise a window
       could open after the stop and hold a slot until the next step.
     - high if it did not hold
     - The timebase flushes its trackers in that cycle, and the assertion
       ``EventStopped`` fails on any event valid while the timebase is not
       running.
     - ``EventStopped`` in ``make test-timebase`` and ``make test-top``,
       ``top_abandon_before_instant``

Time-sync core
--------------

The architecture of the time-sync core was reviewed the same way, by working
ordinary operation, limits, errors, mode changes and budgets through it.
Rows T1 to T5 come from that review. Rows T6 to T9 were found later, T6 by
the exchange model (``make model``, ``models.rst``), T7 and T8 by the
core's top-level tests against their reference model and T9 by the check of
paths between layout units (``make synth-ts-paths``), and were not reviewed
by a separate round. Tests named ``ts_*`` are top-level tests of the core
(``make test-ts``), ``ts_proto_*``, ``rx_*`` and ``tx_*`` are unit tests of
the exchange (``make test-ts-proto``) and of the RX tap and TX merge
(``make test-ts-rxtx``), ``ts_phc_*`` and ``servo_*`` those of the PHC
(``make test-ts-phc``) and the servo (``make test-ts-servo``), and ``ts_int_*`` runs the core with the scheduler
(``make test-ts-int``).

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - T1
     - SFD events were queued and matched to frames in order. A frame that
       the MAC dropped after its SFD left its event behind, so the next Sync
       took a time 122 ns early and every later frame took its
       predecessor's time.
     - high
     - The MAC delivers each frame's latched time bus and phase with the
       frame, on ``rx_ts_i`` of its first beat.
     - ``ts_rx_bad``, ``rx_bad_frame_before_sync``
   * - T2
     - A tag was pushed for every frame sent to the MAC and popped at every
       TX SFD. A frame ended with the discard bit gives no SFD, so the
       Delay_Req took the next frame's time and the path delay came out
       3.4 ns short.
     - high
     - Only the Delay_Req requests a timestamp, with its sequenceId as the
       tag, and the MAC returns a tagged report. A report whose tag is not
       the outstanding Delay_Req's is counted and ignored.
     - ``ts_discard_before_dreq``, ``ts_delay_resp_errors``,
       ``tx_reports_to_t3``
   * - T3
     - The stored ms survived a step. With 10 us one way and a first step
       of 4 us, the next path delay sample was 12 us and left a 31 ns bias
       in the filter.
     - medium
     - The latest ms is dropped in the cycle the epoch changes, and every
       sample and exchange with a local timestamp of an older epoch is
       discarded.
     - ``ts_first_step_pd``, ``ts_adjust_locked``, ``ts_epoch_discard``
   * - T4
     - After power-up more than a second off, a far ms and sm formed no path
       delay, and the only servo step needed an offset, so the core never
       locked.
     - medium
     - A far ms steps the PHC at once by minus its seconds and nanoseconds,
       without a path delay.
     - ``ts_power_up_far``
   * - T5
     - With rate = Kp x offset + I and positive gains, a PHC ahead of the
       master was sped up until the rate clamp.
     - medium
     - rate = I - Kp x offset and I = I - Ki x offset, with positive gains.
     - ``ts_lock_p50_short_ahead``, ``ts_lock_m50_short_behind`` and the
       other ``ts_lock_*`` tests, each sign of offset and frequency error
   * - T6
     - A two-step Sync whose Follow_Up was lost stayed held while later
       Syncs were lost, and the Follow_Up of the Sync with the same
       sequenceId 2^16 Syncs later paired with it, forming an ms from two
       exchanges.
     - medium
     - A Follow_Up with another sequenceId, or a Sync timeout, ends the wait
       and discards the held Sync. With ``SYNC_TIMEOUT`` at 0 and every Sync
       and Follow_Up of 2^16 Syncs lost the case remains, as
       ``models.rst`` says.
     - ``ts_proto_held_sync_seq_wrap``, ``ts_proto_held_sync_timeout``,
       ``ts_sync_replaced``
   * - T7
     - The specification's formula for a sample took local minus master for
       both kinds, so sm had the sign of ms, the path delay came out as the
       offset, and the servo stepped by the path delay and never locked.
     - high
     - ms is local minus master and sm master minus local (``t4 - t3 - c``),
       as in IEEE 1588.
     - every ``ts_lock_*`` test
   * - T8
     - With 50 us links a Delay_Req goes out once per eight Syncs and its sm
       pairs with an ms taken a round trip later. Before lock, at 50 ppm,
       that biased the raw path delay by about 2.3 ns, and a filter weight of
       1/16 kept up to 1 ns of it at the 128th Sync, so the time error
       reached 1.17 ns.
     - medium
     - The path delay filter takes every sample whole in FREE_RUN and
       ACQUIRE, and filters with ``PD_FILTER_SHIFT`` only once locked.
     - ``ts_lock_p50_long_behind``, ``ts_lock_m50_long_ahead``
   * - T9
     - Laid out unit by unit, the servo's step valid depended
       combinationally on the PHC's epoch (the check for a sample of an
       older epoch) and on ``STEP_EN`` in the registers, and the PHC's
       ``SERVO_STEP`` and ``STEP_DROPPED`` events on that valid and on
       software's step. Six paths between flops passed through two or more
       units, so no unit's layout would have timed them whole.
     - medium
     - The servo requests its step with the sample's epoch and whether it
       needs ``STEP_EN``, and the PHC applies both checks in the same cycle
       as before, so every step is taken or dropped as before. The PHC
       registers its two step events, so ``SERVO_STEP`` and
       ``STEP_DROPPED`` now count one cycle after the step (Counters).
     - ``make synth-ts-paths``, ``ts_phc_servo_step_checks``,
       ``servo_epoch_discard``, ``servo_step_policy``, ``ts_step_dropped``

After release 1.0
-----------------

Rows E1 to E8 were found after release 1.0, by working cases through both
blocks at their ports and through the layout constraints. They were not
found by a review round. The tests named are in ``make test-top``, ``make
test-top-64``, ``make test-ts`` and ``make test-ts-int``, and the unit tests
in the benches of their units. Each test named failed on the RTL before the
fix.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - E1
     - Sixteen streams of four 1-PRB UL sections at MTU 9,000 with a full
       pacer bucket. The scheduler formed one packet ahead, so a new section
       started at most every 7 cycles and every 11 at a class change, 375
       idle cycles over 64 two-beat frames. Three such symbols 550 ns apart
       at MTU 66, under a set that the check passes, overran 102 packets.
     - high
     - The EDF choice takes a whole class every second cycle from lanes that
       walk each symbol's classes in deadline order, and formed packets wait
       in a 4-entry queue. Sections taken but not yet started are given back
       on a change of eligibility, deadline table or MTU.
     - ``top_ul_short_back_to_back``, ``top_ul_short_symbol_change``,
       ``top_ul_short_no_loss``, ``sections_back_to_back_*``,
       ``sections_paced_symbols``
   * - E2
     - A time step or a cleared ``CTRL.ENABLE`` during an alignment. An
       abort left the divider's count, a step in the last cycles of an
       enable's hold broke the timebase's own assertion, a step in ``w + 2``
       or ``w + 3`` was ignored, and a stop in the step cycle dropped the
       symbols the step skipped from ``ABANDONED``.
     - medium
     - The divider clears its count on an abort, a step in ``w + 2`` or
       ``w + 3`` is taken, and the skipped symbols are counted together at
       ``A + 255`` whatever a later stop does (Time step, event cycles).
     - ``top_align_step_*``, ``top_align_stop_*``, ``top_step_then_stop``,
       ``timebase_stop_*``, ``timebase_enable_step_*``
   * - E3
     - At ``MAX_PRB_P = 64`` the check passed carriers of 65 to 275 PRBs,
       and ``CARRIER`` reset to 275. Every RE from 768 on played as zero,
       and UL packets carried wrong payload.
     - high
     - Code 2 and the ``CARRIER`` reset follow ``MAX_PRB_P``, and code 8
       uses the clear time of the build.
     - ``top64_carrier_limit``, ``top64_full_traffic``,
       ``top64_clear_time``, ``regs_check_build``
   * - E4
     - PTP time 100 ppm fast against ``clk_i`` with a set 0.5 ns inside
       code 11. Six of 28 symbols were abandoned by the play-out rule,
       because the check compared cycles with PTP time without margin.
     - medium
     - Codes 6, 8, 10, 11 and 13 count a cycle as 3.125 x 513 / 512 ns, so
       a set that passes holds up to 1,953 ppm.
     - ``top_check_rate_limits``, ``top_check_rate_code11``,
       ``top_check_rate_inside_1000ppm``, ``regs_check_codes``
   * - E5
     - A U-plane frame of two full beats followed by a last beat with
       ``tkeep`` 0 was counted malformed, though its length is right.
     - medium
     - The length check takes one empty last beat after a full beat.
     - ``top_uplane_empty_last_beat``, ``ingress_empty_last_beat``
   * - E6
     - ``CTRL.SERVO_EN`` cleared while a sample in ACQUIRE was processed.
       The servo forced FREE_RUN at once, the sample then found FREE_RUN
       and stepped the PHC, and the scheduler abandoned every symbol in
       flight.
     - high
     - The enable rule waits for the sample's last cycle and acts after it.
     - ``ts_same_cycle_servo_en_acquire``, ``ts_same_cycle_servo_en_locked``,
       ``servo_enable_mid_sample``
   * - E7
     - The scheduler alone reset after 40 beats of a 141-beat frame. The
       merge never learnt of it, held every Delay_Req until the scheduler's
       next frame ended, and joined that frame to the cut one at the MAC.
     - high
     - The core takes the scheduler's reset on ``s_axis_rst_ni`` and closes
       a cut frame with a beat that carries ``tlast`` and the discard bit.
     - ``ts_int_sched_reset_midframe``, ``ts_int_sched_reset_idle``,
       ``ts_int_sched_reset_stalled``, ``tx_scheduler_reset_mid_frame``,
       ``make formal-ts-tx``
   * - E8
     - The minimum input delay of a unit laid out alone was 312.5 ps,
       referred to one of its own flops. A neighbour's flop driving the
       port launches about 30 ps after the edge, so every input path was
       credited with some 280 ps of hold margin that it does not have.
     - medium
     - The minimum input delay is 30 ps, the fastest launch of an ASAP7
       flop at the fast corner, and each layout reports the worst hold of
       its port paths at both corners.
     - ``make pnr`` (port hold columns)

The UL scheduler that E1 called for changes the uplink architecture, so it
was reviewed on its own by working cases through its RTL and the Uplink
sections of the interface specification, with the unit bench and a copy of
it given random MTU and deadline table changes, a descriptor port ready
from 0 to 100% of cycles, egress hold-off and a context freed and taken by
a new symbol while its sections were queued. The cases worked were a flush
meeting a take, a start and a descriptor read's answer, sections given back
and taken again, contexts ending or reused with sections queued, deadline
drops with later sections queued, the drain rule, EDF ties across the
symbol number wrap, and the cycle budgets of a take and of a restart after
a change of eligibility. No fault was shown.

A top-level test then showed 10 idle cycles where a symbol with earlier
deadlines overtook the sections already read ahead, because that reorder
flushed them. The reorder now keeps them and lets them start within the
16 cycles in which the order is free, and a new MTU re-splits only the
packet on offer. That change was reviewed the same way, with some 2,600
random runs of a copy of the unit bench (several reorders within 20 cycles,
MTU writes while a packet is on offer, sections up to 40 PRBs, stalls on
both sides) and the cases of a reorder meeting a take, a start, a drop, a
descriptor answer, a flush or a second reorder, the 12-cycle limit on the
sections held at a reorder, a half-sent section given back, and the MTU
re-split at a section's last packet. No fault was shown. The reviews found
weaknesses of the unit bench, which the README's known issues list.
