Mevagissey-FH interface specification
=====================================

Mevagissey-FH sits between one 100 Gb/s Ethernet MAC and the precoder and
combiner of a massive-MIMO radio unit. On the downlink it takes one-layer
fronthaul packets and hands the precoder one beat per resource element (RE)
with all 16 layers. On the uplink it takes all-layer column beats from the
combiner and sends one-layer packets back to the MAC. This document states
everything that can be seen at the ports and registers. A reference model can
be written from it alone.

We use these terms throughout.

- An RE is 32 bits, 16-bit I in bits 15:0 and 16-bit Q in bits 31:16.
- A beat is 512 bits. Lane ``i`` is bits ``32*i+31:32*i``.
- ``K = 12 x PRBs`` is the number of REs of a symbol, at most 3,300.
- ``L`` is the layer count, 1 to 16.
- A cycle is one period of ``clk_i`` (320 MHz, 3.125 ns). A value is in
  cycle ``t`` when it is driven at the rising edge that starts cycle ``t``,
  held during it and sampled at the edge that ends it. This holds for inputs
  and outputs alike: an AXIS beat with ``tvalid`` high during cycle ``t`` is
  taken in cycle ``t``, and a precoder beat of cycle ``t`` is held during it.

Clock and reset
---------------

The block has one clock, ``clk_i``, and one active-low asynchronous reset,
``rst_ni``. The reset is asserted asynchronously and released through a
two-stage synchronizer, so the logic leaves reset on the second rising edge
after ``rst_ni`` rises. We call the first cycle in which the internal reset is
released the first cycle after reset.

.. list-table:: Port state during and after reset
   :header-rows: 1

   * - port
     - in reset
     - after reset
   * - ``s_axis_tready_o``
     - 0
     - 1 in every cycle
   * - ``m_axis_tvalid_o``
     - 0
     - 0 until the first UL packet
   * - ``pre_valid_o`` and sideband
     - 0
     - 0 until the first play-out
   * - ``comb_ready_o``
     - 0
     - 0 until the initial clear ends (3,312 cycles), and 0 while the uplink
       is not built
   * - ``pready_o``
     - 0
     - 1 in every cycle (no wait states)
   * - ``irq_o``
     - 0
     - from the interrupt registers

Reset returns every register to its reset value in the register map, clears
every counter, forgets every sequence number, descriptor and symbol, and
puts every DL slot into CLEAR. The three DL slots are then cleared in
parallel in 3,312 cycles. ``CTRL.ENABLE`` is 0 after reset, so the timebase
schedules nothing until software sets it. A frame whose beats straddle the
reset is not recognised. The first beat taken after reset starts a new frame.

Ports
-----

.. list-table:: Clock, reset, time and interrupt
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ``clk_i``
     - in
     - 1
     - 320 MHz clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low
   * - ``time_ns_i``
     - in
     - 64
     - PTP time in ns, sampled every cycle
   * - ``time_step_i``
     - in
     - 1
     - set in the cycle whose ``time_ns_i`` is the first of a new timeline
   * - ``irq_o``
     - out
     - 1
     - level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``

.. list-table:: MAC receive, AXI4-Stream
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ``s_axis_tdata_i``
     - in
     - 512
     - byte ``b`` of the beat is bits ``8*b+7:8*b``
   * - ``s_axis_tkeep_i``
     - in
     - 64
     - used on the last beat only
   * - ``s_axis_tlast_i``
     - in
     - 1
     - last beat of a frame
   * - ``s_axis_tvalid_i``
     - in
     - 1
     - beat valid, may drop between beats of a frame
   * - ``s_axis_tready_o``
     - out
     - 1
     - 1 in every cycle outside reset

.. list-table:: MAC transmit, AXI4-Stream
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ``m_axis_tdata_o``
     - out
     - 512
     - byte order as on the receive side
   * - ``m_axis_tkeep_o``
     - out
     - 64
     - all ones except on the last beat, contiguous from byte 0
   * - ``m_axis_tlast_o``
     - out
     - 1
     - last beat of a frame
   * - ``m_axis_tuser_o``
     - out
     - 1
     - set on the last beat of a frame the MAC must discard
   * - ``m_axis_tvalid_o``
     - out
     - 1
     - beat valid
   * - ``m_axis_tready_i``
     - in
     - 1
     - backpressure from the MAC

.. list-table:: Precoder (no ready, the block is the timing master)
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ``pre_data_o``
     - out
     - 512
     - lane ``l`` is the RE of layer ``l``, zero when not valid
   * - ``pre_valid_o``
     - out
     - 1
     - one beat per RE of the symbol, K beats with no gap
   * - ``pre_first_o``
     - out
     - 1
     - first beat of a symbol (RE 0)
   * - ``pre_last_o``
     - out
     - 1
     - last beat of a symbol, or the aborted beat
   * - ``pre_abort_o``
     - out
     - 1
     - set with ``pre_last_o`` when a time step ends the symbol early
   * - ``pre_symbol_o``
     - out
     - 16
     - symbol number, valid with every beat, zero otherwise

.. list-table:: Combiner
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ``comb_data_i``
     - in
     - 512
     - lane ``l`` is the RE of layer ``l`` at one k
   * - ``comb_valid_i``
     - in
     - 1
     - column beat valid
   * - ``comb_first_i``
     - in
     - 1
     - first beat (k = 0) of a symbol
   * - ``comb_symbol_i``
     - in
     - 16
     - symbol number, read with ``comb_first_i``
   * - ``comb_ready_o``
     - out
     - 1
     - low only in reset and during the initial clear

.. list-table:: APB4 slave
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1
     - APB4 control
   * - ``paddr_i``
     - in
     - 12
     - byte address, bits 1:0 ignored
   * - ``pwdata_i``
     - in
     - 32
     - write data
   * - ``pstrb_i``
     - in
     - 4
     - byte strobes, honoured on read-write registers
   * - ``pprot_i``
     - in
     - 3
     - ignored
   * - ``prdata_o``
     - out
     - 32
     - read data, zero on an error
   * - ``pready_o``
     - out
     - 1
     - 1 outside reset
   * - ``pslverr_o``
     - out
     - 1
     - error, see the register section

Frame format
------------

Every frame on both AXIS ports starts with a 32-byte header. Byte 0 is the
first byte on the wire. Multi-byte fields are big-endian.

.. list-table:: Header
   :header-rows: 1

   * - bytes
     - field
     - notes
   * - 0 to 5
     - destination MAC
     - ignored on receive, ``MAC_DA`` on transmit
   * - 6 to 11
     - source MAC
     - ignored on receive, ``MAC_SA`` on transmit
   * - 12 to 13
     - EtherType
     - must equal ``ETHERTYPE`` (reset 0x88B5)
   * - 14
     - message type
     - see below
   * - 15
     - stream
     - layer number, 0 to 15
   * - 16 to 17
     - symbol
     - 16-bit symbol number
   * - 18
     - section
     - section id, bits 1:0 select the table entry
   * - 19
     - reserved
     - zero on transmit, ignored on receive
   * - 20 to 21
     - start PRB
     -
   * - 22 to 23
     - PRB count
     -
   * - 24 to 25
     - sequence
     - per message type and stream
   * - 26 to 31
     - reserved
     - zero on transmit, ignored on receive

.. list-table:: Message types
   :header-rows: 1

   * - value
     - name
     - direction
     - payload
   * - 0x01
     - DL U-plane
     - MAC to block
     - IQ of one layer, 48 bytes per PRB
   * - 0x02
     - DL C-plane
     - MAC to block
     - none
   * - 0x03
     - UL C-plane
     - MAC to block
     - none
   * - 0x04
     - UL U-plane
     - block to MAC
     - IQ of one layer, 48 bytes per PRB

IQ payload starts at byte 32, which is lane 8 of the first beat. RE ``j`` of
a packet, counted from its start PRB, is in bytes ``32 + 4j`` to ``35 + 4j``,
little-endian, so it is lane ``(j + 8) mod 16`` of beat ``(j + 8) div 16``.
A U-plane frame is exactly ``32 + 48 x count`` bytes long. A header-only
frame (C-plane) is 32 to 60 bytes long, because the sending MAC pads short
frames to 60 bytes. The pad is ignored.

The length of a received frame is ``64 x (beats - 1)`` plus the number of
ones in ``s_axis_tkeep_i`` on its last beat. ``tkeep`` of the other beats is
not looked at.

MTU is the Ethernet payload limit, that is our 18 header bytes plus the IQ,
at most 9,000 bytes. A U-plane packet carries at most
``max_pkt_prbs = floor((MTU - 18) / 48)`` PRBs (187 at 9,000 and 30 at
1,500). The MTU limits U-plane packets only. A C-plane descriptor may cover
the whole carrier.

Time
----

Block time
~~~~~~~~~~

The block's time is ``time_ns_i`` delayed by ``TIME_LATENCY = 6`` cycles. The
value of ``time_ns_i`` in cycle ``t`` is the block time of cycle ``t + 6``. ``time_step_i`` is delayed in the same way, and the cycle in
which the delayed flag is set is the step cycle. Every instant below refers to
block time. An instant ``X`` is reached in the first cycle whose block time is
at or past ``X``, and every action tied to it happens on exactly that cycle.
Time differences used for windows and deadlines are 32-bit nanosecond values.

Slots and symbols
~~~~~~~~~~~~~~~~~

Slot ``q`` starts at ``q x SLOT_PERIOD``, where ``q`` counts whole slot
periods since time zero. Symbol ``i`` (0 to 13) of slot ``q`` starts at

- ``S = q x SLOT_PERIOD + SYM_OFFSET[i]``

and its symbol number is ``(14 q + i) mod 2^16``. The symbol number is a label
only. The block never derives ``i`` from it, and symbol numbers are compared
modulo 2^16 (``a`` is at or after ``b`` when ``(a - b) mod 2^16 < 2^15``).

Each symbol has these instants, from its own configuration snapshot.

.. list-table:: Instants of symbol n
   :header-rows: 1

   * - instant
     - time
     - action
   * - window open
     - ``W(n) = P(n) - RX_EARLY``
     - DL slot and section context allocated, packets accepted from here
   * - window close
     - ``C(n) = P(n) - RX_LATE``
     - a frame whose first beat comes at or after this is late
   * - prefetch
     - ``F(n) = P(n) - PREFETCH_LEAD``
     - slot becomes PLAYING, missing sections counted, read pipeline fills
   * - play-out
     - ``P(n) = S(n) - PLAYOUT_ADVANCE``
     - first precoder beat leaves in exactly this cycle
   * - symbol start
     - ``S(n)``
     - UL transmit times are counted from here

The window of symbol ``n`` is ``W(n) <= t < C(n)`` in block time, judged on
the cycle of a frame's first beat.

Scheduling
~~~~~~~~~~

Software sets ``CTRL.ENABLE``. In the first cycle the timebase sees it, it
takes the block time ``T_a`` and aligns itself (at most 100 cycles, during
which no instant fires). The first symbol it schedules is the first one with
``W(n) >= T_a + 11,000 ns``. Earlier symbols are neither scheduled nor
counted. From there it schedules every symbol in order. Clearing
``CTRL.ENABLE`` abandons every scheduled symbol (see below) and stops the
schedule.

The configuration of a symbol is the active set at the moment the timebase
generated the first symbol of its slot. A committed set therefore takes effect
at a slot boundary, every symbol of one slot uses one set, and
``APPLIED_SLOT`` reports the first slot number (low 32 bits) that uses the
newest set. After an enable it reports the first slot scheduled. The timebase generates symbols at most eight ahead of the oldest
symbol whose symbol start has not been reached.

When a new set changes ``SLOT_PERIOD``, the timebase aligns again at the slot
boundary. With ``T_b`` the start of the slot it was about to generate under
the old period, the first slot of the new set is ``q' = ceil(T_b /
SLOT_PERIOD_new)``, starting at ``q' x SLOT_PERIOD_new``. The slot number and
the symbol numbers then agree with a peer that counts whole periods since time
zero, and ``APPLIED_SLOT`` reports ``q'``.

Three rules keep the downlink safe whatever two sets meet at a changeover.
A symbol that breaks one of them is abandoned and counted.

- Order. A symbol any of whose five instants lies at or before the same
  instant of the symbol scheduled just before it is skipped by the timebase.
- Slot. A symbol whose window opens while the DL slot at the ring pointer is
  not FREE gets no slot. Its packets are then late.
- Play-out. A symbol whose prefetch cycle comes before the last beat of the
  previous play-out has left is abandoned at its prefetch, and its slot goes
  to CLEAR.

Time step
~~~~~~~~~

In the step cycle every symbol whose window has opened and whose play-out has
not completed is abandoned and counted once. A play-out in progress sends the
beat of the step cycle with ``pre_last_o`` and ``pre_abort_o`` set and no beat
after it. A symbol in prefetch sends nothing, and so does a symbol whose
play-out instant is the step cycle. Every DL slot that was RECEIVING
or PLAYING goes to CLEAR, and the abandoned slots are cleared in parallel in
3,312 cycles. Scheduled symbols whose window had not opened are dropped
without being counted.

The timebase then aligns again at ``T_a``, the block time of the step cycle.
The first symbol scheduled is the first with ``W(n) >= T_a + 11,000 ns``, by
which time every DL slot is FREE again. Symbols with ``T_a <= W(n) < T_a +
11,000 ns`` are skipped and counted as abandoned. ``TIME_STEPS`` counts every
step, and ``IRQ_STATUS.TIME_STEP`` is set. A step while the schedule is
stopped is counted and otherwise ignored.

Downlink
--------

Ingress checks
~~~~~~~~~~~~~~

``s_axis_tready_o`` is 1 in every cycle outside reset, so every beat is taken.
Every frame ends in exactly one outcome. The checks run in this order and the
first that fails decides the outcome.

1. Format. The frame is malformed when its EtherType differs from
   ``ETHERTYPE``, its message type is not 0x01, 0x02 or 0x03, its stream is
   above 15, its PRB count is zero, a U-plane packet has ``18 + 48 x count >
   MTU``, or a C-plane frame is not a single beat of 32 to 60 bytes.
2. Window. When the schedule is stopped, or the frame's symbol has no open
   window in the cycle of its first beat, the frame is early if its symbol is
   at or after the next symbol whose window has not yet opened, and late
   otherwise. When the schedule is stopped, or while it aligns and no such
   next symbol is known, every such frame is early.
3. Range, against the symbol's own snapshot. A stream at or above its layer
   count, or ``start + count`` above its PRB count, is malformed.
4. Sequence, kept per message type (DL U-plane, DL C-plane, UL C-plane) and
   stream. With ``d = (expected - seq) mod 2^16``: ``d = 0`` is in sequence,
   ``1 <= d <= 64`` is a duplicate, anything else is out of sequence. The
   first frame on a message type and stream after reset is in sequence.
5. Section table. A C-plane descriptor whose entry is occupied is a conflict.
   A U-plane packet whose entry holds no descriptor, holds one with another
   section id, or does not contain the packet's PRB range is unmatched. A
   U-plane packet that starts below the section's next PRB is a duplicate.

Check 1 uses the EtherType and MTU of the set active in the cycle of
the frame's first beat. They are not part of a symbol's snapshot, so after a
commit that lowers the MTU the last symbols of the old set see the new limit.

The sequence state is updated by every frame that passes check 1, whatever
checks 2, 3 and 5 decide. In sequence and out of sequence both set expected to
``seq + 1``. A duplicate leaves it unchanged. A packet dropped at a window edge
therefore does not make the next packet look out of sequence, a DU restart
costs one out-of-sequence drop, and a stray number far ahead is corrected by
the next good packet.

The length of a U-plane frame is known only at its last beat. The checks and
every state update are made on the header. When the length at the last beat
differs from ``32 + 48 x count``, the frame's outcome becomes malformed, and
the rows it had already written stay. Its last beat is not written. The
section's received count and next PRB keep the update made on the header, as
for an accepted packet. Beats past the expected count are not
written.

.. list-table:: Outcomes and counters
   :header-rows: 1

   * - outcome
     - counter
   * - DL U-plane accepted
     - ``RX_ACCEPT_U``
   * - DL or UL C-plane stored
     - ``RX_ACCEPT_C``
   * - check 1 or 3 failed
     - ``RX_MALFORMED``
   * - before / after the window
     - ``RX_EARLY`` / ``RX_LATE``
   * - sequence behind, or PRBs already received
     - ``RX_DUPLICATE``
   * - sequence out of order
     - ``RX_OUT_OF_SEQ``
   * - no matching descriptor
     - ``RX_UNMATCHED``
   * - descriptor for an occupied entry
     - ``RX_CONFLICT``

``RX_FRAMES`` counts every frame, so it equals the sum of the outcome
counters once the ingress is idle.

Section table
~~~~~~~~~~~~~

Each DL symbol with a slot has one context, allocated at its window open and
freed at its prefetch. A context has 64 entries, one per ``{stream,
section[1:0]}``. A stored descriptor holds the section id, start PRB and PRB
count, a received-PRB count and the next PRB, which starts at the
descriptor's start PRB. An accepted U-plane packet ``[start, start + count)``
must satisfy ``start >= next PRB``, and then adds ``count`` to the received
count and sets next PRB to ``start + count``. A section's packets must
therefore come in ascending PRB order. A gap leaves the section incomplete.

A descriptor is complete when its received count equals its PRB count. At the
prefetch of the symbol every stored, incomplete descriptor is counted once in
``DL_MISSING``. Descriptors of different entries may overlap, and the packet
written last wins on the overlap.

A C-plane frame and a U-plane frame are decided in the order their first
beats arrived, whatever the gap between them, so a U-plane packet whose first
beat follows a descriptor's by one cycle finds it.

UL C-plane descriptors pass checks 1 to 4 against the same window and
snapshot as the DL and are stored in the UL contexts.

Row writes
~~~~~~~~~~

Beat ``m`` of an accepted U-plane packet writes REs
``k = 12 x start - 8 + 16 m + i`` of layer ``stream`` for every lane ``i``
whose ``k`` lies in the packet's own range ``[12 x start, 12 x (start +
count))``. A write reaches the symbol's slot only while the slot is
RECEIVING. A packet that still has beats to write when its slot leaves
RECEIVING loses them and is counted once in ``DL_UNDERRUN``, whatever took the
slot (prefetch, abandon or time step). From the cycle its slot leaves
RECEIVING no further beat of the packet is written, even after the slot has
been given to another symbol.

Play-out
~~~~~~~~

At ``F(n)`` the slot of symbol ``n`` becomes PLAYING. In cycle ``P(n)`` the
first beat leaves with ``pre_first_o`` set, carrying RE 0 of every layer,
and one beat follows in every cycle until RE ``K - 1``, which carries
``pre_last_o``. ``K`` and ``L`` are the symbol's own snapshot. Lanes of layers
at or above ``L``, and every RE where no accepted packet wrote, are zero,
because every DL slot is cleared whole after use. ``DL_PLAYED`` counts
symbols whose last beat left without an abort.

A symbol that has no slot sends nothing. Its abandonment is counted at its
window open. A symbol abandoned at its own prefetch by the play-out rule is
counted in ``ABANDONED`` only, and its sections are not counted as missing.
The DL slot ring pointer advances only when a slot is allocated.

Uplink
------

The uplink scheduler, pacer and egress framer follow this section. They are
not built yet (see the README's known issues), and the ports stay inactive.

- A combiner beat with ``comb_first_i`` starts symbol ``comb_symbol_i`` in the
  next UL slot. The symbol is complete, and its slot FULL, once its ``K``-th
  column has been written to the banks, with ``K`` from the symbol's UL
  context. A new first beat before the ``K``-th beat makes the symbol
  incomplete. It is discarded and the new symbol fills the same slot. Beats past ``K`` are
  discarded. A symbol without a live UL context is discarded. Each of these
  counts in ``UL_INCOMPLETE``.
- A UL context is allocated at the symbol's window open, holds up to 64
  descriptors like the DL, and is freed when its symbol has been drained,
  abandoned or found incomplete, and at the latest at ``S(n) +`` the largest
  ``UL_DEADLINE``, when unsent sections count in ``UL_LATE``.
- A section of stream ``s`` has the deadline ``S(n) + UL_DEADLINE[s]``. No
  packet of a symbol starts before ``S(n) + UL_TX_OPEN``. Among the complete
  symbols (at most two) the scheduler sends the (symbol, stream) class with
  the earliest deadline first, ties to the older symbol and then the lower
  stream. Inside a class, entries go in index order, and a section is split
  into packets of at most ``max_pkt_prbs`` PRBs.
- A packet starts only if its last beat can leave by its deadline. A packet
  that cannot is dropped with the rest of its section and counted in
  ``UL_LATE``.
- Whenever a UL slot is released under a frame on the wire, for any reason
  (overrun, context expiry or time step), the frame is finished with zero
  payload and ``m_axis_tuser_o`` set on its last beat. The frame notes the
  release in the cycle it happens, so it never reads the slot again after
  the slot has been refilled.
- When the combiner starts symbol ``n + 2`` while sections of ``n`` are still
  pending, those sections are dropped and counted in ``UL_OVERRUN``.
- The pacer is a token bucket in 1/16-byte units, adding ``PACER_RATE`` per
  cycle, capped at the charge of one largest packet. A packet's charge is its
  frame bytes plus ``PACER_OVERHEAD``. A packet starts only when the bucket
  holds its whole charge, which is then taken.
- The framer writes ``MAC_DA``, ``MAC_SA``, ``ETHERTYPE``, type 0x04 and the
  packet's fields, and a per-stream 16-bit sequence number that rises by one
  per packet, including a packet ended with ``m_axis_tuser_o``.

Registers
---------

Configuration registers are shadows. Software writes them and then sets
``CTRL.COMMIT``. The configuration check runs on the shadow set. When it
passes, the set becomes active at the next slot boundary of the timebase,
``APPLIED_SLOT`` reports the first slot that uses it, and
``IRQ_STATUS.APPLIED`` is set. When the schedule is stopped a passed set
becomes active at once. When the check fails, the active set is kept,
``CHECK_CODE`` says why, and ``IRQ_STATUS.REFUSED`` is set. ``CHECK_CODE``
keeps the code of the last refusal when a later set passes.

From the write that sets ``COMMIT`` until the set is active or refused,
``STATUS.BUSY`` is 1, and a write to any shadow register or a second
``COMMIT`` gets ``PSLVERR`` and changes nothing. The set that becomes active is
exactly the set that was checked.

.. list-table:: Register map (byte addresses)
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - description
   * - 0x000
     - ID
     - RO
     - 0x4D464801
     - block identifier and version
   * - 0x004
     - CTRL
     - RW
     - 0
     - bit 0 ENABLE, bit 1 COMMIT (write 1, reads 0)
   * - 0x008
     - STATUS
     - RO
     - 0
     - bit 0 RUNNING (schedule on), bit 1 BUSY (commit in progress), bit 2
       READY (initial clear done)
   * - 0x00C
     - APPLIED_SLOT
     - RO
     - 0
     - first slot number using the newest active set
   * - 0x010
     - IRQ_STATUS
     - W1C
     - 0
     - bit 0 APPLIED, bit 1 REFUSED, bit 2 TIME_STEP
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0
     - enables for IRQ_STATUS
   * - 0x018
     - CHECK_CODE
     - RO
     - 0
     - reason of the last refusal, table below
   * - 0x01C
     - MAX_PKT_PRBS
     - RO
     - 187
     - ``floor((MTU - 18) / 48)`` of the active set
   * - 0x100
     - CARRIER
     - shadow
     - 0x00100113
     - bits 8:0 PRBS (275), bits 20:16 LAYERS (16)
   * - 0x104
     - SLOT_PERIOD
     - shadow
     - 500000
     - ns
   * - 0x108
     - PLAYOUT_ADVANCE
     - shadow
     - 15000
     - ns, ``P = S - PLAYOUT_ADVANCE``
   * - 0x10C
     - RX_EARLY
     - shadow
     - 60000
     - ns, ``W = P - RX_EARLY``
   * - 0x110
     - RX_LATE
     - shadow
     - 2000
     - ns, ``C = P - RX_LATE``
   * - 0x114
     - PREFETCH_LEAD
     - shadow
     - 50
     - ns, ``F = P - PREFETCH_LEAD``
   * - 0x118
     - MTU
     - shadow
     - 9000
     - bytes, bits 13:0
   * - 0x11C
     - ETHERTYPE
     - shadow
     - 0x88B5
     - bits 15:0
   * - 0x120, 0x124
     - MAC_DA_LO, MAC_DA_HI
     - shadow
     - 0
     - transmit destination, HI holds bits 47:32
   * - 0x128, 0x12C
     - MAC_SA_LO, MAC_SA_HI
     - shadow
     - 0
     - transmit source
   * - 0x130
     - UL_TX_OPEN
     - shadow
     - 0
     - ns after ``S(n)``
   * - 0x134
     - PACER_RATE
     - shadow
     - 625
     - 1/16 byte per cycle, bits 15:0
   * - 0x138
     - PACER_OVERHEAD
     - shadow
     - 24
     - bytes per packet, bits 7:0
   * - 0x140 + 4i
     - SYM_OFFSET[i], i = 0 to 13
     - shadow
     - normal CP, below
     - ns from the slot start
   * - 0x180 + 4s
     - UL_DEADLINE[s], s = 0 to 15
     - shadow
     - 50000
     - ns after ``S(n)``
   * - 0x200 + a
     - active copy of shadow ``0x100 + a``
     - RO
     - as the shadow
     - the set in use
   * - 0x300 + 4c
     - counter ``c``
     - RC
     - 0
     - counter table below

The reset offsets are those of 30 kHz normal cyclic prefix in whole ns: 0,
36198, 71875, 107552, 143229, 178906, 214583, 250260, 285937, 321614, 357291,
392968, 428645 and 464322.

A read or write of an address not in the map, or a write to a read-only
register, is answered with ``PSLVERR`` and has no effect. Counters are not
read-only in this sense: a write clears them without an error. ``IRQ_STATUS`` bits
are cleared by writing 1. ``CTRL.COMMIT`` is write-one. Writing ``CTRL`` with
``COMMIT`` set and ``ENABLE`` changed applies the enable first.

Counters are 32 bits and saturate at 0xFFFFFFFF. A write of any value to a
counter clears it (``pstrb_i`` is not looked at). An event counted in the
cycle of the clearing write is kept, so the counter then reads the number of
events of that cycle.

.. list-table:: Counters
   :header-rows: 1

   * - c
     - address
     - name
     - counts
   * - 0
     - 0x300
     - RX_FRAMES
     - frames received
   * - 1
     - 0x304
     - RX_ACCEPT_U
     - DL U-plane packets accepted
   * - 2
     - 0x308
     - RX_ACCEPT_C
     - C-plane descriptors stored
   * - 3
     - 0x30C
     - RX_MALFORMED
     - malformed frames
   * - 4
     - 0x310
     - RX_EARLY
     - early frames
   * - 5
     - 0x314
     - RX_LATE
     - late frames
   * - 6
     - 0x318
     - RX_DUPLICATE
     - duplicate frames
   * - 7
     - 0x31C
     - RX_OUT_OF_SEQ
     - out-of-sequence frames
   * - 8
     - 0x320
     - RX_UNMATCHED
     - unmatched U-plane packets
   * - 9
     - 0x324
     - RX_CONFLICT
     - refused descriptors
   * - 10
     - 0x328
     - DL_MISSING
     - incomplete sections at prefetch
   * - 11
     - 0x32C
     - DL_UNDERRUN
     - packets cut by their slot leaving RECEIVING
   * - 12
     - 0x330
     - ABANDONED
     - abandoned symbols
   * - 13
     - 0x334
     - DL_PLAYED
     - symbols played to the end
   * - 14
     - 0x338
     - TIME_STEPS
     - time steps
   * - 15
     - 0x33C
     - UL_INCOMPLETE
     - combiner symbols discarded
   * - 16
     - 0x340
     - UL_LATE
     - UL sections dropped at a deadline
   * - 17
     - 0x344
     - UL_OVERRUN
     - UL sections dropped by an overrun
   * - 18
     - 0x348
     - UL_PACKETS
     - UL packets sent

Configuration check
~~~~~~~~~~~~~~~~~~~

The check refuses the first failing rule in this table. All times are ns, a
cycle is 3.125 ns, ``K = 12 x PRBS``, ``Tmin(j)`` is the shortest distance
from a symbol start to the start of the symbol ``j`` symbols later (offsets
taken cyclically with the slot period), and ``beats = ceil((32 + 48 x
max_pkt_prbs) / 64)``.

.. list-table:: Check codes
   :header-rows: 1

   * - code
     - rule that fails
   * - 1
     - LAYERS outside 1 to 16
   * - 2
     - PRBS outside 1 to 275
   * - 3
     - MTU outside 66 to 9,000
   * - 4
     - offsets not strictly increasing, or the last at or past SLOT_PERIOD
   * - 5
     - PREFETCH_LEAD outside 40 to 1,000
   * - 6
     - RX_LATE below ``PREFETCH_LEAD + (beats + 16) x 3.125``
   * - 7
     - RX_EARLY at or below RX_LATE
   * - 8
     - ``W(n + 3)`` before ``P(n) + (K + 3,312 + 16) x 3.125``, that is
       ``RX_EARLY > Tmin(3) - (K + 3,328) x 3.125``
   * - 9
     - more than four UL contexts, that is ``RX_EARLY + PLAYOUT_ADVANCE +
       max UL_DEADLINE >= Tmin(4)``
   * - 10
     - a full UL symbol drains slower than the shortest symbol,
       ``16 x (L x PRBS x 48 + packets x (32 + PACER_OVERHEAD)) / PACER_RATE x
       3.125 > Tmin(1)`` with ``packets = L x ceil(PRBS / max_pkt_prbs)``
   * - 11
     - ``K x 3.125 + PREFETCH_LEAD > Tmin(1)``

Concurrent requests
-------------------

.. list-table:: Requests that meet on one resource
   :header-rows: 1

   * - case
     - outcome
   * - APB write clears a counter in the cycle it counts
     - the event is kept, the counter reads the count of that cycle
   * - commit while a check runs, or while a checked set waits
     - ``PSLVERR``, nothing changes
   * - shadow write during a commit
     - ``PSLVERR``, the shadow keeps its value
   * - time step while a set waits for its slot boundary
     - the set stays pending and applies at the first slot boundary after
       the new alignment
   * - time step during a clear
     - the clear goes on, abandoned slots start their own clear in parallel
   * - C-plane write and U-plane lookup of one entry in consecutive cycles
     - decided in arrival order, the U-plane sees the descriptor
   * - two U-plane packets of one section back to back
     - decided in arrival order, each sees the other's next PRB
   * - window close in the cycle of a frame's first beat
     - late
   * - window open in the cycle of a frame's first beat
     - in the window
   * - abandon or time step between a frame's first beat and its table lookup
     - U-plane unmatched, C-plane conflict
   * - prefetch while a packet of the symbol is still arriving
     - the rest of the packet is discarded and counted as underrun
   * - ENABLE cleared and COMMIT set in one write
     - the schedule stops, then the set applies at once if it passes
