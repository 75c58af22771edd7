Protocol models
===============

We model-check the link layer, the transmit pipeline and the coherent build's
GO ordering in Murphi before and alongside the RTL. The models are small on
purpose. Sequence numbers, credit counts and GO counts wrap within a few
steps, and faults and resets are bounded, so every property is checked over
every interleaving at a size where requests, replays and resets collide.

There are three models in ``model/``:

* ``link.m`` is the link layer at message level: bring-up, replay, acks and
  NAKs, the credit bootstrap and cumulative credit returns, with lost and
  corrupted flits and link resets on either side.
* ``txpipe.m`` is the transmit pipeline cycle by cycle: the calendar, replay
  buffer reservation, NAK timing and replay restarts, at the specification's
  latencies.
* ``goorder.m`` is the coherent build's snoop and GO ordering with separate
  SNP credits, including requests that wait on snoops.

``make model`` runs all three (the fragment is ``model/model.mk``). Each model
is translated by rumur, compiled with ``cc -O2 -mcx16 -pthread`` and run. A
failed invariant, assertion or liveness property, a cover point never reached,
or a run longer than five minutes fails the target. Every model ends with its
cover points hit, so a model that quietly stops exercising a case also fails.

Results
-------

Measured with ``make model`` (rumur 2025.02.02, gcc 12.4, 8 threads, on a
machine shared with other jobs, load about 25). Times are those of the checkers' own runs.
The whole target took 247 s, most of the rest being compilation of the
generated C. A later run at lower load took 24 s for ``link.m`` and 9 s for
``txpipe.m``.

.. list-table::
   :header-rows: 1

   * - model
     - sizes
     - states
     - time
   * - ``link.m``
     - 3-bit seq, replay depth 2, 2 credits, counts modulo 8, 2 flits on each
       wire, retry limit 2, 2 faults, 1 reset
     - 2,072,612
     - 72 s
   * - ``txpipe.m``
     - 14-cycle calendar, 3-cycle NAK check, ``T_REPLAY`` 24, depth 4, 3-bit
       seq
     - 308,635
     - 41 s
   * - ``goorder.m``
     - 2 sides, 2 lines, 1 credit per channel, 2 messages on each wire
     - 33,520
     - 1 s

Link layer
----------

Two agents, the root and the endpoint, are joined by a FIFO wire in each
direction that holds two flits. A bounded number of faults either loses the
flit at the head of a wire or delivers it with a bad CRC, and one reset of
either side may come at any time. The flits and their fields follow the
specification (Link state and link reset, Replay, Channels and credits), with
these sizes:

* sequence numbers modulo 8, two replay entries, duplicate window of two;
* credit units in idle flits and in protocol flits with an even number;
* one channel with two credits, freed-credit counts modulo 8;
* the endpoint sends its ``GRANT`` and link traffic, and the root sends data.

Checked properties:

* Exactly-once, in-order delivery within one epoch. Each protocol flit carries
  a ghost message number modulo 16, twice the sequence range, so a duplicate
  taken for a new flit after a wrap is seen. A ghost bit marks flits sent
  before their sender's last reset, and data from another epoch than the
  accepted grant is an error.
* Credit conservation for the data channel: sender credits, plus messages
  scheduled and not yet delivered, plus ingress entries, plus freed credits not
  yet applied, equal the grant. An ingress overflow or a credit count above
  the grant is an error.
* Unexpected messages are errors: a second ``GRANT``, data before the grant,
  and an ack for a flit that was never sent.
* Liveness: from every reachable state, once faults and resets are used up,
  both sides reach ``ACTIVE`` with their own grant accepted, nothing
  unacknowledged, empty ingress and wires, and all credits back. A rule that
  ends the fault period early gives every state such a successor, so a hang
  cannot hide behind an unused fault.

Cover points show that the model reaches data after a sequence wrap,
duplicates, a NAK during a replay, a NAK while new flits wait in the calendar,
a credit return applied during discard, the replay timer, the retry limit, a
peer reset seen in ``ACTIVE`` and an init flit answered after the handshake.

What we decided for the model:

* Data flows one way. The directions are independent apart from the link
  fields, which still ride both ways, and one direction of data cuts the state
  space about 300 times.
* Every protocol flit holds exactly one message. The capability exchange is
  merged into ``ACTIVE``.
* The replay and NAK timers fire only when both wires are empty, which stands
  for timers longer than a round trip. The ack timer fires whenever an ack, a
  NAK or a credit return is due.
* Every replay start counts toward the retry limit, and any ack progress
  clears the count.
* A link reset and a full reset are the same reset here, since both restart
  bring-up from ``DOWN``.
* A side leaves ``INIT`` once it has received and sent an init flit with
  ``seen`` set, then sends one more. The specification's run of eight init
  flits before leaving differs only in how many losses it takes to reach
  CE-2.

What it leaves out: ``MGT``, ``CAP`` and reset-prepare, more than one channel,
per-flit caps and messages spanning flits, the replayed bit, the ack
coalescing counts, framing errors (they act as a bad CRC), and the endpoint's
wait for empty ingress before its ``GRANT``.

Transmit pipeline
-----------------

This model steps one cycle at a time. In each cycle the inputs are any ack,
a NAK, a calendar grant and an idle request, all chosen freely. A grant places
a new flit that starts 14 cycles later and is counted against the replay
buffer at once. A flit takes two cycles, and every launch reads or writes one
replay buffer entry. A NAK is checked in 3 cycles, after which nothing is
granted until its replay ends. The replay starts exactly ``T_REPLAY`` cycles
after the NAK and sends every flit unacknowledged at its start, oldest first,
including flits acknowledged while it runs. A NAK during a replay stops it
after the flit in progress, and its own replay restarts from the oldest flit.

Checked properties:

* No replay buffer entry is written while it holds an unacknowledged flit,
  and every replayed entry still holds the flit it was written with.
* Unacknowledged plus scheduled flits never exceed the replay depth.
* When a replay starts, the calendar is empty and no flit is in progress, so
  the replay begins after the last scheduled flit. No two flits overlap on
  ``pcs_tx``.

Cover points reach a NAK with flits in the calendar, a NAK during a replay, a
NAK before the previous replay has started, a replay of a full buffer, a
sequence wrap in the middle of a replay and an acknowledged flit replayed.

The model fixes three rules that the RTL must follow:

* ``T_REPLAY`` must be at least the NAK check, plus the calendar, plus one
  cycle, which is 18 (3 + 14 + 1). The specified 24 leaves 6 cycles for
  reading the replay buffer. At 17 a flit granted in the last cycle before the
  NAK is checked still occupies ``pcs_tx`` when the replay is due.
* An idle flit is not started in the cycle before a replay is due, because it
  would still be on ``pcs_tx`` when the replay starts.
* A running replay does not launch a flit in the cycle before another
  replay's start, so that start stays exact when two NAKs come three cycles
  apart.

The model keeps at most two replays due at once. It leaves out the replay
timer, which starts a replay the same way, the empty slot in every 4,096,
the contents of the link fields and the 13-cycle grants of responses.

GO ordering
-----------

Each side is home for one line and caches the other side's line, so both
directions carry requests, snoops, GOs and snoop responses. A cache requests
the peer's line, a home snoops its line back from the peer, and a cache may
drop its line silently, so that a new request can meet a snoop to the same
line. The receiver's executor takes REQ ingress in order, and a request to a
line with a snoop outstanding waits at the head. GOs and snoop responses are
taken at once, without waiting on link traffic. Each channel has one credit,
and a freed credit returns at once (the link model covers its path).

The transmit side never packs a snoop while a GO to the same line accepted
before it is still unpacked. The receiver records with each snoop the count of
GOs unpacked before it and delivers the snoop only after that many GOs have
been delivered.

Checked properties are single ownership (a home that holds its line means the
peer's cache does not), no deadlock (rumur's deadlock check), and the
liveness property that every request and snoop completes. An unexpected GO or
snoop response is an error. Cover points reach a snoop waiting for an earlier
GO, a GO waiting for an RSP credit and a request waiting for a snoop to its
line.

It leaves out data, completions other than GOs, more than two lines and the
64-entry tracker limit.

Counterexamples
---------------

Each counterexample below is a short trace that a directed test in the
two-instance testbench can reproduce. The first three were found in the
protocol as first written and changed it. The others confirm that a rule of
the specification or of the RTL is needed, and show what breaks without it.

.. list-table::
   :header-rows: 1

   * - id
     - model
     - failure
     - fix
   * - CE-1
     - ``link.m``
     - stale init flit completes the handshake after a reset
     - hold in ``DOWN`` after every reset
   * - CE-2
     - ``link.m``
     - lost end of the init exchange leaves the link hung
     - answer init flits after leaving ``INIT``
   * - CE-3
     - ``link.m``
     - lost credit return on a quiet link is never resent
     - keep-alive idle flit
   * - CE-4
     - ``txpipe.m``
     - replay overlaps the last scheduled flit
     - ``T_REPLAY`` at least 18
   * - CE-5
     - ``txpipe.m``
     - idle flit overlaps the replay start
     - no idle flit in the cycle before a replay
   * - CE-6
     - ``txpipe.m``
     - earlier replay overlaps a later replay start
     - no replay launch in the cycle before a start
   * - CE-7
     - ``goorder.m``
     - deadlock with snoops on REQ credits
     - separate SNP credits and ingress
   * - CE-8
     - ``goorder.m``
     - snoop overtakes a GO without the transmit rule or the receiver count
     - both rules kept

CE-1, stale init flit after a reset
  The endpoint leaves ``INIT`` and its last init flits (``seen`` set) are
  still on the wire. The root's first ``GRANT`` (sequence 0) is also on the
  wire when the root takes a link reset and goes straight back to ``INIT``.
  The root then receives the endpoint's old init flit with ``seen`` set,
  sets its own ``seen`` and leaves ``INIT`` having sent no init flit with
  ``seen`` clear. The endpoint never learns of the reset. It accepts the old
  ``GRANT`` and acknowledges sequence 0, which the root's new epoch has not
  sent. With other timings the root's new ``GRANT`` is dropped as a
  duplicate, or old data is delivered into the new epoch.

  Fix: after every reset (link or full) a side stays in ``DOWN`` for at least
  one round trip plus the peer's run of init flits, sending nothing and
  dropping everything received. The model lets ``DOWN`` end only once no flit
  sent before the reset and no peer init flit is left on either wire. A seen
  bit alone cannot tell an old init flit from a new one, and a reset clears
  any epoch number, so we chose a time bound.

  Directed test: bring the link up, then write ``CTRL.LINK_RESET`` on the
  root within a few flit times of the endpoint leaving ``INIT``, while the
  root's ``GRANT`` is still in the link model. Expect both sides to take a
  link reset, bring-up to run again, and no message of the old epoch to be
  accepted in the new one.

CE-2, lost end of the init exchange
  Both sides send init flits with ``seen`` clear and then set. The endpoint
  receives the root's ``seen`` and leaves ``INIT``. Every init flit with
  ``seen`` set that the endpoint sent is lost (two in the model, nine under
  the specification's run of eight). The root stays in ``INIT`` waiting for
  one, and the endpoint waits in ``BOOT`` for a ``GRANT`` that the root never
  sends. No timer covers this, because the endpoint has nothing
  unacknowledged.

  Fix: a side that has left ``INIT`` answers every good init flit with
  ``seen`` set by sending one more init flit with ``seen`` set, until it has
  received its first good idle or protocol flit from the peer.

  Directed test: drop every endpoint-to-root flit from the endpoint's first
  init flit with ``seen`` set until it has left ``INIT``. Expect the link to
  reach ``ACTIVE``.

CE-3, lost credit return on a quiet link
  The root sends two data messages with its two credits, and the endpoint
  accepts and acknowledges them. The endpoint frees both entries and sends an
  idle flit carrying count 2, which is lost. Its counts now equal those last
  sent, so no further idle flit is sent, and the root waits for credits that
  never return. With a whole channel's credits this hangs that channel.

  Fix: when no flit has been sent for ``T_KEEP`` cycles, an idle flit with the
  credit unit is sent. The model sends a keep-alive idle flit whenever both
  wires are empty.

  Directed test: exhaust the root's REQ credits with requests that need no
  further traffic from the endpoint, and drop the idle flit that carries the
  endpoint's final count. Expect the root's credits to be restored within
  ``T_KEEP`` cycles and the next request to be granted.

CE-4, replay overlapping the last scheduled flit
  With ``T_REPLAY`` at 17, a flit is granted in cycle 17, two cycles after a
  NAK in cycle 15 and before the NAK is checked. It starts in cycle 31 and is
  still on ``pcs_tx`` in cycle 32, when the replay is due. The specified 24
  passes.

  Directed test: grant a write in the last cycle before the NAK is checked
  (two cycles after the last beat of the NAK-carrying flit). Expect the first
  replayed beat exactly 24 cycles after the NAK and after the last beat of
  that write's flit.

CE-5, idle flit before a replay
  Without the rule, an idle flit for an ack starts one cycle before a replay
  is due and overlaps its first beat.

  Directed test: NAK a flit while an ack is due and nothing else is
  scheduled. Expect the replay's first beat exactly ``T_REPLAY`` cycles after
  the NAK.

CE-6, two NAKs three cycles apart
  Without the rule, the first replay launches a flit one cycle before the
  second replay's start, and the two overlap.

  Directed test: send two NAK-carrying flits three cycles apart with flits
  unacknowledged. Expect each replay to start exactly ``T_REPLAY``
  cycles after its NAK and the second to restart from the oldest flit.

CE-7, snoops on REQ credits
  Each side's cache is granted the peer's line, drops it silently and
  requests it again, while each home snoops its line back. Each new request
  waits at the head of the peer's REQ ingress for the snoop to its line, and
  each snoop waits for the REQ credit that the other request holds. Nothing
  moves. With separate SNP credits and ingress the model has no deadlock.

  Directed test: in the coherent build, hold the requests from both sides at
  the head of REQ ingress while snoops to the same lines are outstanding, with
  REQ credits exhausted. Expect the snoops to be delivered and the requests
  to complete.

CE-8, snoop overtaking a GO
  Without the transmit rule, a snoop is packed ahead of an earlier GO to its
  line (the GO may be waiting for an RSP credit). The cache answers that it does not hold
  the line, the home takes it back, and the GO then arrives, so both hold the
  line. Without the receiver's count the same happens when the GO sits in RSP
  ingress behind the snoop's delivery.

  Directed test: the requirement's case of a snoop queued behind a GO whose
  channel has no credits, with the receiving agent slow to take GOs. Expect
  the snoop to be delivered after the GO.

Changes to the specification
----------------------------

The models forced these changes, which are now in the interface
specification and the RTL:

* After any link reset or full reset, a side stays in ``DOWN`` for
  ``LINK_HOLD`` cycles before ``INIT``, sending nothing and dropping
  everything received. ``LINK_HOLD`` must exceed the round trip plus the time
  to send the peer's run of init flits (CE-1).
* A side that has left ``INIT`` answers each good init flit with ``seen`` set
  with one init flit with ``seen`` set, until it receives its first good idle
  or protocol flit (CE-2).
* When no flit has been sent for 255 cycles, an idle flit is sent, even if the
  credit counts equal those last sent (CE-3).
* The replay and NAK timers must exceed the round trip, and the replay timer
  must exceed the ack timer ``ACK_CFG.T``, or they cause needless replays and
  retry-limit resets.
* ``T_REPLAY`` is at least the NAK check plus the calendar plus one cycle.
  No idle flit and no replayed flit is launched in the cycle before a replay
  is due (CE-4 to CE-6).
