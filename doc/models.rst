Protocol models
===============

The DL and UL slot rings decide who may write and read each symbol slot of
the corner-turn buffers, and the units around them read the ring state and
act on it a few cycles later. We model both rings in Murphi, cycle by cycle,
at the smallest size at which their requests collide, and check them with
Rumur before and alongside the RTL. The PTP slave exchange of the time-sync
core is modelled in the same way, with its master, network and MAC.

- ``model/dl_ring.m`` is the DL ring with the ingress write pipeline, the
  CTB read path and the play-out sequencer.
- ``model/ul_ring.m`` is the UL ring with the combiner writes, the UL
  contexts and one frame on the wire.
- ``model/ts_exchange.m`` is the exchange of ``mfh_ts_proto`` with a master,
  a lossy network, the TX merge and the MAC's timestamp reports.

``make model`` generates each verifier into ``build/model``, compiles it with
``-O2 -mcx16`` and runs it on two threads. A model passes only when its
verifier exits cleanly and reports no error. The target is not part of CI.

.. list-table:: Model runs (``make model``)
   :header-rows: 1

   * - model
     - states
     - rules fired
     - run time
     - result
   * - ``dl_ring``
     - 201,527
     - not recorded
     - about 3 minutes
     - no error
   * - ``ul_ring``
     - 39,542
     - 1,063,804
     - 70 seconds
     - no error
   * - ``ts_exchange``
     - 479,544
     - not recorded
     - about 1 minute
     - no error

The ``ul_ring`` row is from ``make model MODEL_NAMES=ul_ring`` on the model
as it stands. The other two rows are from earlier runs, which did not record
the rules fired, and were not repeated.

How the models are built
------------------------

One rule is one clock cycle. Its parameters are the inputs of that cycle,
and every legal combination is explored. The rule computes the next state
from the registered state only, as the RTL does, so a decision made in one
cycle takes effect in the next. Symbol numbers are labels drawn from a
scalarset, so symmetry reduction folds states that differ only in naming,
and the order of symbols is kept by the timebase's list instead. Fields that
are not in use (an idle pipeline stage, a FREE slot's symbol) are undefined
so that they do not split states.

DL ring
~~~~~~~

The model has three slots, up to three symbols live in the timebase, three
beats per symbol and two payload beats per packet. Each slot holds one word,
which is cleared, owned by the symbol that last wrote it, or left over from
power-up. In each cycle the inputs choose:

- which of window open, window close, prefetch and play-out fire (any
  subset), or a time step alone,
- whether the MAC is idle, starts a packet for one of the live symbols, or
  sends the next beat of its packet.

Every kind of event fires in symbol order, and a symbol's own events come in
the order open, close, prefetch, play-out. The play-out comes at least three
cycles after the prefetch. Beyond that the spacing is free, so prefetches
that land inside the previous play-out are explored as well. The clear takes
three cycles, one more than the two-stage write pipeline, in the same way as
3,312 cycles of clear exceed the real write latency. The CTB read path is a
one-cycle bank stage in front of a three-entry buffer. Its ready comes from
registered state only.

The checks are:

- one slot per symbol among RECEIVING and PLAYING slots, at most one slot
  PLAYING, and a PLAYING slot always belongs to the play-out,
- no read is issued to a slot that is not PLAYING, and every release and
  advance meets a slot in the state it expects,
- a RECEIVING or PLAYING slot holds only its own writes or zero, and no slot
  that can be written or read holds power-up contents,
- every beat sent carries the symbol and the RE it was read for, so beats
  are in order and no stale beat is played,
- the first beat is ready on the play-out instant and no beat is missing
  during a send,
- from every state, all slots can return to FREE with the play-out idle, and
  another symbol can be played (Rumur liveness).

UL ring
~~~~~~~

The model has two slots, two live contexts, two columns per symbol (also two
beats per frame) and two sections per symbol. In each cycle the inputs
choose:

- a combiner action (idle, first beat of a symbol with or without a live
  context, next beat),
- whether a window opens, and which of the live contexts expire, any number
  of them together and with the open, or else a time step alone,
- whether the scheduler starts a frame from a FULL slot, and whether the
  MAC is ready.

Every context that falls due in a cycle is freed in that cycle, with its
slot, so both slots can be released together, by two expiries or by an
expiry beside an overrun or a drain. A window open counts the contexts
live before the cycle, so it never gets one that is freed in it.

The checks are:

- one slot per symbol, and every slot in use has a live context,
- a FULL slot holds exactly its own symbol in every column,
- a frame that has not been killed reads only a FULL slot of its own symbol,
  and every beat of a good frame is its own symbol's data, in column order,
- from every state, all slots can return to FREE, and another good frame can
  be sent (Rumur liveness).

What the models leave out
-------------------------

- Real time. Instants are ordered but not spaced by ns, so the configuration
  check, the holdoff after a step and the UL deadlines and pacer are not
  modelled. After a step, no window opens (DL) and no context opens (UL)
  until the slots or pipelines are empty, which is what the holdoff
  guarantees.
- Layers, rows and section descriptors. A slot is one word per column, a
  packet writes whole words, and the ingress accepts a packet whenever its
  symbol has an open window and a slot. Sequence numbers, length checks and
  the section table are left to the ingress tests.
- Reset in mid-traffic. The start state has every slot CLEAR with power-up
  contents, which also stands for contents left by a reset. A reset
  transition from every state would make both liveness checks pass
  trivially, so it is not included.
- At most one event of each kind per cycle, except the UL expiries, and
  only one packet or frame at a time.
- The UL model has no EDF order and no MTU split. Order is checked only
  within a frame.
- Counters. Which counter a dropped UL section goes to when an overrun and
  its context's expiry meet is left to the top-level tests
  (``top_ul_first_beat_at_expiry_m3`` to ``_p3``), because the ring's
  state after the cycle is the same either way.

Decisions
---------

The models needed these rules, which the RTL and the specification follow.

- A DL packet stops writing from the first beat whose slot no longer holds
  its symbol as RECEIVING. The bank multiplexer's check of the slot state
  alone is not enough (first counterexample below).
- The play-out releases one DL slot per cycle. When the play-out guard
  abandons a symbol in the cycle that loads the previous symbol's last beat,
  the guard release waits one cycle. An abandon in that cycle takes the slot through the ring
  instead, and the play-out does not count it a second time.
- An abandon drops every read still in the CTB, including one accepted in
  the abandon cycle. Those beats are taken and discarded ahead of any read
  of the next symbol, so the next fill holds only its own beats.
- An abandon overrides a prefetch or play-out event of the same cycle. A
  symbol whose play-out instant is the step cycle sends nothing.
- A UL slot becomes FULL only when its K-th column write has reached the
  banks (second counterexample).
- A frame on the wire is killed, for its remaining beats and its tuser, from
  the first cycle its slot is not FULL with its symbol, and the check runs
  every cycle, not only on reads (third counterexample). A frame started in
  the cycle its slot is released is killed at once.
- After an incomplete UL symbol, the next first beat reuses its slot. The
  ring pointer moves on only when a symbol completes, so an incomplete
  symbol never overruns the one pending before it.

Counterexamples
---------------

Each was found on an earlier form of the model. The fix is in the model as
it stands, and each case is a test.

.. list-table::
   :header-rows: 1

   * - model and earlier rule
     - failing case
     - test
   * - DL, a write is discarded only when its slot is not RECEIVING
     - A packet for symbol n is accepted, a time step abandons its slot, the
       slot is cleared and given to a later symbol, and then the packet's
       next beat arrives. It lands in the later symbol's slot, which then
       plays data of n. A MAC that holds tvalid low in mid-frame while the
       ring turns over reaches the same state without a step.
     - ``top_stalled_packet_reuse``
   * - DL, the guard release uses the release port whenever it fires
     - The prefetch of n + 1 comes in the cycle that loads the last beat of
       n. The end-of-play release of n and the guard release of n + 1 meet
       on the one release port, and one of them is lost, which leaves a slot
       PLAYING or RECEIVING for good.
     - ``top_prefetch_on_last_beat``, ``playout_guard_on_last_beat``
   * - DL, an abandon does not drop the reads in flight
     - A step comes between the prefetch and the play-out of n, while its
       reads are in the CTB. The first beat of the next symbol played is
       then a beat read for n.
     - ``top_step_playout``, ``playout_abort_during_fill``,
       ``playout_abort_mid_symbol``
   * - UL, the slot becomes FULL on the K-th combiner beat
     - The K-th column is still in the write pipeline when the slot turns
       FULL, so the bank multiplexer discards it, and the first frame
       carries an old column.
     - ``top_ul_full_after_last_column``
   * - UL, a frame is killed only by the CTB's read discard
     - A frame waits with tready low. Its context expires, and the combiner
       fills the slot with a later symbol before the frame's next read. The
       read finds a FULL slot and the frame ends as a good frame carrying
       the later symbol's column.
     - ``top_ul_release_under_stalled_frame``

PTP exchange
------------

The exchange pairs a Sync with its Follow_Up, and a Delay_Req with its TX
report and Delay_Resp, by sequenceId alone. Messages are lost, duplicated
and late, and the PHC can step while a timestamp is on its way. The model
checks that these cases never mix two exchanges in one sample.

How the model is built
~~~~~~~~~~~~~~~~~~~~~~

One rule is one cycle of the exchange. Its parameters choose whether a TX
report, an RX message, a due Delay_Req and a Sync timeout meet in that
cycle, and the rule handles them in the order of the interface
specification (report, message, timer, timeout). The master, the network, the MAC and the PHC move in rules of their
own between cycles, so every interleaving is explored.

- The master sends one-step and two-step Syncs with rising sequenceIds, the
  Follow_Up of a two-step Sync at any later point, and answers each
  Delay_Req that reaches it.
- The network holds two messages in order. Any of them can be lost or
  duplicated, and a Follow_Up or Delay_Resp of no live exchange can arrive
  (a foreign message that passed the tap's filters).
- The merge holds one pending Delay_Req, and a due one replaces it. The MAC
  sends it and returns a report, sends it and loses it on the way to the
  master, or loses it with no report. One report is in flight at a time.
- A step moves the epoch on. A Sync's ``t2`` is latched when it is sent, so
  a step can fall between the latch and the Sync's arrival.

Sequence numbers count modulo 3 in both directions. Each exchange also
carries a label that the design cannot see, and the checks compare labels.
The real sequenceId has 16 bits, so the model lets no number be reused
while a message, report or answer of an earlier exchange with that number
is still in flight. Each stamp carries a flag, also invisible to the
design, that is set when the PHC steps after the stamp was latched. The
epoch counts modulo 2, and a step is taken only while no live stamp is
already flagged. The design only compares a stamp's epoch with the current
one, so one step within an exchange at modulo 2 acts exactly as one to
three steps at modulo 4.

The checks are:

- an ms pairs the ``t2`` and the ``t1`` of one Sync, and an sm the ``t3`` of
  the report and the ``t4`` of the Delay_Resp of one Delay_Req,
- no sample is formed with a local timestamp of an older epoch, and no Sync
  of the current epoch is discarded,
- every message has an outcome in every state, and a message that a state
  does not expect stops the run as an error,
- from every state the exchange can return to waiting, with no Follow_Up
  awaited and no Delay_Req outstanding (Rumur liveness).

What the model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~

- Time. The Delay_Req timer may fall due in any cycle after the first Sync,
  and the Sync timeout in any cycle after a Sync taken, once per Sync.
- Values. Timestamps, corrections and the sample arithmetic are left to the
  unit bench, and so are counters, the configuration and reset.
- Four or more steps within one exchange, which the specification already
  excludes, and a Sync timeout that is off or longer than 2^16 Sync
  intervals (below).

Decisions
~~~~~~~~~

- A held two-step Sync is discarded (``SYNC_DISCARDED``) by the next Sync
  taken, by a Follow_Up of another sequenceId and by the Sync timeout
  (first and second counterexamples). The model lets the master reuse the
  held Sync's sequenceId only after the timeout has fired, because
  ``SYNC_TIMEOUT`` is far shorter than 2^16 Sync intervals. With the
  timeout off, a held Sync still pairs with the Follow_Up of the Sync 2^16
  later when every Sync and Follow_Up in between is lost.
- A duplicated Sync is taken as a Sync of the same exchange with a later
  ``t2``. It replaces a held two-step Sync (``SYNC_DISCARDED``) or forms a
  second ms, and the sequenceId cannot tell it apart. The checks accept it.
- A report whose Delay_Req has been replaced is stale, and so is a second
  report for the outstanding Delay_Req, which keeps its first ``t3``.

Counterexamples
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - earlier form of the model
     - failing case
     - test
   * - a Follow_Up of another sequenceId changes nothing
     - A two-step Sync is held and its Follow_Up is lost. The next Syncs
       are lost while their Follow_Ups arrive, and the Follow_Up whose
       sequenceId comes round matches the held Sync, so the ms pairs a
       ``t2`` and a ``t1`` of two different Syncs. The test checks that the
       first of those Follow_Ups now ends the wait and no ms is formed.
     - ``ts_proto_held_sync_seq_wrap``
   * - the same rule, and the master may not reuse the held sequenceId at
       all
     - The same loss leaves the master unable to send, and the exchange
       never leaves the wait (liveness), because the Sync timeout does not
       end it. The test checks that the timeout now ends the wait.
     - ``ts_proto_sync_timeout``
   * - the Sync timeout does not end the wait
     - Every Sync and Follow_Up after the held Sync is lost until the
       master's sequenceId comes round. The Follow_Up of that Sync matches
       the held one and the ms mixes two Syncs. The test holds a Sync past
       its timeout, with the timeout on and off.
     - ``ts_proto_held_sync_timeout``
   * - a step at any time
     - Two steps at modulo 2 fall between a Sync's latch and its arrival,
       so the Sync is taken with a ``t2`` from before both steps. At modulo
       4 the same needs four steps.
     - ``ts_proto_epoch_wrap``

