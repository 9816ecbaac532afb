Time-sync core interface specification
======================================

The time-sync core (``mfh_ts_top``) is the PTP slave port of the radio unit.
It keeps the PTP hardware clock (PHC), timestamps PTP event frames at the
line with a resolution of 1/256 of a cycle, runs the delay request-response
exchange with one master, and steers the PHC with a PI servo. Its time output
drives ``time_ns_i`` and ``time_step_i`` of Mevagissey-FH. It shares the
100 Gb/s port and the 320 MHz clock with the scheduler.

The profile is PTP over Ethernet as in ITU-T G.8275.1 (Precision time
protocol telecom profile for phase/time synchronization with full timing
support from the network), clause 6: EtherType 0x88F7, no tag or one 802.1Q
tag, one-step or two-step masters. Message formats are those of IEEE 1588-2019
(IEEE Standard for a Precision Clock Synchronization Protocol for Networked
Measurement and Control Systems), clause 13. Software on the SoC runs the best
master choice, Announce handling and the port state. It programs the parent
port identity and domain and reads samples, counters and time over APB. This
document states everything that can be seen at the ports and registers, so
that a reference model can be written from it alone.

We use these terms throughout.

- A cycle is one period of ``clk_i`` (320 MHz nominal). Values belong to
  cycles as in the scheduler's interface specification: a value is in cycle
  ``t`` when it is driven at the edge that starts ``t`` and sampled at the
  edge that ends it.
- ``T(t)`` is the PHC time held during cycle ``t``.
- Byte 0 of a frame is the first byte on the wire and sits in
  ``tdata[7:0]`` of its first beat. Byte ``i`` of a beat is
  ``tdata[8i+7:8i]``. Multi-byte fields are big-endian.
- ``floor`` rounds towards minus infinity, and ``>>>`` is an arithmetic
  shift right, which is ``floor`` of a division by a power of two.
- Arithmetic below is exact on integers unless a width is named. No result
  wraps except PHC seconds, which count modulo 2^48, and sequence numbers,
  which count modulo 2^16.

Time formats
------------

.. list-table:: Formats
   :header-rows: 1

   * - name
     - fields
     - unit
   * - PHC time
     - seconds 48, nanoseconds 30 (below 10^9), fraction 32
     - fraction in 2^-32 ns
   * - stamp (``mfh_ts_stamp_t``)
     - epoch 2, seconds 48, nanoseconds 30, fraction 16
     - fraction in 2^-16 ns
   * - time bus (``mfh_ts_bus_t``)
     - step 1, then a stamp
     - as a stamp
   * - master timestamp
     - seconds 48, nanoseconds 32 on the wire, below 10^9
     - fraction 0
   * - difference
     - signed 48
     - 2^-16 ns, the unit of the PTP correctionField
   * - rate
     - signed 32
     - 2^-32 ns per cycle
   * - nominal increment
     - unsigned 40, nanoseconds in bits 39:32
     - 2^-32 ns
   * - latency, asymmetry, threshold
     - 32, asymmetry signed
     - 2^-16 ns

The stamp value of a PHC time is its seconds and nanoseconds with the upper
16 bits of its fraction. The epoch is a 2-bit count of PHC steps, modulo 4.

An adjustment (a signed time offset) is always given in floor form:
seconds ``s`` (signed 48), nanoseconds ``n`` with ``0 <= n < 10^9`` and
fraction ``f`` (32 bits), meaning ``s x 10^9 + n + f x 2^-32`` ns. For
example -1 ns is ``s = -1``, ``n = 999,999,999``, ``f = 0``.

Clock and reset
---------------

The core has one clock, ``clk_i``, and one active-low asynchronous reset,
``rst_ni``, released through the repository's two-stage synchronizer as in
the scheduler. We call the first cycle in which the internal reset is
released the first cycle after reset.

Reset returns every register to its reset value, clears every counter,
sample, timer and exchange, sets the PHC to zero with epoch 0 and rate 0, and
puts the servo in FREE_RUN. The first cycle after reset is a step cycle: the
time bus shows time zero with its step bit set. ``time_ns_o`` and
``time_step_o`` are 0 for the first four cycles after reset, and in the fifth
``time_ns_o`` carries time zero plus the lead with ``time_step_o`` set.

.. list-table:: Port state during and after reset
   :header-rows: 1

   * - port
     - in reset
     - after reset
   * - ``s_axis_tready_o``
     - 0
     - as the merge allows, below
   * - ``m_axis_tvalid_o``
     - 0
     - 0 until an egress beat or a Delay_Req
   * - ``time_bus_o``
     - time zero, epoch 0, step bit 1
     - the PHC
   * - ``time_ns_o``, ``time_step_o``
     - 0
     - the PHC, ``TIME_NS_LATENCY`` cycles later
   * - ``pps_o``, ``lock_o``, ``irq_o``
     - 0
     - as below
   * - ``rate_o``
     - 0
     - the rate
   * - ``pready_o``
     - 0
     - 1 in every cycle

A reset of the core alone while the MAC port carries an egress frame ends
that frame at once without a last beat. The merge leaves reset between
frames, so the rest of an egress frame that straddled the reset passes as a
frame of its own. A frame whose beats straddle the reset on the RX tap is
not recognised, and the first beat after reset starts a new frame. An APB
access in the first cycle after reset is served.

The scheduler that drives ``s_axis`` has a reset of its own, which the core
takes on ``s_axis_rst_ni`` (the scheduler's ``rst_ni``). It is caught by a
reset synchronizer, so that a pulse shorter than a cycle counts as low in the
cycle it falls in, and passed to the merge through a two-stage bit
synchronizer. With ``t`` the first cycle in which ``s_axis_rst_ni`` is low,
the merge sees the reset from cycle ``t + 2``. With ``f`` the scheduler's
first cycle after its reset, the merge sees the reset end in cycle ``f + 2``.
What the merge does in between is given under Transmit merge. A reset of the
core alone does not reset the scheduler's side, and the scheduler's reset
alone leaves every other part of the core running. A core used without a
scheduler ties ``s_axis_rst_ni`` to ``rst_ni``.

Ports
-----

.. list-table:: Clock, reset, time and status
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
   * - ``time_bus_o``
     - out
     - 97
     - ``mfh_ts_bus_t``: step, epoch, seconds, nanoseconds, fraction of
       ``T(t)``, to the MAC's timestamp units
   * - ``time_ns_o``
     - out
     - 64
     - to the scheduler's ``time_ns_i``
   * - ``time_step_o``
     - out
     - 1
     - to the scheduler's ``time_step_i``
   * - ``pps_o``
     - out
     - 1
     - pulse per second
   * - ``rate_o``
     - out
     - 32
     - the rate the PHC adds in this cycle, signed
   * - ``lock_o``
     - out
     - 1
     - servo state is LOCKED
   * - ``irq_o``
     - out
     - 1
     - level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``

.. list-table:: MAC receive tap (no ready)
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ``rx_tdata_i``
     - in
     - 512
     - beat data
   * - ``rx_tkeep_i``
     - in
     - 64
     - all ones except on the last beat, contiguous from byte 0
   * - ``rx_tlast_i``
     - in
     - 1
     - last beat of a frame
   * - ``rx_tvalid_i``
     - in
     - 1
     - beat valid, taken in every cycle it is high
   * - ``rx_tuser_i``
     - in
     - 1
     - on the last beat: the MAC found the frame bad
   * - ``rx_ts_i``
     - in
     - 105
     - ``mfh_ts_rx_ts_t`` on the first beat: valid, phase (8), latched stamp

.. list-table:: Egress stream in, from the scheduler's MAC transmit port
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ``s_axis_tdata_i``
     - in
     - 512
     - beat data
   * - ``s_axis_tkeep_i``
     - in
     - 64
     - byte enables
   * - ``s_axis_tlast_i``
     - in
     - 1
     - last beat
   * - ``s_axis_tuser_i``
     - in
     - 1
     - discard bit, passed to the MAC unchanged
   * - ``s_axis_tvalid_i``
     - in
     - 1
     - beat valid
   * - ``s_axis_tready_o``
     - out
     - 1
     - beat taken when both are high
   * - ``s_axis_rst_ni``
     - in
     - 1
     - asynchronous reset of the scheduler that drives ``s_axis``, active low

.. list-table:: MAC transmit
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ``m_axis_tdata_o``
     - out
     - 512
     - beat data
   * - ``m_axis_tkeep_o``
     - out
     - 64
     - byte enables
   * - ``m_axis_tlast_o``
     - out
     - 1
     - last beat
   * - ``m_axis_tuser_o``
     - out
     - 18
     - ``mfh_ts_tx_user_t``: timestamp request, tag (16), discard
   * - ``m_axis_tvalid_o``
     - out
     - 1
     - beat valid
   * - ``m_axis_tready_i``
     - in
     - 1
     - beat taken when both are high
   * - ``tx_ts_valid_i``
     - in
     - 1
     - one TX timestamp report in this cycle
   * - ``tx_ts_i``
     - in
     - 120
     - ``mfh_ts_tx_report_t``: tag (16), phase (8), latched stamp

The APB4 port is the scheduler's: ``psel_i``, ``penable_i``, ``pwrite_i``,
``paddr_i`` (12), ``pwdata_i`` (32), ``pstrb_i`` (4), ``pprot_i`` (3),
``prdata_o`` (32), ``pready_o`` and ``pslverr_o``. ``pready_o`` is 1 in
every cycle outside reset, so an access completes in its access cycle, the
cycle with ``psel_i`` and ``penable_i`` high. A write takes effect at the
end of its access cycle ``w``, and the register reads the new value from
``w + 1``. A read of ``STATUS`` shows the core's state in its access cycle,
so a read in a step cycle shows the new epoch.

The PHC
-------

Counting
~~~~~~~~

In every cycle without a step the PHC adds the increment
``INC(t) = INC_NOMINAL + RATE(t)`` to its time, where ``RATE(t)`` is the
value of ``rate_o`` in cycle ``t``:

- the fraction is ``T.frac + INC.frac`` modulo 2^32, with its carry ``c``,
- nanoseconds ``n = T.ns + INC.ns + c``, and when ``n >= 10^9`` the PHC
  takes ``n - 10^9`` and adds one second.

That gives ``T(t + 1)``. ``INC_NOMINAL`` must exceed ``RATE_LIMIT``, so
that ``INC`` is never negative. ``RATE_LIMIT`` is at most 13,421,773 (1,000
ppm of 3.125 ns).

Steps
~~~~~

A step replaces that cycle's count. A step taken in cycle ``t`` gives

- SET: ``T(t + 1) = V``, the value of the ``STEP_*`` registers,
- ADJUST or a servo step: ``T(t + 1) = T(t) + INC(t) + A``, where ``A`` is
  the adjustment in floor form, normalized to nanoseconds below 10^9 with
  seconds modulo 2^48.

In the cycle after a step, ``t + 1``, the epoch is one higher (modulo 4) and
the time bus's step bit is set. That cycle is the step cycle. The step bit
is 0 in every other cycle, except the first cycle after reset.

Software's commands are taken by the PHC in cycle ``w + 1`` of their APB
access cycle ``w``. A servo step is taken in the cycle the servo presents
it. When both are taken in one cycle, software's command is carried out and
the servo's step is dropped and counted in ``STEP_DROPPED``. The servo's own
state changes as if its step had been made.

Outputs
~~~~~~~

- ``time_bus_o`` in cycle ``t`` holds ``T(t)`` as a stamp, with the epoch
  and step bit of cycle ``t``. It is driven from the PHC's registers. Its
  fixed delay to the MAC's reference point is part of the programmed
  latencies.
- ``time_ns_o`` in cycle ``t`` is
  ``floor(T.sec x 10^9 + T.ns + (T.frac + TIME_LEAD) x 2^-32)`` modulo
  2^64, of ``T = T(t - 4)`` and the ``TIME_LEAD`` of cycle ``t - 4``, with
  ``TIME_NS_LATENCY = 4``. ``time_step_o``
  in cycle ``t`` is the step bit of cycle ``t - 4``. With the scheduler's
  own latency of 6 cycles, ``TIME_LEAD = 10 x INC_NOMINAL`` (31.25 ns, the
  reset value) makes the scheduler's block time of cycle ``t`` equal to
  ``floor(T(t))`` in ns, except when the PHC fraction lies within
  ``10 x |RATE|`` of a whole nanosecond (under 2 ps at 50 ppm) and for ten
  cycles after a step.
- ``pps_o`` is high for ``PPS_WIDTH`` cycles starting with the first cycle
  of each second that the PHC reaches by counting, that is a cycle ``t``
  whose seconds differ from those of ``t - 1`` when no step was taken in
  ``t - 1``. A step neither starts nor ends a pulse. A new second during a
  pulse starts the count again. ``PPS_WIDTH = 0`` turns it off. Each pulse
  has the ``PPS_WIDTH`` that reads in the cycle before its first cycle, and
  a write during a pulse does not change it.
- ``rate_o`` is ``RATE(t)``. ``lock_o`` is 1 in the cycles in which the
  servo state is LOCKED.

Timestamps
----------

Both timestamp paths interpolate the latched bus with the phase,
``I(p) = (p x INC_NOMINAL) >> 24`` in 2^-16 ns, which is
``p / 256`` of the nominal increment rounded down. At the 1,000 ppm clamp
the nominal increment differs from the true one by at most 3.1 ps over a
cycle.

For a latched stamp ``L`` with phase ``p`` and a signed correction ``d``
(``-RX_LATENCY`` for RX, ``+TX_LATENCY`` for TX), the local timestamp is

- ``v = L.ns x 2^16 + L.frac + I(p) + d``,
- if ``v < 0``, ``v = v + 10^9 x 2^16`` and one second less,
- if ``v >= 10^9 x 2^16``, ``v = v - 10^9 x 2^16`` and one second more,
- nanoseconds ``v >> 16``, fraction ``v mod 2^16``, and the epoch of ``L``.

The RX timestamp ``t2`` of a Sync uses the stamp and phase on ``rx_ts_i`` of
its first beat. The TX timestamp ``t3`` of a Delay_Req uses its report.

Against the exact line time, the PHC time at the instant the start of frame
passes the MAC's reference point less the true latency, a timestamp is off by
at most one phase step (12.2 ps at 320 MHz) plus the interpolation error
above and the 2^-16 ns rounding, when the latency registers hold the true
latencies.

Receive tap
-----------

The tap watches the MAC's receive stream, which goes on to the scheduler
unchanged. It takes a beat in every cycle that ``rx_tvalid_i`` is high. A
frame starts with the first beat after reset or after a beat with
``rx_tlast_i``.

Parse
~~~~~

A frame is PTP when its EtherType at bytes 12-13 is 0x88F7, or is 0x8100 and
the EtherType at bytes 16-17 is 0x88F7. The PTP message then starts at byte
``h = 14``, or ``h = 18`` with the tag. The tag's contents are ignored. The
fields used, at byte ``h + i``:

.. list-table:: PTP fields
   :header-rows: 1

   * - i
     - field
     - use
   * - 0, bits 3:0
     - messageType
     - Sync 0x0, Follow_Up 0x8, Delay_Resp 0x9, others ignored
   * - 1, bits 3:0
     - versionPTP
     - must be 2
   * - 2 to 3
     - messageLength
     - 44 for Sync and Follow_Up, 54 for Delay_Resp
   * - 4
     - domainNumber
     - must equal ``DOMAIN``
   * - 6, bit 1
     - twoStepFlag
     - Sync only
   * - 8 to 15
     - correctionField
     - signed, 2^-16 ns
   * - 20 to 29
     - sourcePortIdentity
     - must equal ``PARENT_PORT``
   * - 30 to 31
     - sequenceId
     -
   * - 34 to 43
     - originTimestamp, preciseOriginTimestamp or receiveTimestamp
     - seconds 48 at 34 to 39, nanoseconds 32 at 40 to 43
   * - 44 to 53
     - requestingPortIdentity
     - Delay_Resp only, must equal ``OWN_PORT``

A port identity is 80 bits, the clockIdentity in bits 79:16 and the
portNumber in bits 15:0, as on the wire. The frame's length is the number of
bytes of all its beats.

Checks
~~~~~~

The tap decides each frame on its last beat, in this order, and counts it in
at most one counter.

#. A frame that is not PTP, or whose messageType is not Sync, Follow_Up or
   Delay_Resp, is ignored without a count.
#. ``rx_tuser_i`` set on the last beat: dropped, ``RX_BAD``.
#. versionPTP not 2, messageLength not as above, a frame shorter than
   ``h + messageLength`` bytes, or a body nanoseconds field of 10^9 or more:
   dropped, ``RX_MALFORMED``.
#. domainNumber not ``DOMAIN``, sourcePortIdentity not ``PARENT_PORT``, or
   for a Delay_Resp requestingPortIdentity not ``OWN_PORT``: dropped,
   ``RX_FOREIGN``.
#. A Sync whose first beat had ``rx_ts_i.valid`` low: dropped,
   ``RX_NO_TS``.

A frame that passes goes to the exchange as one message. Follow_Up and
Delay_Resp need no timestamp. Only the first two beats are parsed, because
bytes 0 to 71 hold every field with a tag.

Transmit merge
--------------

The egress stream passes to the MAC through one register stage with a skid
buffer, so it keeps full throughput under ``m_axis_tready_i`` backpressure.
Its beats keep their order, data, ``tkeep``, ``tlast`` and discard bit, with
``tuser.ts_req = 0`` and ``tuser.tag = 0``.

A Delay_Req is one beat and is placed only between egress frames. The merge
is between frames after reset, after it has taken an input beat with
``s_axis_tlast_i`` and after it has sent a closing beat (below). In a cycle in which the merge is between frames, can
take a beat, and holds a pending Delay_Req, it sends the Delay_Req and takes
no egress beat (``s_axis_tready_o`` is 0 in that cycle). So a Delay_Req that
becomes pending while no frame is in progress goes first, also when an
egress frame's first beat is offered in the same cycle, and one that becomes
pending during a frame waits for that frame's last beat and no longer.

The Delay_Req beat, with ``h = 14`` or ``h = 18`` when ``CTRL.VLAN_EN`` is
set:

.. list-table:: Delay_Req frame
   :header-rows: 1

   * - bytes
     - contents
   * - 0 to 5
     - ``DST_MAC``
   * - 6 to 11
     - ``SRC_MAC``
   * - 12 to 15
     - 0x8100 and ``VLAN_TCI``, with the tag only
   * - h - 2 to h - 1
     - 0x88F7
   * - h
     - 0x01 (Delay_Req)
   * - h + 1
     - 0x02
   * - h + 2 to h + 3
     - 44
   * - h + 4
     - ``DOMAIN``
   * - h + 5 to h + 19
     - 0
   * - h + 20 to h + 29
     - ``OWN_PORT``
   * - h + 30 to h + 31
     - sequenceId
   * - h + 32
     - 0x01
   * - h + 33
     - 0x7F
   * - h + 34 to 63
     - 0 (originTimestamp 0 and pad)

``tkeep`` covers 60 bytes, or 62 with the tag, ``tlast`` is 1, and ``tuser``
has ``ts_req = 1``, ``tag`` equal to the sequenceId and ``discard = 0``. The
MAC appends the FCS. A Delay_Req carries ``CTRL.VLAN_EN`` and the MAC, VLAN,
domain and port registers of some cycle from the one it falls due to the one
the MAC takes it. ``DELAY_REQ_TX`` counts the Delay_Req in the cycle the
MAC takes it.

Scheduler reset
~~~~~~~~~~~~~~~

While the merge sees the scheduler in reset (see Clock and reset),
``s_axis_tready_o`` is 0 and no egress beat is taken. The scheduler ends its
frame in reset without a last beat. When the merge sees the reset while it
is inside an egress frame (it has taken a first beat and not yet the last
one), it ends that frame with a closing beat of its own. The closing beat
has ``tdata`` 0, ``tkeep`` 0, ``tlast`` 1 and ``tuser`` with ``ts_req = 0``,
``tag = 0`` and ``discard = 1``, so the MAC discards the cut frame. Every
beat taken before the reset reaches the MAC unchanged and in order ahead of
the closing beat.

The closing beat enters the merge in the first cycle from ``t + 2`` on in
which the merge's skid buffer is empty. With ``m_axis_tready_i`` high
throughout, it is therefore offered on ``m_axis`` from cycle ``t + 3``. It goes also when the reset has ended before the merge had
room, and the scheduler's first beat after its reset waits until it has
gone. The merge is then between frames, so a pending Delay_Req goes next,
and the scheduler's next frame is a frame of its own. A scheduler reset
between frames sends no beat, and Delay_Reqs leave as usual while it lasts.

The MAC returns a report on ``tx_ts_valid_i`` for every frame that requested
a timestamp and reached the line. ``t3`` is formed from it as above and
handed to the exchange with its tag.

Exchange
--------

The exchange runs one Sync exchange and one delay exchange at a time. In one
cycle it takes a TX report first, then an RX message, then the Delay_Req
timer, then the Sync timeout.

Sync and Follow_Up
~~~~~~~~~~~~~~~~~~

A Sync whose ``t2`` epoch is not the current epoch is discarded and counted
in ``EPOCH_DISCARD``. Any other Sync is taken and counted in ``SYNC_RX``. If
a Follow_Up was awaited, the awaited Sync is discarded and counted in
``SYNC_DISCARDED``. A one-step Sync (twoStepFlag 0) forms an ms sample with
``t1`` from its body and its own correction. A two-step Sync is held with
its ``t2``, sequenceId and correction, and a Follow_Up is awaited.

A Follow_Up whose sequenceId equals the awaited one ends the wait. When the
held ``t2`` is of the current epoch it forms an ms sample with ``t1`` from
the Follow_Up's body and the sum of both corrections, and ``FOLLOW_UP_RX``
counts. Otherwise it is counted in ``EPOCH_DISCARD``. A Follow_Up while none
is awaited is counted in ``FOLLOW_UP_UNMATCHED`` and changes nothing. A
Follow_Up with another sequenceId while one is awaited is counted in
``FOLLOW_UP_UNMATCHED`` and ends the wait, and the held Sync is discarded and
counted in ``SYNC_DISCARDED``. Without that rule a held Sync whose Follow_Up
was lost could pair, 2^16 Syncs later, with the Follow_Up of another Sync
that has the same sequenceId.

Delay_Req and Delay_Resp
~~~~~~~~~~~~~~~~~~~~~~~~

The Delay_Req timer starts when the first Sync is taken while
``CTRL.DREQ_EN`` is set and ``DREQ_INTERVAL`` is not 0. A Delay_Req is then
due every ``DREQ_INTERVAL`` cycles, the first ``DREQ_INTERVAL`` cycles after
that Sync. Clearing ``DREQ_EN`` stops the timer, and setting it again waits
for the next Sync taken. Sequence numbers start at 0 after reset and rise by
one per Delay_Req that falls due, so the number of a Delay_Req replaced
before it left is missing on the wire. A Delay_Req that falls due replaces a
pending one that the merge has not sent by the next cycle. One already sent
stays until the MAC takes it. ``DREQ_INTERVAL`` must exceed the longest
egress frame in beats plus 4 to avoid that replacement.

When a Delay_Req is due it becomes the outstanding exchange. If another was
outstanding, that one is counted in ``DELAY_RESP_TIMEOUT`` and forgotten, so
its report is later stale and its Delay_Resp unmatched.

A report whose tag equals the outstanding sequenceId, when the outstanding
exchange has no ``t3`` yet, gives it its ``t3``. Any other report is counted
in ``TX_REPORT_STALE``.

The exchange keeps the latest ms: the value of the last ms that it formed
that was not far and whose ``t2`` is of the current epoch. It forgets it in
the cycle the epoch changes. When a report gives the outstanding exchange
its ``t3``, the exchange also takes the latest ms formed in an earlier cycle
as the exchange's pair, or no pair when there is none. The exchange takes a
message 4 cycles after its last beat on the tap, forms its ms 5 cycles
after that, and takes a report 4 cycles after it is on ``tx_ts_valid_i``.
So the pair is the latest such ms whose message's last beat was on the tap
at least 6 cycles before the report was on ``tx_ts_valid_i``. With a MAC
that reports within a few cycles, the pair is the ms of the last Sync before
the Delay_Req left, or of the one before it when a Follow_Up was still
awaited.

A Delay_Resp whose sequenceId equals the outstanding one ends the exchange:

- with no ``t3`` yet: ``TX_REPORT_MISSING``,
- with a ``t3`` of an older epoch: ``EPOCH_DISCARD``,
- otherwise it forms an sm sample with ``t4`` from its body and its own
  correction, and ``DELAY_RESP_RX`` counts. It forms the sm 5 cycles after
  it takes the Delay_Resp.

Any other Delay_Resp is counted in ``DELAY_RESP_UNMATCHED``.

Timeout
~~~~~~~

``SYNC_TIMEOUT`` cycles after the last Sync taken, when no other Sync has
been taken since, the exchange raises one Sync timeout, counted in
``SYNC_TIMEOUT``. The timer runs from the first Sync taken and only when
``SYNC_TIMEOUT`` is not 0. A Sync taken in the cycle the timeout would fire
prevents it. A timeout also ends a wait for a Follow_Up, and the held Sync is
discarded and counted in ``SYNC_DISCARDED``. The timer compares the cycles
since the last Sync with the register as it reads in each cycle, so a
``SYNC_TIMEOUT`` written below the cycles already passed fires in the first
cycle that reads the new value.

Samples
~~~~~~~

A sample is a difference of a local and a master timestamp less a
correction:

- ms = ``t2 - t1 - c``, with ``c`` the Sync's correction plus the
  Follow_Up's,
- sm = ``t4 - t3 - c``, with ``c`` the Delay_Resp's correction.

Each sample is ``x - y - c`` with ``x = t2`` and ``y = t1`` for an ms, and
``x = t4`` and ``y = t3`` for an sm, so an ms is local minus master and an sm
master minus local. Let ``ds = x.sec - y.sec`` as integers and
``full = ds x 10^9 x 2^16 + (x.ns - y.ns) x 2^16 + x.frac - y.frac - c``,
where a master timestamp's fraction is 0. The sample is far when ``ds`` is
not -1, 0 or 1, or ``full`` is outside ``[-2^47, 2^47)``. Otherwise its
value is ``full`` in 48 bits, and a far sample's value is 0. Every sample
keeps ``ds`` modulo 2^48 and ``x.ns - y.ns``, which the far-start step uses,
and carries the epoch of its local timestamp and its two timestamps.

Servo
-----

The servo takes samples in the order they are formed. It queues up to two
besides the one it is processing. A sample formed while two wait is dropped
and counted in ``SAMPLE_OVERRUN``. Each sample is finished within 64 cycles
of the start of its processing. The servo drops a sample whose epoch is no
longer the current epoch, when it starts or when it finishes it, and counts
it in ``EPOCH_DISCARD``. A dropped sample is not finished: it changes
nothing and raises no interrupt. Far and unpaired samples are finished and
reported. Offsets are slave minus master, so a positive offset means the
PHC is ahead.

Path delay
~~~~~~~~~~

For each sm:

#. A far sm is counted in ``FAR_SAMPLE`` and not used.
#. Without a pair it is counted in ``PD_UNPAIRED`` and not used.
#. ``raw = (pair + sm) >>> 1``, with the pair the sm sample carries from its
   exchange.
#. Without a filtered path delay, ``pd = raw`` and the filter is valid.
#. Otherwise ``e = raw - pd``. When ``PD_OUTLIER`` is not 0 and
   ``|e| > PD_OUTLIER``, the sample is rejected and counted in
   ``PD_OUTLIER``, and the run of rejections rises by one (it saturates at
   255). When ``PD_RESTART`` is not 0 and the run reaches it, the filter
   starts again with ``pd = raw``, the run goes to 0 and ``PD_RESTART``
   counts. A lowered ``PD_RESTART`` acts at the next rejection, because the
   run is compared with ``>=``.
#. An accepted sample gives ``pd = pd + (e >>> shift)`` and clears the run.
   The shift is ``PD_FILTER_SHIFT`` in LOCKED and HOLDOVER and 0 in FREE_RUN
   and ACQUIRE, with the state as the sample finds it.

The filtered path delay is kept across steps and in software mode. While
the PHC runs off frequency, as it does before lock, the time between a pair's
Sync and its Delay_Req biases the raw path delay by half the frequency error
times that time. The pair is therefore taken when the Delay_Req leaves, so
that time is at most about one Sync interval (0.32 ns of bias at 50 ppm and
4,096 cycles), where the latest ms at the Delay_Resp could be a round trip
later (2.3 ns at 50 ppm and a 92 us gap). The filter also takes every sample
whole until the servo locks, so that a slow filter does not keep the bias of
the samples before lock.

Offset
~~~~~~

For each ms that is not far, when the filter is valid, ``offset = ms - pd - ASYMMETRY``, saturated to the 48-bit range, is
formed and acted on as below. ``ASYMMETRY`` is the master-to-slave delay less
the slave-to-master delay, halved, so that a link whose master-to-slave
direction is longer by ``2a`` needs ``ASYMMETRY = a``.

For a far ms with the servo enabled, the servo steps the PHC at once by the
adjustment ``-(ds x 10^9 + t2.ns - t1.ns)`` ns in floor form (fraction 0),
clears the integral and the rate, goes to FREE_RUN with a lock run of 0 and
counts ``FAR_SAMPLE``. It does not wait
for a path delay. The PHC is then behind the master by the path delay and
the corrections, and later exchanges are near. In software mode a far ms is
only counted.

Acting on an offset
~~~~~~~~~~~~~~~~~~~

With the servo enabled (``CTRL.SERVO_EN``, read when a sample's processing
starts), an offset ``o`` acts by state:

- FREE_RUN: the servo steps the PHC by ``-o`` (in floor form, fraction
  ``(-o mod 2^16) x 2^16``), sets the integral and the rate to 0, goes to
  ACQUIRE with a lock run of 0 and counts ``SERVO_STEP``.
- Otherwise, when ``|o| > STEP_THRESH`` and ``CTRL.STEP_EN`` is set: the
  same step, integral and rate to 0, ACQUIRE with a lock run of 0.
- Otherwise, when ``|o| > STEP_THRESH``: ``o`` is clamped to
  ``+-STEP_THRESH`` for the PI and ``OFFSET_CLAMP`` counts.
- PI, with ``oc`` the offset after the clamp and
  ``LIM = min(RATE_LIMIT, 13,421,773)``:

  - ``p = (KP x oc) >>> KP_SHIFT`` and ``q = (KI x oc) >>> KI_SHIFT``,
  - ``I = clamp(I - q, -LIM, LIM)``,
  - ``RATE = clamp(I - p, -LIM, LIM)``,
  - ``RATE_CLAMP`` counts once when either clamp acts.

- Lock, with the unclamped ``o``: HOLDOVER goes to ACQUIRE with a lock run
  of 0 first. In ACQUIRE, ``|o| < LOCK_THRESH`` raises the lock run by one
  (saturating at 255) and any other offset sets it to 0, and a run of at
  least ``max(LOCK_COUNT, 1)`` goes to LOCKED. In LOCKED,
  ``|o| > UNLOCK_THRESH`` goes to ACQUIRE with a run of 0.

A sample that steps the PHC does no PI and no lock update. A step made by
the servo counts ``SERVO_STEP`` if the PHC takes it. The gains are
positive, so a PHC that is ahead is slowed down. A lowered ``RATE_LIMIT``
clamps the rate at the next PI update or ``RATE`` write, not at once.

A Sync timeout in ACQUIRE or LOCKED goes to HOLDOVER and sets the rate to the
integral. In FREE_RUN and HOLDOVER it changes no state. A timeout in the cycle
a sample finishes acts after that sample. For a timeout in an earlier cycle of
the sample's processing, whether the sample finds the state from before or
after the timeout is free. A sample finished after a timeout applies its lock
rule to the state it finds, so from HOLDOVER it goes to ACQUIRE first.

Software mode
~~~~~~~~~~~~~

With ``CTRL.SERVO_EN`` clear the servo still filters the path delay, forms
offsets and reports every sample, but it never steps the PHC and never
changes the integral or the rate, and its state is FREE_RUN. The rate stays
at its last value until software writes ``RATE``, which is taken clamped to
``+-LIM``. Setting ``SERVO_EN`` again starts the servo with the integral
equal to the rate, in FREE_RUN, so its next offset steps the PHC. A
``RATE`` write in the cycle a sample finishes wins over the sample's rate.

A sample whose processing started with ``SERVO_EN`` set acts as an enabled
servo to its end, whatever ``SERVO_EN`` reads in the meantime. Until its
last cycle the state stays as the sample and any Sync timeout leave it, so
the sample steps, runs the PI, applies its lock rule and filters the path
delay in the state it found. A clear of ``SERVO_EN`` during the sample then
acts in the sample's last cycle, after it, and the servo is in FREE_RUN from
the next cycle. When ``SERVO_EN`` was cleared and set again during the
sample, the servo starts again there as on any enable, with the integral
equal to the rate.

Recommended gains
~~~~~~~~~~~~~~~~~

The gains act per sample. With ``N`` cycles between Syncs, a gain ``k`` per
sample is ``KP / 2^KP_SHIFT = kp x 2^16 / N``, and likewise for ``KI``. We
recommend ``kp = 1/2`` and ``ki = 1/8``, whose loop poles lie at radius
0.71 per sample.

.. list-table:: Recommended settings
   :header-rows: 1

   * - setting
     - 16 Syncs per second (N = 20,000,000)
     - tests (N = 4,096)
   * - ``KP``, ``KP_SHIFT``
     - 1,801,439,851, 40
     - 2,147,483,648, 28
   * - ``KI``, ``KI_SHIFT``
     - 450,359,963, 40
     - 536,870,912, 28
   * - ``PD_FILTER_SHIFT``
     - 4
     - 4
   * - ``LOCK_THRESH``, ``UNLOCK_THRESH``, ``LOCK_COUNT``
     - 65,536 (1 ns), 262,144 (4 ns), 8
     - the same
   * - ``STEP_THRESH``
     - 65,536,000 (1 us)
     - the same
   * - ``DREQ_INTERVAL``
     - 20,000,000
     - 4,096 or any value from 1,000 up
   * - ``SYNC_TIMEOUT``
     - 64,000,000 (about 3 Sync intervals)
     - 3 x N

Registers
---------

A read or write of an address not in the map, a write to a read-only register,
a write of ``RATE`` while ``CTRL.SERVO_EN`` is set, and a ``CMD`` write with
both ``SET`` and ``ADJUST`` or with ``STEP_NS`` of 10^9 or more for either are
answered with ``PSLVERR`` and have no effect. ``prdata_o`` is 0 with
``PSLVERR``. Fields not named read 0 and ignore writes. ``pstrb_i`` is not
looked at.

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
     - 0x4D465401
     - core identifier and version
   * - 0x004
     - CTRL
     - RW
     - 0
     - bit 0 SERVO_EN, bit 1 STEP_EN, bit 2 DREQ_EN, bit 3 VLAN_EN
   * - 0x008
     - STATUS
     - RO
     - 0
     - bits 1:0 STATE (0 FREE_RUN, 1 ACQUIRE, 2 LOCKED, 3 HOLDOVER), bits
       3:2 EPOCH, bit 4 PD_VALID, bit 5 MS_VALID (the exchange holds a
       latest ms), bit 6 AWAIT_FOLLOW_UP, bit 7 DREQ_OUTSTANDING
   * - 0x00C
     - CMD
     - WO
     - 0
     - bit 0 SET, bit 1 ADJUST, bit 2 SNAPSHOT, bit 3 SAMPLE, reads 0
   * - 0x010
     - IRQ_STATUS
     - W1C
     - 0
     - bit 0 NEW_SAMPLE, bit 1 STATE_CHANGE, bit 2 STEP, bit 3 ERROR
   * - 0x014
     - IRQ_ENABLE
     - RW
     - 0
     - enables for IRQ_STATUS
   * - 0x020
     - STEP_SEC_LO
     - RW
     - 0
     - bits 31:0 of the seconds of SET and ADJUST
   * - 0x024
     - STEP_SEC_HI
     - RW
     - 0
     - bits 15:0 are seconds 47:32
   * - 0x028
     - STEP_NS
     - RW
     - 0
     - bits 29:0, nanoseconds
   * - 0x02C
     - STEP_FRAC
     - RW
     - 0
     - fraction, 2^-32 ns
   * - 0x030
     - SNAP_SEC_LO
     - RO
     - 0
     - snapshot seconds 31:0
   * - 0x034
     - SNAP_SEC_HI
     - RO
     - 0
     - bits 15:0 seconds 47:32, bits 17:16 epoch
   * - 0x038
     - SNAP_NS
     - RO
     - 0
     - snapshot nanoseconds
   * - 0x03C
     - SNAP_FRAC
     - RO
     - 0
     - snapshot fraction, 2^-32 ns
   * - 0x040
     - INC_NS
     - RW
     - 3
     - bits 7:0, nanoseconds of ``INC_NOMINAL``
   * - 0x044
     - INC_FRAC
     - RW
     - 0x20000000
     - fraction of ``INC_NOMINAL``
   * - 0x048
     - RATE
     - RW
     - 0
     - the rate, signed; written only in software mode
   * - 0x04C
     - RATE_LIMIT
     - RW
     - 13,421,773
     - bits 23:0
   * - 0x050
     - RX_LATENCY
     - RW
     - 0
     - line to reference point on receive, 2^-16 ns
   * - 0x054
     - TX_LATENCY
     - RW
     - 0
     - reference point to line on transmit, 2^-16 ns
   * - 0x058
     - ASYMMETRY
     - RW
     - 0
     - signed, 2^-16 ns
   * - 0x05C
     - TIME_LEAD_NS
     - RW
     - 31
     - bits 7:0, nanoseconds of ``TIME_LEAD``
   * - 0x060
     - TIME_LEAD_FRAC
     - RW
     - 0x40000000
     - fraction of ``TIME_LEAD``
   * - 0x064
     - PPS_WIDTH
     - RW
     - 0
     - cycles
   * - 0x070
     - DOMAIN
     - RW
     - 24
     - bits 7:0
   * - 0x074
     - PARENT_CLOCK_LO
     - RW
     - 0
     - ``PARENT_PORT`` bits 47:16 (clockIdentity bits 31:0)
   * - 0x078
     - PARENT_CLOCK_HI
     - RW
     - 0
     - ``PARENT_PORT`` bits 79:48
   * - 0x07C
     - PARENT_PORT_NUM
     - RW
     - 0
     - ``PARENT_PORT`` bits 15:0
   * - 0x080
     - OWN_CLOCK_LO
     - RW
     - 0
     - ``OWN_PORT`` bits 47:16
   * - 0x084
     - OWN_CLOCK_HI
     - RW
     - 0
     - ``OWN_PORT`` bits 79:48
   * - 0x088
     - OWN_PORT_NUM
     - RW
     - 0
     - ``OWN_PORT`` bits 15:0
   * - 0x08C
     - DST_MAC_LO
     - RW
     - 0xC200000E
     - ``DST_MAC`` bits 31:0, byte 0 on the wire is bits 47:40
   * - 0x090
     - DST_MAC_HI
     - RW
     - 0x0180
     - ``DST_MAC`` bits 47:32
   * - 0x094
     - SRC_MAC_LO
     - RW
     - 0
     - ``SRC_MAC`` bits 31:0
   * - 0x098
     - SRC_MAC_HI
     - RW
     - 0
     - ``SRC_MAC`` bits 47:32
   * - 0x09C
     - VLAN_TCI
     - RW
     - 0
     - bits 15:0
   * - 0x0A0
     - DREQ_INTERVAL
     - RW
     - 0
     - cycles between Delay_Reqs, 0 sends none
   * - 0x0A4
     - SYNC_TIMEOUT
     - RW
     - 0
     - cycles, 0 turns the timeout off
   * - 0x0B0
     - PD_FILTER_SHIFT
     - RW
     - 4
     - bits 3:0
   * - 0x0B4
     - PD_OUTLIER
     - RW
     - 0
     - 2^-16 ns, 0 turns rejection off
   * - 0x0B8
     - PD_RESTART
     - RW
     - 0
     - bits 7:0, rejections in a row that restart the filter, 0 never
   * - 0x0BC
     - KP
     - RW
     - 0
     - proportional gain
   * - 0x0C0
     - KP_SHIFT
     - RW
     - 0
     - bits 5:0
   * - 0x0C4
     - KI
     - RW
     - 0
     - integral gain
   * - 0x0C8
     - KI_SHIFT
     - RW
     - 0
     - bits 5:0
   * - 0x0CC
     - STEP_THRESH
     - RW
     - 65,536,000
     - 2^-16 ns
   * - 0x0D0
     - LOCK_THRESH
     - RW
     - 65,536
     - 2^-16 ns
   * - 0x0D4
     - UNLOCK_THRESH
     - RW
     - 262,144
     - 2^-16 ns
   * - 0x0D8
     - LOCK_COUNT
     - RW
     - 8
     - bits 7:0
   * - 0x100 to 0x10C
     - T1_SEC_LO, T1_SEC_HI, T1_NS, T1_FRAC
     - RO
     - 0
     - sample ``t1``, laid out as the snapshot, fraction in 2^-16 ns, epoch
       and fraction 0
   * - 0x110 to 0x11C
     - T2_SEC_LO to T2_FRAC
     - RO
     - 0
     - sample ``t2``, epoch in bits 17:16 of T2_SEC_HI
   * - 0x120 to 0x12C
     - T3_SEC_LO to T3_FRAC
     - RO
     - 0
     - sample ``t3``
   * - 0x130 to 0x13C
     - T4_SEC_LO to T4_FRAC
     - RO
     - 0
     - sample ``t4``, epoch and fraction 0
   * - 0x140, 0x144
     - MS_LO, MS_HI
     - RO
     - 0
     - ms bits 31:0, and 47:32 sign-extended
   * - 0x148, 0x14C
     - SM_LO, SM_HI
     - RO
     - 0
     - sm
   * - 0x150, 0x154
     - PD_LO, PD_HI
     - RO
     - 0
     - filtered path delay
   * - 0x158, 0x15C
     - OFFSET_LO, OFFSET_HI
     - RO
     - 0
     - offset
   * - 0x160
     - SAMPLE_RATE
     - RO
     - 0
     - rate after the sample
   * - 0x164
     - SAMPLE_FLAGS
     - RO
     - 0
     - bit 0 MS_FAR, bit 1 SM_FAR, bit 2 OFFSET_VALID
   * - 0x200 + 4c
     - counter ``c``
     - RO, cleared by a write
     - 0
     - counter table below

The exchange bits of ``STATUS`` show a change from the cycle after its
event. ``DREQ_OUTSTANDING`` reads 1 from the cycle after a Delay_Req falls
due, and 0 from the cycle after the Delay_Resp that ends the exchange is
taken. A Delay_Resp that ends one exchange and a Delay_Req due in the same
cycle leave it at 1. ``AWAIT_FOLLOW_UP`` reads 1 from the cycle after a
two-step Sync is taken, and 0 from the cycle after the Follow_Up, one-step
Sync or Sync timeout that ends the wait. ``MS_VALID`` reads 1 from the cycle
after the exchange forms a latest ms, 6 cycles after it takes the Sync or
Follow_Up, and 0 from the step cycle.

Commands
~~~~~~~~

A ``CMD`` write in access cycle ``w`` acts in cycle ``w + 1``:

- SET and ADJUST are taken by the PHC in cycle ``w + 1`` (see Steps), from
  the ``STEP_*`` registers as they read in that cycle.
- SNAPSHOT copies ``T(w + 1)`` with its epoch into ``SNAP_*``. A read of
  the four registers after it sees one time.
- SAMPLE copies the servo's last sample into the registers at 0x100 to
  0x164. The servo's last sample changes each time it finishes one: an ms
  sets ``t1``, ``t2``, ms (0 when far), MS_FAR and OFFSET_VALID (whether an
  offset was formed) and, when one was formed, the offset, an sm sets
  ``t3``, ``t4``, sm (0 when far), SM_FAR and the path delay, and both set
  the rate. The copied registers keep their values until the
  next SAMPLE command. A sample is finished in the cycle that sets
  ``IRQ_STATUS.NEW_SAMPLE``, and a SAMPLE acting in that cycle copies it.

Interrupts
~~~~~~~~~~

``IRQ_STATUS.NEW_SAMPLE`` is set when the servo finishes a sample,
``STATE_CHANGE`` when the servo state changes, ``STEP`` in each step cycle and
``ERROR`` when a counter marked as an error below counts. The step cycle after
reset sets ``IRQ_STATUS.STEP``. Each is set in the cycle its event occurs and
cleared by writing 1. An event in the cycle of the clearing write keeps its
bit set.

Counters
~~~~~~~~

Counters are 32 bits, saturate at 0xFFFFFFFF and are cleared by a write of any
value, which gets no ``PSLVERR``. A read leaves them. An event in the cycle of
the clearing write is kept. Two events of one counter in one cycle
(``EPOCH_DISCARD`` from the exchange and the servo) count two.

``SERVO_STEP`` and ``STEP_DROPPED`` count one cycle after the PHC takes or
drops the servo's step. For a step in cycle ``t`` a read shows the count from
cycle ``t + 2``, and a clearing write in cycle ``t`` or ``t + 1`` keeps it.

.. list-table:: Counters
   :header-rows: 1

   * - c
     - name
     - error
     - counts
   * - 0
     - SYNC_RX
     -
     - Syncs taken
   * - 1
     - FOLLOW_UP_RX
     -
     - Follow_Ups that formed an ms
   * - 2
     - DELAY_REQ_TX
     -
     - Delay_Reqs taken by the MAC
   * - 3
     - DELAY_RESP_RX
     -
     - Delay_Resps that formed an sm
   * - 4
     - RX_NO_TS
     - yes
     - Syncs without a timestamp
   * - 5
     - RX_BAD
     - yes
     - PTP frames marked bad by the MAC
   * - 6
     - RX_MALFORMED
     - yes
     - malformed PTP frames
   * - 7
     - RX_FOREIGN
     -
     - PTP frames of another domain, master or requester
   * - 8
     - SYNC_DISCARDED
     - yes
     - two-step Syncs replaced before their Follow_Up
   * - 9
     - FOLLOW_UP_UNMATCHED
     - yes
     - Follow_Ups that match no awaited Sync
   * - 10
     - DELAY_RESP_UNMATCHED
     - yes
     - Delay_Resps that match no outstanding Delay_Req
   * - 11
     - DELAY_RESP_TIMEOUT
     - yes
     - outstanding Delay_Reqs replaced by the next
   * - 12
     - TX_REPORT_STALE
     - yes
     - TX reports that match no outstanding Delay_Req
   * - 13
     - TX_REPORT_MISSING
     - yes
     - Delay_Resps that came before their report
   * - 14
     - EPOCH_DISCARD
     -
     - exchanges and samples from before a step
   * - 15
     - SYNC_TIMEOUT
     - yes
     - Sync timeouts
   * - 16
     - PD_OUTLIER
     - yes
     - path delay samples rejected
   * - 17
     - PD_RESTART
     - yes
     - path delay filter restarts
   * - 18
     - PD_UNPAIRED
     -
     - sm samples without a pair
   * - 19
     - FAR_SAMPLE
     -
     - far samples
   * - 20
     - OFFSET_CLAMP
     - yes
     - offsets clamped to the step threshold
   * - 21
     - RATE_CLAMP
     - yes
     - PI updates that hit a clamp
   * - 22
     - SERVO_STEP
     -
     - servo steps taken by the PHC
   * - 23
     - STEP_DROPPED
     - yes
     - servo steps dropped for a software command
   * - 24
     - SAMPLE_OVERRUN
     - yes
     - samples dropped with the queue full

Concurrent requests
-------------------

.. list-table:: Requests that meet on one resource
   :header-rows: 1

   * - case
     - outcome
   * - software SET or ADJUST and a servo step taken in one cycle
     - software's command acts, the servo's step is dropped and counted in
       ``STEP_DROPPED``, the servo's state changes as if it had stepped
   * - a step taken in a cycle whose count would roll over a second
     - the step's result replaces the count, no PPS pulse starts
   * - SNAPSHOT in the cycle a step is taken
     - the snapshot holds the time before the step, ``T(w + 1)``
   * - Delay_Req pending and an egress first beat offered in one cycle,
       between frames
     - the Delay_Req goes first, the egress beat waits one cycle
   * - Delay_Req due during a frame
     - it follows that frame's last beat
   * - Delay_Req due during a frame that the scheduler's reset cuts
     - it follows the closing beat
   * - the scheduler's reset ends before the merge has room for the closing
       beat
     - the closing beat still goes, and the scheduler's next beat waits for
       it
   * - a reset of the scheduler and of the core together
     - the core's reset acts, and the merge leaves it between frames
   * - a Sync while a Follow_Up is awaited
     - the awaited Sync is discarded (``SYNC_DISCARDED``), the new Sync is
       taken
   * - a Delay_Req due while one is outstanding
     - ``DELAY_RESP_TIMEOUT``, the new one replaces it
   * - a TX report and a Delay_Resp in one cycle
     - the report is taken first, so the Delay_Resp finds its ``t3``
   * - a Delay_Resp and a due Delay_Req in one cycle
     - the Delay_Resp ends its exchange first, so no timeout counts
   * - a Sync taken in the cycle its timeout would fire
     - no timeout
   * - a step while a Follow_Up is awaited or a Delay_Req outstanding
     - the exchange goes on, and is counted in ``EPOCH_DISCARD`` when it
       ends because its local timestamp is of an older epoch
   * - a step while samples wait in the servo queue
     - each waiting sample of an older epoch is dropped when its turn comes
       (``EPOCH_DISCARD``), and the exchange's latest ms is dropped in the
       step cycle
   * - a sample formed while two wait
     - dropped, ``SAMPLE_OVERRUN``
   * - SERVO_EN cleared while a sample is processed
     - that sample acts as the enable read at its start, in the state it
       found, and FREE_RUN follows in its last cycle (see Software mode)
   * - SERVO_EN cleared and set again while a sample is processed
     - that sample acts as enabled, then the servo starts again in FREE_RUN
       with the integral equal to the rate
   * - a counter clear in the cycle it counts
     - the event is kept
   * - an IRQ_STATUS clear in the cycle of its event
     - the bit stays set

The epoch counts steps modulo 4, so an exchange that spans four or more steps
is not recognised as older. Software that steps the PHC four times within an
exchange must clear it by waiting for the next Sync and Delay_Resp.

Unit interfaces
---------------

The core is built from these units, connected in ``mfh_ts_top``. The types
are those of ``mfh_ts_pkg``.

.. list-table:: Units
   :header-rows: 1

   * - unit
     - takes
     - gives
   * - ``mfh_ts_phc``
     - configuration, ``RATE`` from the servo, software's step and snapshot
       from the registers, the servo's step request
     - the time bus, the epoch, ``time_ns_o``, ``time_step_o``,
       ``pps_o``, the snapshot, step taken and step dropped events
   * - ``mfh_ts_rx``
     - the RX tap, configuration
     - one ``mfh_ts_msg_t`` per accepted frame, counter events
   * - ``mfh_ts_tx``
     - the egress stream, the synchronized scheduler reset, the MAC's ready
       and reports, the Delay_Req request and its sequenceId, configuration
     - the MAC stream, one ``mfh_ts_t3_t`` per report, the Delay_Req taken
       event
   * - ``mfh_ts_proto``
     - messages, ``t3`` reports, the epoch, configuration
     - the Delay_Req request, samples (``mfh_ts_sample_t``), the Sync
       timeout, status bits, counter events
   * - ``mfh_ts_servo``
     - samples, the Sync timeout, the epoch, configuration, software's
       ``RATE`` write
     - the rate, the state, the step request (``mfh_ts_step_t``, the
       sample's epoch and whether it needs ``STEP_EN``), the last sample
       (``mfh_ts_last_t``), status bits, counter events
   * - ``mfh_ts_regs``
     - APB, status, the snapshot, the last sample, counter events
     - configuration (``mfh_ts_cfg_t``), commands, the interrupt

Each unit gives its counter events as a ``TS_COUNTERS``-bit vector indexed
by ``mfh_ts_cnt_e``, and ``mfh_ts_top`` adds them into the counters of
``mfh_ts_regs``.

The servo requests its step in the last cycle of the sample, with the
sample's epoch and a bit that marks a step over ``STEP_THRESH`` outside
FREE_RUN. The PHC takes the request only while that epoch is current and,
for a marked step, while ``CTRL.STEP_EN`` is set. That is the servo's own
rule in the same cycle, so the servo's state and the PHC always agree. The
epoch and the configuration reach the PHC's step only through registers,
and no path between flops passes through two units, as the layout by unit
requires (``make synth-ts-paths``).
