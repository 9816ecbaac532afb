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
- ``K = 12 x PRBs`` is the number of REs of a symbol, at most ``12 x
  MAX_PRB_P``.
- ``MAX_PRB_P`` is the parameter of ``mfh_top`` that sizes both buffers, 275
  in the full build and 64 in the layout build. It bounds PRBS through check
  code 2 and the reset value of ``CARRIER``.
- ``CLEAR = 16 x ceil(12 x MAX_PRB_P / 16)`` is the time in cycles to clear one
  DL slot, 3,312 at 275 PRBs and 768 at 64.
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
     - 1 in every cycle
   * - ``pready_o``
     - 0
     - 1 in every cycle (no wait states)
   * - ``irq_o``
     - 0
     - from the interrupt registers

Reset returns every register to its reset value in the register map, clears
every counter, forgets every sequence number, descriptor and symbol, and
puts every DL slot into CLEAR. The three DL slots are then cleared in
parallel. With the first cycle after reset as cycle 0, the DL slots are FREE
from cycle ``CLEAR`` and ``STATUS.READY`` reads 1 from cycle ``CLEAR + 1``. A
slot that enters CLEAR in cycle ``c`` is FREE from cycle ``c + CLEAR``.
``CTRL.ENABLE`` is 0 after reset, so the timebase schedules nothing until
software sets it. A frame whose beats straddle the
reset is not recognised. The first beat taken after reset starts a new frame.
Reset also frees every UL context and slot, ends a UL frame on the transmit
port at once without a last beat, empties the pacer's bucket and sets every
stream's egress sequence to 0. A time-sync core placed between the transmit
port and the MAC sees this reset on its ``s_axis_rst_ni`` and ends such a
frame towards the MAC with a last beat that has the discard bit set (Time-sync
core interface specification, Transmit merge). A combiner beat in the first cycle after reset
is taken, and one with ``comb_first_i`` starts a symbol.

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

``pre_first_o``, ``pre_last_o`` and ``pre_abort_o`` are 0 in every cycle
without ``pre_valid_o``.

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
     - 0 only in reset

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
     - byte strobes, honoured on RW and shadow registers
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
ones in ``s_axis_tkeep_i`` on its last beat, wherever in the beat they are.
``tkeep`` of the other beats is not looked at. A last beat may carry no bytes
(``tkeep`` all zero), as AXI4-Stream allows. A U-plane frame whose length is a
whole number of beats (a PRB count of 2 mod 4) can therefore end on one more
beat that is empty, and it is accepted like the same frame without it. A
header-only frame that ends on an empty beat is at least 64 bytes long and
therefore malformed.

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
The configuration check leaves room for PTP time that runs up to 1,953 ppm
faster than ``clk_i`` (see Configuration check).

``time_ns_i`` and ``time_step_i`` are not sampled in reset, so the block time
is 0 in cycles 0 to 5 after reset and follows ``time_ns_i`` from cycle 6, and
the first possible step cycle is cycle 6. ``CTRL.ENABLE`` must not be set in
cycles 0 to 4 after reset, because the enable would take a ``T_a`` of 0 and
schedule symbols near time zero.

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

Software sets ``CTRL.ENABLE``. With ``w`` the APB access cycle of that
write, the timebase takes the block time ``T_a`` of cycle ``w + 1``, and the
schedule runs from cycle ``w + 2``, the first in which ``STATUS.RUNNING``
reads 1. The timebase then aligns itself for exactly 256 cycles, ``w + 2`` to
``w + 257``, and no instant fires during them. The first symbol it schedules
is the first one with ``W(n) >= T_a + 11,000 ns``. Earlier symbols are neither
scheduled nor counted. From there it schedules every symbol in order. A
write that leaves ``ENABLE`` at 1 while the schedule runs neither stops nor
aligns it again.

A time step with its step cycle in ``w + 2`` or later is a step of the running
schedule (see Time step). A step in ``w + 2`` takes over the enable's
alignment, with ``T_a`` the block time of the step cycle, the same 256 cycles
and no abandon. A step in ``w + 3`` or later aligns again from its own step
cycle. A step in ``w + 1`` or earlier falls on the stopped schedule, and the
enable takes the block time after it.

Clearing ``CTRL.ENABLE`` in APB access cycle ``w`` stops the schedule, and
``STATUS.RUNNING`` reads 0 from cycle ``w + 2``. That cycle is the abandon
cycle of the stop, and the downlink does in it what a time step does in its
step cycle (see Time step), with three differences. ``TIME_STEPS`` and
``IRQ_STATUS.TIME_STEP`` do not count it, the stop itself counts no symbol as
skipped, and the timebase does not align again until ``CTRL.ENABLE`` is set.
The symbols skipped by a step before the stop are still counted (see Time
step).

The configuration of a symbol is the active set at the moment the timebase
generated the first symbol of its slot. A committed set therefore takes effect
at a slot boundary, every symbol of one slot uses one set, and
``APPLIED_SLOT`` reports the first slot number (low 32 bits) that uses the
newest set. After an enable it reports the first slot scheduled, also when a
time step comes before that slot. A set applied at once while the schedule
is stopped leaves ``APPLIED_SLOT`` unchanged until the next enable. The
timebase generates symbols at most
eight ahead of the oldest symbol whose symbol start has not been reached.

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
- Slot. A symbol whose window opens in cycle ``w`` gets no slot when the DL
  slot at the ring pointer is not FREE in cycle ``w - 1``. Its packets are
  then late.
- Play-out. A symbol whose prefetch cycle comes at or before the cycle of
  the last beat of the previous play-out is abandoned at its prefetch, and
  its slot goes to CLEAR.

Time step
~~~~~~~~~

The step cycle is the abandon cycle ``A`` of the step. Every symbol that
holds a DL slot in cycle ``A - 1`` (RECEIVING or PLAYING) is abandoned and
counts once in ``ABANDONED``. A symbol whose window opened without a slot was
counted at its window open and is not counted again. Every such slot goes to
CLEAR in cycle ``A``, and the abandoned slots are cleared in parallel, each
FREE from cycle ``A + CLEAR``. Sections of a symbol abandoned before its
prefetch are not counted in ``DL_MISSING``. Scheduled symbols whose window had not opened are
dropped without being counted, and no instant at or after ``A`` of a symbol
scheduled before it is acted on.

The precoder port sees the abandon as follows.

- A play-out in progress sends the beat of cycle ``A`` with ``pre_last_o``
  and ``pre_abort_o`` set and no beat after it. This holds even when that
  beat carries RE ``K - 1``, and the symbol then counts in ``ABANDONED`` and
  not in ``DL_PLAYED``.
- A symbol whose last beat left in cycle ``A - 1`` or earlier has completed.
  It counts in ``DL_PLAYED`` and is not abandoned.
- A symbol in prefetch sends nothing, and so does a symbol whose play-out
  instant is ``A``.

The timebase then aligns again at ``T_a``, the block time of the step cycle,
for exactly 256 cycles, ``A`` to ``A + 255``. The first symbol scheduled is the
first with ``W(n) >= T_a + 11,000 ns``, by which time every DL slot is FREE
again. Symbols with ``T_a <= W(n) < T_a + 11,000 ns`` are skipped and counted
as abandoned. They are the symbols the schedule would have had, each with the
set of its own slot (see Scheduling). When a set waits at the step, it takes
the first slot that starts at or after ``T_a``, so the skipped symbols of that
slot and later ones are those of the new set, and those of a slot that began
before ``T_a`` are those of the old set.

``TIME_STEPS`` counts every step, and ``IRQ_STATUS.TIME_STEP`` is set. A step
whose step cycle comes after the abandon cycle of a stop, and before cycle
``w + 2`` of the next enable, falls on the stopped schedule. It is counted and
otherwise ignored. A step whose step cycle is the abandon cycle of a stop is
acted on, and its skipped symbols count.

Under the counting rule of Row writes, a step and a stop count as events of
these cycles. ``A_s`` is the abandon cycle of a stop.

.. list-table:: Event cycles of a step and a stop
   :header-rows: 1

   * - count
     - event cycle
   * - ``ABANDONED``, symbols abandoned by a step
     - ``A - 2``
   * - ``ABANDONED``, symbols abandoned by a stop
     - ``A_s - 2``
   * - ``TIME_STEPS``
     - ``A - 1``
   * - ``ABANDONED``, skipped symbols of a step
     - ``A + 255`` for the first six, and six more in each later cycle

The skipped symbols are counted together at the end of the alignment, so
their cycle does not depend on how far the timebase has got. A stop with
``A_s >= A`` does not change their number or their cycle, even when it comes
before the timebase has reached them. The timebase then goes on walking the
skip window without scheduling anything. A new alignment that starts before
the count drops it, and no skipped symbol of the earlier step is counted.
That is a later step with its step cycle at or before ``A + 256``, or
``CTRL.ENABLE`` set again with its APB access cycle at or before ``A + 253``.
A new alignment after that leaves the count as it was.

One case has no fixed count. When a set becomes active while the schedule is
stopped and before ``A + 255`` (a set that waited at the stop, or one whose
check passes after it), the timebase walks the rest of the skip window with
that set, so the number of skipped symbols counted is not specified.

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
2. Window. The window of a symbol with a DL slot is open from ``W(n)``
   until ``C(n)``, and it also closes in the cycle its slot leaves
   RECEIVING. A frame whose symbol has no open window in the cycle of its
   first beat is early when the schedule is stopped or aligning in that
   cycle, whatever its symbol. Otherwise it is early if its symbol is at or
   after the next symbol whose window has not yet opened, and late if not.
   After an alignment the next such symbol is the first one scheduled, so
   frames of older symbols, the skipped ones included, are late.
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

Check 1 uses the EtherType and MTU of the set active in the cycle after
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
differs from ``32 + 48 x count``, the frame's outcome becomes malformed,
whatever its header decided, and the rows it had already written stay. Its
last beat is not written. The section's received count and next PRB keep the
update made on the header, as for an accepted packet. Beats past the expected
count are not written.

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

A DL frame is decided over several cycles, and its symbol's slot can leave
RECEIVING in the meantime, at the prefetch or at an abandon. With the frame's
first beat in cycle ``t`` and the slot leaving in cycle ``c``, the outcome is
as follows.

- ``c <= t``. The window is closed, and check 2 decides.
- ``t + 1 <= c <= t + 4``. Checks 1 to 4 are made as usual, and the sequence
  state is updated. A frame that passes them is unmatched (``RX_UNMATCHED``)
  if it is a U-plane packet and a conflict (``RX_CONFLICT``) if it is a DL
  C-plane frame. The frame writes no rows and is not an underrun.
- ``c >= t + 5``. The frame is decided as if the slot had stayed. An accepted
  U-plane packet then loses its beats and counts in ``DL_UNDERRUN`` as stated
  under Row writes, and it still counts in ``RX_ACCEPT_U`` when its last beat
  comes with the right length. With ``c <= t + 8`` even its first beat is
  lost, so it writes no rows.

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
count))``. A beat taken in cycle ``t_m`` is checked against its slot in cycle
``t_m + 5`` and reaches the banks in cycle ``t_m + 8``. It is written only if
the slot is RECEIVING in cycle ``t_m + 8``.

A beat is one that the packet would write when it has a lane in the packet's
range and is not a last beat that fails the length check. A beat not yet
checked in cycle ``c`` (taken after ``c - 5``, or not taken yet) counts as one
it would write when its place in the packet holds REs of the range, because
its length is not known then. When the slot leaves RECEIVING in cycle ``c``,
whatever took it (prefetch, abandon or time step), every beat the packet
would write with ``t_m + 8 >= c`` is lost. A packet that loses any beat
counts exactly once in ``DL_UNDERRUN``, in one of two cycles.

- In cycle ``c``, when a beat that it would write is checked in cycle ``c`` or
  later (``t_m >= c - 5`` or not taken yet). This includes a packet whose
  tail the MAC holds back with ``s_axis_tvalid_i`` low, even if the tail
  never comes.
- Otherwise in cycle ``t_m + 8`` of its first lost beat, which lies between
  ``c`` and ``c + 2``.

The counter counts an event of cycle ``X`` at the end of cycle ``X + 1``, so
an APB read from cycle ``X + 2`` on sees it. No beat of the packet is written
from cycle ``c`` on, even after the slot has been given to another symbol.

Play-out
~~~~~~~~

At ``F(n)`` the slot of symbol ``n`` becomes PLAYING. In cycle ``P(n)`` the
first beat leaves with ``pre_first_o`` set, carrying RE 0 of every layer,
and one beat follows in every cycle until RE ``K - 1``, which carries
``pre_last_o``. ``K`` and ``L`` are the symbol's own snapshot. Lanes of layers
at or above ``L``, and every RE where no accepted packet wrote, are zero,
because every DL slot is cleared whole after use. A played slot enters CLEAR
in the cycle of its last precoder beat. ``DL_PLAYED`` counts
symbols whose last beat left without an abort.

A symbol that has no slot sends nothing. Its abandonment is counted at its
window open. A symbol abandoned at its own prefetch by the play-out rule is
counted in ``ABANDONED`` only, and its sections are not counted as missing.
The DL slot ring pointer advances only when a slot is allocated.

Uplink
------

The uplink takes symbols column by column from the combiner into the UL
buffer, and sends each described section back to the MAC as one-layer
packets once its symbol is complete.

Contexts and descriptors
~~~~~~~~~~~~~~~~~~~~~~~~

Each symbol that gets a DL slot at its window open also gets one of four UL
contexts. The context records ``S(n)``, the symbol number and the symbol's
snapshot (``L`` and ``PRBS``), and holds 64 descriptor entries, one per
``{stream, section[1:0]}``, as on the downlink. A symbol whose window opens
while all four UL contexts are live gets none. Its downlink is not affected.
Checks 9 and 14 of the configuration check keep a passed set, and the
changeover between two passed sets, from needing a fifth.

A UL C-plane frame that passes checks 1 to 4 is stored in the context of its
symbol when its entry is free (``RX_ACCEPT_C``). It is a conflict
(``RX_CONFLICT``) when the entry is occupied or the symbol has no UL context.
With the frame's first beat in cycle ``t``, it is decided in cycle ``t + 3``,
so it is a conflict when its context is freed in that cycle or earlier.
A descriptor holds the section id, start PRB and PRB count. A descriptor
stored while its symbol fills or is pending is sent with the others.

A context is freed when its symbol has been drained, when the symbol is
discarded as incomplete, when its slot is taken by an overrun, when a time
step or a cleared ``CTRL.ENABLE`` abandons the schedule, and at the latest at
its expiry instant ``E(n) = S(n) + max(UL_DEADLINE)``. The maximum is taken
over the table of the set that is active five cycles before the cycle in
which the window opens, and ``E(n)`` stays fixed from then on. At expiry
every section with a packet not yet started counts once in ``UL_LATE``.

A context is freed in cycle ``f`` when it is live in ``f`` and gone from
``f + 1``. At expiry ``f`` is the cycle before the one in which ``E(n)`` is
reached. Every context that falls due in a cycle is freed in that cycle,
however many expire, drain or are dropped with it. A symbol ended by a first
beat in cycle ``b``, whether it is found incomplete or dropped by an overrun,
has its context freed in cycle ``b + 1``.

The UL context of a symbol that the play-out rule abandons at its prefetch
stays live, because that rule concerns the downlink only. A time step frees
every UL context and releases every UL slot so that both are free in the
step cycle, and a cleared ``CTRL.ENABLE`` does the same in the abandon cycle
of the stop. Every section of those contexts with a packet not yet started
counts once in ``UL_LATE``, as at expiry, whether or not its symbol counts
in ``ABANDONED``. A symbol whose downlink has already played is not
abandoned, yet its unsent sections are lost, so ``UL_LATE`` is where they
show.

Combiner intake
~~~~~~~~~~~~~~~

``comb_ready_o`` is 0 in reset and 1 in every cycle after it. The combiner
cannot be stalled, and a beat with ``comb_valid_i`` low is ignored.

- A beat with ``comb_first_i`` starts symbol ``comb_symbol_i`` as column
  ``k = 0``. Each later beat is the next column. The symbol is complete after
  exactly ``K = 12 x PRBS`` columns, with ``PRBS`` from its context.
- The first beat looks up the context of ``comb_symbol_i``. With no live
  context, or one whose symbol has already started filling or has expired,
  the whole symbol is discarded and counts once in ``UL_INCOMPLETE``. Such a
  symbol takes no slot, so it neither overruns a pending symbol nor counts
  as the previous symbol for the choice of slot.
- A symbol is written into the next UL slot. When the previous symbol was
  left incomplete, that is its own slot. Otherwise it is the slot after the
  last one filled, in ring order.
- When that slot still holds an older symbol (the combiner started symbol
  ``n + 2`` while ``n`` is not drained), the older symbol is dropped. Its
  slot is released in the cycle after the first beat. Each of its sections
  with a packet not yet started counts once in ``UL_OVERRUN``, and its
  context is freed. A first beat in the cycle in which the older context is
  freed at expiry drops nothing, because expiry comes first (Concurrent
  requests).
- A first beat that comes before the ``K``-th column of the symbol filling
  makes that symbol incomplete. It is discarded, counts once in
  ``UL_INCOMPLETE``, its context is freed, and the new symbol fills the same
  slot. This holds whatever the new symbol number is, so a repeated number
  ends the filling symbol and is then itself discarded for want of a context
  (two counts).
- Beats after the ``K``-th column are discarded. A symbol that receives any
  counts once in ``UL_INCOMPLETE``, and it is sent as normal.
- A symbol whose context is freed while it fills (expiry, time step or a
  cleared ``CTRL.ENABLE``) is discarded with its remaining beats and counts
  once in ``UL_INCOMPLETE``.

Beats without ``comb_first_i`` before the first symbol after reset are
ignored and not counted. With its ``K``-th column taken in cycle ``k``, the
symbol is complete in cycle ``k + 3``. A context freed in that cycle or
earlier finds it filling. A complete symbol without descriptors by then is
drained, and its context freed, in cycle ``k + 4``.

Lanes of layers at or above ``L`` are stored but never read.

Scheduling
~~~~~~~~~~

A complete symbol is pending until every one of its sections has been sent or
dropped. At most two symbols are pending, one per UL slot. The sections of one
symbol and one stream form a class with the deadline

- ``D(n, s) = S(n) + UL_DEADLINE[s]``

taken from the table of the active set. A class is eligible while its symbol
is complete, the block time is at or past ``S(n) + UL_TX_OPEN`` and it has
sections left. The scheduler starts packets one at a time. Each packet comes
from the eligible class with the earliest deadline, ties going to the older
symbol and then to the lower stream. Inside a class, sections go in entry
order (``section[1:0]`` ascending), and a section is sent as packets of
``max_pkt_prbs`` PRBs from its start PRB, the last one taking the rest.
``max_pkt_prbs`` is that of the active set when each packet starts.

A packet of ``count`` PRBs is a frame of ``32 + 48 x count`` bytes and
``beats = ceil((32 + 48 x count) / 64)`` beats. Beat ``m`` carries REs ``k =
12 x start - 8 + 16 m + i`` of layer ``stream`` in lane ``i``, for the lanes
inside the packet's range. Lanes 0 to 7 of beat 0 hold the header, and every
byte outside ``tkeep`` is zero.

A packet starts in cycle ``t`` (block time ``T``) only when all of these hold.

- Its class is the one chosen above.
- ``T >= S(n) + UL_TX_OPEN``.
- ``T + ceil((UL_START_LAT + beats - 1) x 3.125) <= D(n, s)``, so its last
  beat can leave by the deadline when ``m_axis_tready_i`` stays high. A
  packet that fails this is dropped with the rest of its section, which
  counts once in ``UL_LATE``, and the next section is taken.
- The pacer holds the packet's charge.
- The previous packet has issued its last buffer read.

``UL_START_LAT`` is 8 cycles. With ``m_axis_tready_i`` high since the start,
the packet's first beat is offered in cycle ``t + 8`` and one beat follows
every cycle. Back-to-back packets leave with no idle cycle between them when
the pacer allows, across sections, classes and symbols as well, except for
the pauses below.

The scheduler reads each section's descriptor ahead of its packets, at most
one read in every second cycle and none in a cycle in which a UL C-plane
frame is looked up in the UL contexts (``st_req`` with ``ul`` set, Uplink
unit interfaces). Where single-packet sections of one or two PRBs start
every second cycle, each such lookup can therefore delay a start by one
cycle. A new MTU holds starts for two cycles, in which the packet offered
is resized. A section dropped at its deadline holds starts for two cycles.

Starts also pause while the scheduler gives back the sections it has taken
and chooses afresh. It does so in three cases only.

- A symbol with sections taken loses its context (freed by expiry, an
  overrun, a time step or a cleared ``CTRL.ENABLE``) in cycle ``f``. No
  packet starts in cycles ``f + 1`` to ``f + 11``.
- A set with another deadline table becomes active in cycle ``a``. No packet
  starts in cycles ``a`` to ``a + 27``.
- The sections kept through a reorder (below) are given back in cycle ``g``.
  No packet starts in cycles ``g`` to ``g + 10``.

A pause is thus at most 11 cycles, or 28 after a new deadline table. Each UL
C-plane lookup in a pause can lengthen it by one cycle, as above, and a
symbol that turns eligible during it by up to two. A symbol that drains has
no sections taken and causes no pause.

A symbol that turns eligible with a class ahead of the sections already
taken does not pause starts. Those sections go first while its classes are
taken, and any of them that has not ended by the 16th cycle after the change
is given back in that cycle.

The scheduler sees a change of eligibility, of a context or of the deadline
table within ``UL_CHOICE_LAT = 16`` cycles. The order of two packets is free
when either class changed eligibility within 16 cycles before the first one's
start, and so is the order in the 16 cycles after a set with another deadline
table becomes active. Every other order is as stated.

A symbol is drained when all its sections are sent or dropped and the last
read of its last packet has left the buffer. Its slot and context are then
freed.

Pacer
~~~~~

The bucket ``b`` counts 1/16 bytes. It is 0 in the first cycle after reset
and follows ``b(t + 1) = min(cap, b(t) + PACER_RATE - charge taken in t)``,
with the cap at the charge of one largest packet, ``16 x (32 + 48 x
max_pkt_prbs + PACER_OVERHEAD)``. A packet's charge is ``16 x (32 + 48 x
count + PACER_OVERHEAD)``. A packet starts in cycle ``t`` only when ``b(t) +
PACER_RATE`` holds its whole charge, so a start may spend the gain of its own
cycle. The bucket never goes negative, so the bytes of
packets started in any window of ``T`` cycles are at most ``PACER_RATE x T /
16`` plus the bytes of one largest packet's charge. ``PACER_RATE``,
``PACER_OVERHEAD`` and the cap come from the active set, and a bucket above
a lowered cap is cut to it in the next cycle.

The bound holds for packet starts. With ``m_axis_tready_i`` high, the first
beat of every frame is offered exactly ``UL_START_LAT`` cycles after its
start, so the frames whose first beat is offered in a window obey the same
bound. A packet starts only while at most ``UL_START_LAT`` beats of earlier
frames wait to be taken. A MAC that holds ``m_axis_tready_i`` low delays
frames already started, and when it takes them again back to back a window
can carry the rest of one frame and those ``UL_START_LAT`` beats beyond the
bound, that is at most one largest frame plus 512 bytes.

Egress frames
~~~~~~~~~~~~~

The framer writes ``MAC_DA``, ``MAC_SA`` and ``ETHERTYPE`` of the set active in
the packet's start cycle, message type 0x04, the stream, the symbol number, the section id, the
packet's own start PRB and PRB count, a sequence number and zero reserved
bytes. Each stream has its own 16-bit sequence, 0 after reset, which rises
by one for every frame of the stream, killed frames included, and wraps.

The transmit port follows AXI4-Stream. ``m_axis_tready_i`` may be low in any
cycle. A beat is held with its data until it is taken, and no beat is lost or
repeated. ``m_axis_tkeep_o`` is all ones except on the last beat, where it
covers the frame's last bytes from byte 0.

A frame is killed when its slot is released before the frame's last buffer
read has reached the banks, two cycles after the read is issued. The release
may come from an overrun, from its context's expiry, from a time step or from
a cleared ``CTRL.ENABLE``. The frame is killed from the cycle of the release,
and a frame that starts in that cycle is killed at once. A drained slot is
released only after its last read has reached the banks, so draining never
kills a frame. A killed frame keeps its
header, length and sequence number, reads nothing more from the buffer, and
ends with ``m_axis_tuser_o`` set on its last beat. Each of its payload beats
carries either its own data or zero. Killed frames count in ``UL_KILLED``,
the others in ``UL_PACKETS`` and ``UL_BYTES`` when their last beat is taken.

Line-rate figure
~~~~~~~~~~~~~~~~

The drain time of a symbol is measured with ``m_axis_tready_i`` high, from
the cycle the first beat of its first packet is offered to the cycle the last
beat of its last packet is taken, both included. This window holds every
byte of the symbol. For 16 layers by 275 PRBs at ``PACER_RATE = 625`` the
target is 1.05 times the line time of 211,200 bytes, that is 17.74 us or
at most 5,677 cycles.

Registers
---------

Configuration registers are shadows. Software writes them and then sets
``CTRL.COMMIT``. The configuration check runs on the shadow set. When it
passes, the set becomes active at the next slot boundary of the timebase,
``APPLIED_SLOT`` reports the first slot that uses it, and
``IRQ_STATUS.APPLIED`` is set. A set that becomes active is in use from the
cycle in which ``IRQ_STATUS.APPLIED`` first reads 1. When the schedule is
stopped a passed set becomes active at once. When the check fails, the active
set is kept, ``CHECK_CODE`` says why, and ``IRQ_STATUS.REFUSED`` is set.
``CHECK_CODE`` keeps the code of the last refusal when a later set passes.

From the write that sets ``COMMIT`` until the set is active or refused,
``STATUS.BUSY`` is 1, and a write to any shadow register or a second
``COMMIT`` gets ``PSLVERR`` and changes nothing. The set that becomes active is
exactly the set that was checked.

The check of a set that passes takes 204 cycles, and a refusal never takes
longer. With ``w`` the APB access cycle of the write that sets ``COMMIT``, a
passed set is active from cycle ``w + 204`` when the schedule is stopped. When
it runs, the set waits from cycle ``w + 204`` and takes effect at a later slot
boundary as described under Scheduling. A refused set has its
code in ``CHECK_CODE``, ``IRQ_STATUS.REFUSED`` set and ``STATUS.BUSY`` at 0
from cycle ``w + 204`` at the latest. These cycles do not depend on the
schedule, so they are the same whether it runs, is stopped or has just taken
a time step.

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
       READY (initial clear done, 1 from cycle ``CLEAR + 1`` after reset)
   * - 0x00C
     - APPLIED_SLOT
     - RO
     - 0
     - first slot number using the newest active set
   * - 0x010
     - IRQ_STATUS
     - W1C
     - 0
     - bit 0 APPLIED, bit 1 REFUSED, bit 2 TIME_STEP, bit 3 UL_LATE, bit 4
       UL_OVERRUN, bit 5 UL_INCOMPLETE, each set in the cycle its counter
       counts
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
     - 0x00100000 + ``MAX_PRB_P`` (0x00100113, 0x00100040 at 64)
     - bits 8:0 PRBS (``MAX_PRB_P``), bits 20:16 LAYERS (16)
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
     - RO, cleared by a write
     - 0
     - counter table below

The reset offsets are those of 30 kHz normal cyclic prefix in whole ns: 0,
36198, 71875, 107552, 143229, 178906, 214583, 250260, 285937, 321614, 357291,
392968, 428645 and 464322.

A read or write of an address not in the map, or a write to a read-only
register, is answered with ``PSLVERR`` and has no effect. Counters are not
read-only in this sense: a write clears them without an error. Bits outside
the named fields read 0 and ignore writes. ``IRQ_STATUS`` bits
are cleared by writing 1 (with ``pstrb_i[0]`` set), and an event in the cycle
of the clearing write keeps its bit set. ``CTRL.COMMIT`` is write-one. Writing ``CTRL`` with
``COMMIT`` set and ``ENABLE`` changed applies the enable first.

Counters are 32 bits and saturate at 0xFFFFFFFF. A read leaves them. A write
of any value to a counter clears it (``pstrb_i`` is not looked at). An event
counted in the cycle of the clearing write is kept, so the counter then reads
the number of events of that cycle.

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
     - combiner symbols discarded, or given beats past their ``K``-th
   * - 16
     - 0x340
     - UL_LATE
     - UL sections dropped at a deadline, at their context's expiry, or when
       a time step or a cleared ``CTRL.ENABLE`` frees their context
   * - 17
     - 0x344
     - UL_OVERRUN
     - UL sections dropped by an overrun
   * - 18
     - 0x348
     - UL_PACKETS
     - UL frames sent whole, counted when their last beat is taken
   * - 19
     - 0x34C
     - UL_BYTES
     - bytes of the frames in UL_PACKETS, header included
   * - 20
     - 0x350
     - UL_KILLED
     - UL frames ended with ``m_axis_tuser_o``

Configuration check
~~~~~~~~~~~~~~~~~~~

The check refuses the first failing rule in this table. All times are ns.
Every rule that compares a number of ``clk_i`` cycles with PTP time counts a
cycle as ``c = 3.125 x 513 / 512`` ns, that is ``3.125 x (1 + 2^-9)`` ns,
exactly and without rounding except where a ceil is written. A set that
passes then plays and drains as specified while PTP time runs up to 1,953 ppm
faster than ``clk_i``, which covers the largest ``RATE_LIMIT`` of 1,000 ppm of
the time-sync core. PTP time that runs slower than ``clk_i`` only adds cycles
to every interval, so no rule needs a margin for it.

``K = 12 x PRBS``, ``Tmin(j)`` is the shortest distance
from a symbol start to the start of the symbol ``j`` symbols later (offsets
taken cyclically with the slot period), and ``beats = ceil((32 + 48 x
max_pkt_prbs) / 64)``. The rows are in check order. Code 12 is checked with
the range rules, ahead of code 10, so code 10 never sees a zero
``PACER_RATE``.

.. list-table:: Check codes
   :header-rows: 1

   * - code
     - rule that fails
   * - 1
     - LAYERS outside 1 to 16
   * - 2
     - PRBS outside 1 to ``MAX_PRB_P``
   * - 3
     - MTU outside 66 to 9,000
   * - 12
     - PACER_RATE outside 1 to 625 (100 Gb/s)
   * - 4
     - offsets not strictly increasing, or the last at or past SLOT_PERIOD
   * - 5
     - PREFETCH_LEAD outside 40 to 1,000
   * - 6
     - RX_LATE below ``PREFETCH_LEAD + (beats + 16) x c``
   * - 7
     - RX_EARLY at or below RX_LATE
   * - 8
     - ``W(n + 3)`` before ``P(n) + (K + CLEAR + 16) x c``, that is
       ``RX_EARLY > Tmin(3) - (K + CLEAR + 16) x c``
   * - 9
     - more than four UL contexts, or an expiry less than 10 ns ahead of the
       window open four symbols later, that is ``RX_EARLY + PLAYOUT_ADVANCE +
       max UL_DEADLINE + 10 >= Tmin(4)``. The margin keeps an expiry out of
       that window's open cycle.
   * - 10
     - a full UL symbol drains slower than the shortest symbol,
       ``16 x (L x PRBS x 48 + packets x (32 + PACER_OVERHEAD)) / PACER_RATE x
       c > Tmin(1)`` with ``packets = L x ceil(PRBS / max_pkt_prbs)``
   * - 11
     - ``K x c + PREFETCH_LEAD > Tmin(1)``
   * - 13
     - a largest packet of some stream can never start before its deadline,
       ``UL_TX_OPEN + ceil((UL_START_LAT + beats - 1) x c) > min
       UL_DEADLINE``
   * - 14
     - rule 9 fails across the changeover from the active set, that is
       ``X + D + 10 >= T``. ``X`` is the larger ``RX_EARLY +
       PLAYOUT_ADVANCE`` of the two sets, ``D`` the largest ``UL_DEADLINE``
       of both tables, and ``T`` the smallest of ``Tmin(4)`` of either set
       and ``SLOT_PERIOD' - SYM_OFFSET'[i] + SYM_OFFSET[i - 10]`` for ``i =
       10`` to 13, where primes mark the active set. Code 14 is given only
       when the set passes every other rule and ``STATUS.RUNNING`` is 1 in
       the cycle the check ends. A set that applies at once meets no live
       context.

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
     - the set stays pending and applies to the first slot that starts at or
       after ``T_a``, the block time of the step cycle. Symbols scheduled or
       skipped in a slot that began before ``T_a`` keep the old set
   * - ``CTRL.ENABLE`` cleared during the alignment of a step
     - the skipped symbols of the step count as in a running schedule, as
       events of ``A + 255``
   * - time step, or ``CTRL.ENABLE`` set, during the alignment of a step
     - the new alignment drops the skipped symbols of the earlier step when it
       starts before their count (see Time step)
   * - time step in cycle ``w + 2`` or ``w + 3`` of an enable
     - a step of the running schedule. The alignment uses ``T_a`` of the step
       cycle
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
   * - DL slot leaves RECEIVING 1 to 4 cycles after a frame's first beat
     - U-plane unmatched, DL C-plane conflict, no rows written
   * - DL slot leaves RECEIVING 5 or more cycles after a frame's first beat
     - decided as usual, an accepted packet loses the beats that reach the
       banks from then on (Row writes)
   * - prefetch or abandon while a packet of the symbol is still arriving,
       or held back by the MAC
     - the rest of the packet is discarded and counted once as underrun, in
       the cycle given under Row writes
   * - abandon in the cycle of a symbol's last precoder beat
     - the beat goes out with ``pre_abort_o``, the symbol counts as
       abandoned, not as played
   * - ENABLE cleared during a play-out
     - the beat of the abandon cycle ``w + 2`` is the last, with
       ``pre_abort_o``
   * - abandon in the cycle of a prefetch that the play-out rule refuses
     - the refusal is not made, and the symbol counts once in
       ``ABANDONED``, with the slot the abandon takes
   * - frame during the 256 alignment cycles after an enable or a time step
     - early, whatever its symbol
   * - ENABLE cleared and COMMIT set in one write
     - the schedule stops, then the set applies at once if it passes
   * - combiner first beat for a slot whose frame is on the wire
     - the older symbol is dropped, the frame is killed
   * - context expiry in the cycle its symbol's last packet starts
     - the packet is killed at once, its section is not counted late
   * - combiner first beat and the K-th column of the symbol filling in one
       cycle
     - not possible, one beat per cycle
   * - overrun and the scheduler's start of a packet of the dropped symbol in
       one cycle
     - the packet is killed at once
   * - UL C-plane descriptor for a symbol already drained, or decided in the
       cycle its context is freed for any reason
     - the descriptor is a conflict
   * - UL context expiry and a window open in one cycle
     - the freed context is not given to that window, which then has no UL
       context unless another is free. Checks 9 and 14 keep every passed set
       from bringing the two within 10 ns of each other.
   * - combiner first beat for the slot of a pending symbol in the cycle
       that symbol's context is freed at expiry
     - expiry comes first. The older symbol's sections count in
       ``UL_LATE``, not ``UL_OVERRUN``, and its slot is released with the
       context. A first beat one cycle earlier or more is an overrun
   * - several UL contexts fall due in one cycle, by expiry, drain or an
       overrun
     - every one is freed in that cycle, and both UL slots can be released
       together

Downlink unit interfaces
------------------------

The internal interfaces below and those of the uplink are fixed in
``mfh_pkg`` and wired in ``mfh_top``. They are not visible at the block's
ports. No signal that a unit takes from another unit reaches one of its
outputs to a third unit, or back, without passing a register, so that no
path between flops crosses more than one unit boundary (``make
synth-paths``). The few gates that ``mfh_top`` keeps for itself (the
schedule stop, the DL allocation answer, the slot decode of the play-out's
release and the masking of the play-out's requests while ``ev_abandon`` is
seen) are the only logic between units. The cycles seen at the ports are
those stated above. In these tables an abandon
acts in the cycle in which ``ev_abandon`` is seen, which is the cycle before
the abandon cycle ``A`` of the schedule (``w + 1`` for a stop written in
``w``).

.. list-table::
   :header-rows: 1

   * - from, to
     - signals
     - rule
   * - timebase, DL buffer ring, section table, UL contexts
     - ``ev_dl_open``, ``ev_dl_close``, ``ev_abandon``
     - the event is seen in the cycle before its instant, and the abandon in
       the cycle before the abandon cycle. The timebase gives them from its
       registers without the stop. ``mfh_top`` raises ``ev_abandon`` and
       clears the window events' valid in every cycle in which the timebase
       is running and ``CTRL.ENABLE`` is low, which is ``w + 1`` for a write
       in ``w``
   * - DL buffer ring, section table, UL contexts
     - ``alloc_free``, ``occupancy``, ``alloc_slot``
     - from the ring's registers. ``mfh_top`` forms the allocation answer
       (open event, no abandon, ``alloc_free``) and the number of slots an
       abandon takes with the functions ``ring_alloc_ok`` and
       ``ring_abandon_count`` of ``mfh_pkg``, which the ring uses for its
       own answer
   * - timebase, play-out
     - ``ev_prefetch_next``, ``ev_playout_next``, and ``ev_abandon`` as
       ``mfh_top`` raises it
     - from registers, seen two cycles before the instant, that is one cycle
       before the event. An abandon seen with the announcement withdraws
       it. One seen in the next cycle overrides the event as usual
   * - play-out, DL buffer ring
     - ``advance``, ``release`` and their slots, ``slot_state``,
       ``slot_symbol``
     - the play-out decides its requests a cycle ahead and drives them from
       registers, so they reach the ring in the same cycles as the events
       they answer. It looks up a prefetched symbol's slot in the ring state
       of the cycle before its prefetch event. Between the two cycles only
       the play-out and an abandon change a RECEIVING slot, and checks 6 and
       7 put every window open at least ``beats + 16`` cycles before its
       prefetch. The ring ignores requests made while ``ev_abandon`` is seen
   * - play-out, DL buffer read port
     - ``rd_data_ready``, ``rd_data_valid``
     - ``rd_data_ready`` is a register. From its play-out instant a symbol
       takes a beat in every cycle, so the last load, and the release that
       comes with it, are known a cycle ahead. A first beat popped for a
       play-out that an abandon cancels in that cycle is dropped, and the
       symbol sends nothing
   * - play-out, section table and counters
     - ``play_start``, ``abandoned`` (refusal)
     - registered like the advance. ``mfh_top`` drops both while ``ev_abandon``
       is seen, because the ring's abandon then takes and counts the slot

Uplink unit interfaces
----------------------

As on the downlink, no path between flops crosses more than one unit
boundary. A packet's start cycle is therefore known to the egress and the
pacer one cycle later.

.. list-table::
   :header-rows: 1

   * - from, to
     - signals
     - rule
   * - timebase, UL contexts and UL buffer ring
     - ``ev_dl_open``, ``ev_dl_open_start`` (``S(n)``), ``ev_abandon``
     - the event is seen in the cycle before the instant, with the stop
       applied in ``mfh_top`` as on the DL. The ring takes ``ev_abandon``
       from there and not through the contexts
   * - ingress, UL contexts
     - ``st_req`` with ``ul`` set, ``st_rsp``
     - answered two cycles after the request, like the DL section table,
       which answers only DL requests
   * - UL contexts, UL buffer ring
     - alloc, advance, release, column writes
     - the contexts own every ring request except the abandon. The release
       names each slot it frees, so both slots can be released in one cycle.
       A slot turns FULL only once its ``K``-th column has reached the banks.
       The contexts follow the ring's pointer in a register of their own and
       take a slot's FULL state from their full contexts. Requests and writes made while
       ``ev_abandon`` is seen are ignored by the ring or dropped by the buffer
   * - UL contexts, scheduler and egress
     - ``ctx[4]`` (``mfh_ul_ctx_t``), ``pending[4][64]``
     - registered. ``full`` drops no later than the cycle the slot leaves
       FULL. ``pending`` marks entries with a packet not yet started
   * - scheduler, UL contexts
     - descriptor read (``desc_rd_*``, ``desc_rd_ack``), ``sect_done``,
       ``busy``
     - the scheduler holds a read until ``desc_rd_ack``, which comes from a
       register in the cycle the data is out. The contexts make the read
       once, in the first cycle without a UL descriptor request.
       ``sect_done`` comes in the cycle after the last packet of a section
       starts or the section is dropped, and clears the entry. A section
       counted at an expiry or an overrun leaves out one whose ``sect_done``
       comes in the next cycle. The contexts register ``busy`` and drain a
       context only while the registered bit is low
   * - scheduler, pacer
     - ``pace_bytes``, ``pace_level``, ``pace_take``
     - ``pace_bytes`` is the frame length of the packet offered in the cycle.
       ``pace_take`` is high in the cycle after its start. ``pace_level`` is
       the bucket ``b(t)`` of a cycle that follows no start, from a register.
       The scheduler starts a packet only when ``pace_level + PACER_RATE``
       holds its charge, and never in the cycle after a start
   * - scheduler, egress
     - ``pkt_valid``, ``pkt_ready``, ``pkt`` (``mfh_ul_pkt_t``)
     - ``pkt_ready`` is a register that is high when a start in its cycle
       will be taken. The scheduler starts a packet only then, and reports it
       with ``pkt_valid`` and ``pkt`` in the next cycle, where the egress
       takes it without a handshake. ``pkt_ready`` is high only when the
       frame queue and the spare issue register have room, the earlier
       packets have at most two reads left, a read credit and an output
       entry are free, and at most ``UL_START_LAT`` beats of earlier packets
       have not been taken at the port
   * - egress, UL buffer
     - row read request and read data
     - the egress issues the first read of a packet two cycles after its
       start and the others in order. It sees a kill in the cycle after the
       contexts free the slot and issues no read after that cycle. A read
       made in it reaches a released slot and comes back as zero with the
       discard flag. The scheduler holds ``busy[c]`` while it holds a section
       of the context taken for sending and in the cycle a start from the
       context is reported, and the egress from there until its last read
       has passed the bank stage
