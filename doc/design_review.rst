Design review
=============

Before design work started, the architecture was worked through with
concrete failing cases: operations meeting on the same state, full queues,
errors and resets in mid-operation, and a recomputation of the budgets. Each
fault below was shown with such a case and is fixed in the architecture and
in the interface specification. Rows A1 to A9 come from the first round and
rows B1 to B6 from a second round on the plan.

The last column names the test or run that covers the case. Tests named
``top_*`` are top-level tests in ``dv/tb``, tests named ``playout_*`` are unit
tests of the play-out (``make test-playout``), ``ctb_*`` are unit tests of
the corner-turn buffer (``make test-ctb``), ``regs_check_codes`` is a unit
test of the registers (``make test-timebase``), ``make formal-playout`` is the
bounded proof of the play-out timing, and ``make model`` runs the slot ring
models described in ``models.rst``. Every test named here passes in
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
       change from symbol to symbol, every column read checks all 16 layers)
   * - A5
     - A UL context was freed only by drain, abandon or an incomplete
       symbol. Four symbols that the combiner skipped blocked every later UL
       descriptor.
     - high
     - A context expires at S(n) plus the largest UL deadline, and its
       unsent sections count as UL late.
     - not yet run (uplink not built)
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
     - not yet run (uplink not built)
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
     - ``make model`` (``ul_ring``), otherwise not yet run (uplink not
       built)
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
