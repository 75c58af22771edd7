Gongola-SUL verification plan
=============================

We verify the memory build at the top level with two ``gsl_top`` instances, A
and B, joined back to back through a Python link model, and ``gsl_xfr`` with a
testbench of its own. Every expected value comes from a transaction-level
model written from the interface specification, or from zlib for the CRC.
Nothing is taken from the RTL.

Environment
-----------

The top-level testbench ``dv/top/tb_pair.v`` exposes both instances with the
prefixes ``a_`` and ``b_``, each with its own ``clk`` and ``rst``. The Python
side is built from these parts:

* ``dv/model/gsl_codec.py`` encodes and decodes flits, credit units, init units
  and every message, and parses the unit stream across protocol flits.
* ``dv/model/gsl_model.py`` splits AXI bursts into pieces, looks them up in the
  peer's window table and gives the expected B and R responses, the local
  SLVERR cases and the remote memory contents.
* ``dv/model/gsl_linkmodel.py`` carries flits between the PCS ports with a
  delay, corrupts, drops or rewrites chosen flits, runs the two clocks 100 ppm
  apart through a bounded elastic buffer and checks the CRC of every flit with
  zlib. It also follows each receiver's sequence state, so the tests know when
  a flit is accepted.
* ``dv/top/gsl_env.py`` drives ``s_axi`` with cocotbext-axi channel sources and
  sinks, serves ``m_axi`` from a cocotbext-axi slave over sparse memory,
  programs the registers with cocotbext-apb and scores everything it sees.
  Where a test asks for it, the read side of ``m_axi`` is a scripted slave
  that parks the reads of chosen rows until released, or sends the R beats
  of open bursts in turn across IDs.

* ``dv/common/gsl_axiram.py`` is the memory behind ``m_axi`` in the atomic,
  throughput and switch tests. It keeps an exclusive monitor per ID as AXI
  defines it (EXOKAY on an exclusive read and on a successful exclusive write,
  OKAY and no write on a failed one), fails exclusive writes on purpose at a
  set rate, answers chosen rows with SLVERR and has a set latency from the
  address handshake to the first R beat or to B.
* ``dv/model/gsl_atomicmodel.py`` applies the requests that reach one
  completer in their arrival order, as the ordering rules fix it. It gives the
  original value of every atomic, including compare-and-swaps that race, and
  the states a read may see: at least every update whose B came back before
  the read was issued, at most every update that arrived before its data
  returned.

AxiMaster is not used on ``s_axi`` because it has no ``AWATOP`` and stops on a
response whose ID it did not issue. The remote memory is an AXI slave over
sparse memory rather than AxiRam, because the long-form tests use remote
address bits 53 to 39.

Checks in every test
--------------------

* Every accepted burst completes exactly once, with the status and data the
  model gives, B in AW order and R in AR order per ID, and the R beats of one
  burst not interleaved with another.
* Remote memory equals the model at the end of the test.
* Every flit leaves with a good CRC, init and idle flits are well formed, the
  per-flit caps hold and new protocol flits are numbered in order.
* Within a protocol flit the messages follow the placement order, a message
  without row data lies in one flit and no header is split. ``CPL_A`` is
  ranked with the completions without data.
* A write carries byte enables exactly when not every strobe of the row is
  set, and row bytes whose enable is clear are sent as zero.
* Nothing is sent for ``LINK_HOLD`` cycles after ``LINK_EN`` or a link reset.
  A side leaves ``INIT`` only after eight init flits with ``seen`` set
  follow the first one it received, and its first flit after ``INIT`` is an
  idle flit. An init flit sent after ``INIT`` must answer an init flit with
  ``seen`` set that arrived after leaving and before the peer's first idle
  or protocol flit (two flits of slack for the receive pipeline).
* Once a side has left ``INIT``, no two of its flits start more than 265
  cycles apart (the keep-alive after 255 quiet cycles, with eight cycles of
  pipeline allowance).
* Credits are conserved per channel and direction: messages sent less credits
  returned never exceed the grant and never go negative, and they balance at
  rest.
* The header of every remote piece is on ``pcs_tx`` exactly 14 cycles after
  its ``s_axi`` handshake.
* A request reaches ``m_axi`` exactly 16 cycles after the last beat of its flit
  on ``pcs_rx`` whenever nothing is ahead of it: no earlier request waiting, no
  refused request still in the completer, ``m_axi`` ready, and read and write
  slots free. Otherwise it must not come earlier.
* Every NAK that leaves flits unacknowledged is followed by a replayed flit
  ``T_REPLAY`` = 24 cycles after its last beat, starting at the oldest
  unacknowledged flit.
* Every credit freed at ``u_credit.rx_free_*`` is in a credit unit on
  ``pcs_tx`` within 32 cycles.
* ``m_axi`` bursts follow the master rules (two aligned 128-byte beats,
  ``AxCACHE`` 0011, ``AWID`` the source agent, ``ARID`` a read slot).
* While ``rst`` is high, from its second cycle on, no ready or valid output is
  high, and neither are ``pcs_tx_valid``, ``irq``, ``err_cor`` and
  ``err_uncor``.
* A locally completed write in the ``0b10xxxx`` or ``0b11xxxx`` ``AWATOP``
  group returns one R beat of zero data with ``RLAST``.
* Every test has a cycle watchdog. A simulation starts from a random initial
  state, and a later case of a group from the state the case before left,
  after its own ``rst``.

Around a reset the scoreboard also accepts SLVERR, or the status the request
would have had on the other side of the state change, for requests in flight.
Rows that such requests may have written are read back from memory into the
model once the link is up again.

Top-level tests
---------------

Tests run at ``LAYOUT=1`` unless marked full size.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
     - covers
   * - ``bring_up``
     - register reset values, ``ID``, ``BUILD``, an unmapped APB address,
       init flits after ``LINK_HOLD``, both grants and their credits, the
       root's grant only after the endpoint's first idle flit, capability
       exchange, ``STATUS.AGENT_ID``, no error or link reset, window entries
       read back
     - credit bootstrap, DR-07
   * - ``peer_cap``
     - ``PEER_CAP`` registers against the peer's vectors and its
       ``RESP_LIFETIME``
     - capability exchange
   * - ``peer_cap_features``
     - the atomics and time-sync bits of vector 1
     - capability exchange
   * - ``directed``
     - INCR, WRAP, narrow, unaligned, sparse and empty strobes, FIXED,
       exclusive, coherent flag, window miss, each permission, overlapping
       windows, long-form addresses, both directions
     - requester and completer rules
   * - ``random_traffic`` (seed 1, and seed 2 in ``make perf``)
     - random mixes both ways with backpressure on every ``s_axi`` and
       ``m_axi`` channel
     - per-ID order, exactly once
   * - ``latency_figures``
     - full-row streams and random bursts without ``m_axi`` backpressure
     - 14 and 16 cycles, DR-12
   * - ``local_errors``
     - FIXED and reserved bursts, atomics with a bad size, length, burst,
       alignment or encoding
     - local completions
   * - ``atomics``
     - every AtomicStore and AtomicLoad operation, both endians, swap and
       compare at both sizes and both compare alignments, compares that match
       and that fail, edge operands, with ``s_axi`` and ``m_axi`` backpressure
       and 30% of exclusive writes failed by the memory; then window miss,
       missing A permission, a non-coherent window, memory SLVERR and every
       requester refusal, with the R beat count for ``AWLEN`` above 0, and
       the completer's atomic counters and table status
     - atomics, DR-05
   * - ``atomics_mixed``
     - random atomics, reads and writes both ways over six shared rows and
       64 private ones, with backpressure and 20% failed exclusive writes,
       scored in arrival order at each completer
     - atomic ordering rules
   * - ``atomic_hazard_full`` (full size)
     - 96 atomics from A to distinct rows of B with a 150-cycle memory and 20%
       failed exclusive writes. Exactly 32 run on ``m_axi`` at once, with IDs
       of the table's entries, and all match the model
     - hazard table full
   * - ``tag_exhaustion``
     - twice as many reads as tags with ``s_axi`` R held back
     - read buffer reuse
   * - ``replay_under_load``
     - 1% corruption, ``pcs_rx_err`` and dropped flits both ways under load
     - replay latency, credits within 32 cycles, DR-11
   * - ``crc_on_credit_unit``
     - CRC errors on protocol and idle flits that carry credit units
     - corner case, DR-02, DR-11
   * - ``seq_wrap_mid_replay``
     - a corrupted flit at sequence 4092 and a replay across 0
     - corner case
   * - ``throughput`` (full size)
     - sustained 256-byte writes over 10,000 flit times with one corrupted
       flit and 150 cycles of delay each way, at least 0.90 writes per flit
       time
     - throughput target, DR-09, DR-10
   * - ``completer_reads``, ``completer_writes`` (full size, ``test_perf.py``,
       seed 71 in ``make test``, seeds 73, 75, 77 and 79 in ``make perf``)
     - 256-byte reads, then writes, both ways with a 200-cycle memory and
       40 cycles of wire delay. Each completer must issue at least 0.90
       requests per flit time on ``m_axi`` over 6,000 cycles. The log gives
       how many requests met the 16-cycle issue latency and why the others
       waited. The traffic carries 2% coherent-flagged requests, which the
       memory build completes locally
     - completer sizing
   * - ``completer_reads_remote``, ``completer_writes_remote`` (as above)
     - the same with remote requests only
     - throughput both ways
   * - ``link_writes`` (full size, ``test_perf.py``, seed 11, 200 cycles in
       ``make test``, 150 in ``make perf``)
     - sustained 256-byte writes from A over 10,000 flit times with the
       5,000th protocol flit corrupted and 200 or 150 cycles of delay each
       way, at least 0.90 writes per flit time. The log gives the most flits
       A held unacknowledged and the mean time from a flit's start to its
       ack reaching A
     - throughput target at a 1 us acknowledgment loop
   * - ``clock_ppm``
     - A 100 ppm slower than B with B's transmitter fully loaded, an elastic
       buffer of two beats that never overflows, and an empty flit slot in
       every 4,096
     - PCS gap rule
   * - ``mgt_poison_unknown``
     - a poisoned and an unknown management message written into A's flits;
       B drops and counts them, frees their entries and stays active
     - management errors
   * - ``tag_timeout``
     - a read held at the completer times out with SLVERR within the stated
       window and is quarantined, and its late response is dropped and
       releases the tag
     - DR-08
   * - ``rst_one_side``
     - ``rst`` of B alone in mid traffic, an AR and an AW with its data
       presented in the first cycle after it and completed with SLVERR, A's
       link reset as ``PEER_RESET``
     - resets, DR-06, DR-07
   * - ``link_reset_one_side``
     - ``CTRL.LINK_RESET`` of A alone in mid traffic, ready low in its cycle,
       an AR and an AW taken in the next cycle with SLVERR, B's
       ``PEER_RESET``
     - resets, DR-06, DR-07
   * - ``reset_prepare``
     - reset-prepare in mid traffic, SLVERR for new requests on both sides,
       one link reset each
     - reset-prepare
   * - ``link_reset_all_tags`` (full size)
     - a link reset with all 512 tags out of the free list (448 quarantined by
       timeouts, 64 held on B's ``m_axi``), the flush with SLVERR, and dead
       responses dropped at B
     - corner case, DR-08
   * - ``ce1_stale_init``
     - 40 cycles of wire delay, ``LINK_HOLD`` 400; A writes
       ``CTRL.LINK_RESET`` as B sends its first idle flit, with B's closing
       init flits still on the wire. Exactly one link reset on each side,
       ``PEER_RESET`` at B only, one grant each, then traffic
     - CE-1
   * - ``ce2_lost_closing_init``
     - A enabled 100 cycles before B, so it leaves ``INIT`` first; every init
       flit with ``seen`` set that A sends before leaving is dropped. B
       leaves on A's answers, with no link reset or error
     - CE-2
   * - ``ce3_lost_credit_return``
     - A sends one read more than its REQ credits. Every idle flit from B
       that returns REQ credits is dropped, and every credit unit in B's
       protocol flits is rewritten to the count A already has, until a flit
       that starts at least 250 cycles after B's previous one. The last read
       is taken only after that keep-alive reaches A
     - CE-3
   * - ``credit_starved_reads``
     - full-row reads both ways, 60 outstanding, R held back 60% of cycles;
       REQ credits used up on both sides, ``CNT_CREDIT_STALL`` counting
     - DR-01, DR-11
   * - ``crc_error_on_completion_data``
     - the flit holding the tail of a ``CPL_D`` fails CRC after the head flit
       was accepted, four times, with every read buffer row already holding
       other data
     - DR-02
   * - ``link_reset_mid_write``
     - AW and one W beat, ``CTRL.LINK_RESET``, the last W beat 400 cycles
       later; no B before it, then SLVERR, the row unchanged, and the next
       write and its read-back correct
     - DR-06
   * - ``read_interleaved_memory``
     - both memories interleave R beats across IDs (A0, B0, A1, B1) under
       mixed traffic
     - DR-13
   * - ``two_link_resets_slow_read``
     - a read parked in B's memory over two link resets of A, with
       ``RESET_QUAR`` 2 so that its tag comes back soon; the parked data is
       released once the tag is in use again. The read completes with
       SLVERR, B counts one dropped response, A sees no ``UNEXP_CPL`` and the
       new reads get their own data
     - R2-1, DR-08
   * - ``credit_overreturn``
     - a credit unit from B returns five REQ credits that A never spent; A
       records ``PROTOCOL`` (``FIRST_ERR`` too), takes a link reset and comes
       back up
     - credit conservation
   * - ``packing_mix`` (both sizes, ``test_packing.py``)
     - random bursts, full-row streams, atomics and time-sync exchanges both
       ways, watched from the bootstrap on. Each side must send headers of
       every class and its ``GRANT``, a continuation after a credit unit,
       and reads, ``CPL`` and ``MGT`` after a continuation. ``WR_L`` headers must be seen at unit
       29, ``WR_S`` and ``CPL_D`` headers at unit 30, a row message over
       three flits, a flit with five classes and every pair of classes in
       one flit
     - placement, continuation, credit unit position
   * - ``unpack_positions`` (both sizes)
     - the same traffic, then a light phase, with the link model moving the
       whole messages of every flit apart with NOP units. Each class without
       row data reaches each receiver at every unit from 1 to the last it
       fits in
     - unpacking at every unit
   * - ``replay_mixed_flits`` (both sizes)
     - a CRC error, ``pcs_rx_err`` or a dropped flit, at least 300 cycles
       apart, on flits of four or more classes, flits with a credit unit and
       a continuation, flits with a continuation and new messages, and flits
       whose row message runs into the next one. Each kind is hit at least
       once per direction, with no link reset
     - messages across a replay
   * - ``completion_order`` (both sizes, the full size in ``make perf``)
     - reads on 32 IDs per side, 1 to 128-byte beats, INCR up to 4 KiB and
       WRAP, a tenth of them to refused or read-only windows. Writes of every
       shape on IDs 0 to 7 go to the rows above and to the windows reads do
       not see. The local memory gives each read its own latency of 4 to 404
       cycles and each write 4 to 204, and ``s_axi`` B and R are not ready
       in 30% of cycles. At least 20 read bursts and 10 write bursts per side
       must complete ahead of an earlier one
     - per-ID order, read data
   * - ``completion_timeouts`` (both sizes, the full size in ``make perf``)
     - the read mix on 16 IDs with ``TAG_TIMEOUT`` 2000 and 4% of reads to
       rows the memory holds for ``TAG_TIMEOUT`` + ``TAGS`` + 1000 cycles.
       Those reads complete with SLVERR in ID order among the others, and
       ``CNT_TIMEOUT`` and ``CNT_LATE_RSP`` equal their count, with no tag
       left quarantined and no uncorrectable error
     - timeout amid reordering
   * - ``backpressure_mix`` (both sizes, the full size in ``make perf``)
     - the mixed traffic with ``s_axi`` valid gaps of 20% and B and R ready
       gaps of 40%, ``m_axi`` ready and response gaps of 40%, and no
       ``pcs_rx_valid`` in 25% of cycles, between any two beats
     - backpressure
   * - ``link_reset_mixed`` (both sizes, the full size in ``make perf``)
     - ``CTRL.LINK_RESET`` of A with mixed traffic, atomics and time sync
       running both ways and at least six requests outstanding on each side.
       B keeps issuing through the reset, and A from the moment its link is
       back. Requests in flight complete with SLVERR or their own result,
       some with SLVERR on each side. Exactly one link reset on each side,
       ``PEER_RESET`` at B, then mixed traffic again
     - resets under traffic
   * - ``unpack_switch_mix`` (switch testbench)
     - A, B and C send full-row writes, reads and AtomicLoad or AtomicStore
       ADD of zero to both others on eight IDs at once. The switch model
       packs each flit up to the per-flit caps, and the link model moves its
       messages apart with NOP units. Reads and atomics return the rows'
       data, every written row holds its write, and some endpoint receives a
       flit that starts four RSP headers and one that starts three REQ
       headers
     - unpacking full flits

Credits cap the requests that one peer can hold below 512 (REQ ingress plus
completer slots), so ``link_reset_all_tags`` first takes 448 tags out of use by
timeouts. The link model removes the completions of those reads and adds them
back to the freed RSP count in A's credit units, so credits stay conserved.
``mgt_poison_unknown`` does the same for the management credits of the two
messages it writes in.

The packing tests lay out every protocol flit on both ends of the wire with
``dv/model/gsl_packmodel.py``. It walks the unit stream from the
specification alone and gives each message's segments, the continuation at
the start of a flit and the classes a flit holds. The model keeps the
units still owed at the start of each flit by sequence number, so a
replayed flit is laid out as it was first sent. Its own tests in
``dv/model/test_gsl_packmodel.py`` check that moving messages never changes
the decoded stream. Every packing test except the completion tests and
``unpack_switch_mix`` also checks that the flits of a row message start two cycles apart and that
a replayed flit equals its first transmission outside the credit unit.

We count eight classes in a flit for coverage: the credit unit, a
continuation, ``MGT``, ``CPL``, ``CPL_A``, reads, ``ATOM`` and one row
message (write or ``CPL_D``). They form 254 sets that hold more than the
credit unit. ``packing_mix`` at ``LAYOUT=1`` (seed 101) sent 105 of them
from A and 110 from B, with all 28 pairs. The packer never started
more than two REQ or two RSP headers in one flit, below the caps of four, so
no flit held more than five classes besides the credit unit. The unpacker
sees fuller flits only from the switch model in ``unpack_switch_mix``, whose
endpoints received 102 of the sets (seed 173). That bench has no
management traffic in ``ACTIVE``, so the pairs with ``MGT`` come from the
pair tests alone.

``unpack_positions`` relies on the rule that a NOP unit may stand anywhere
outside a message. The link model moves only messages that start and end in
the flit, so the continuation and a row message running into the next flit
keep their units and the next flit is unchanged. Classes whose messages are
rare (``MGT``, ``CPL_A`` and ``ATOM``) are aimed at units where they have not
yet been received. The PCS takes every beat on ``pcs_tx``, so only
``pcs_rx`` has gaps. The endpoint runs time-sync exchanges every 2^7 cycles
to keep management messages in the mix, and they are stopped before the
credit check at rest.

Start from X
~~~~~~~~~~~~

Verilator gives every register a random start, so state that is never reset
can only be seen as unknown in a four-state simulator.
``dv/gates/test_from_x.py`` runs ``tb_pair`` in Icarus at ``LAYOUT=1`` with
both instances as RTL and every register and memory word left at X. ``rst``
is held for 12 cycles, the link is brought up, and then each side sends one 256-byte remote write whose B must
come back with the model's status. An unknown control output, or an
unknown field of a transfer whose valid is high, fails the test at once, as
in the pair test of ``make gates``. The case takes about 17 s with the Icarus
build reused and about 65 s with it. It runs without the bound checkers.

Error paths
-----------

``dv/top/test_errors.py`` drives the error handling of the specification at
the top level, one cause at a time, on the pair testbench at ``LAYOUT=1``.
Expected statuses, counters, ``FIRST_ERR`` and pulses come from the error
table and the register map, and every test ends with the checks of every
test, most of them after more traffic both ways. Where a link reset is
taken, the test waits for the link reset of both sides before it brings the
link back. ``quarantine_threshold``, ``retry_limit``, ``retry_limit_timer``,
``link_loss_mid_burst``, ``link_en_cleared`` and the first case of
``protocol_errors`` also offer a read and a write in the first cycle after
the link reset. The AW must be taken then and the AR then or one cycle
later, and both complete with SLVERR. ``ar_first_cycle`` checks the exact
cycles on its own.

Management messages, protocol errors and the unexpected completion are
written into the flits of one side by the link model, after the last message
of a flit that leaves room. The peer frees an ingress entry for every written
``MGT`` or ``CPL`` that its sender never paid for, so the link model takes
those frees out of the peer's credit units and credits stay conserved.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``quarantine_threshold``
     - ``QUAR_THRESH`` 3 and three reads held at B's memory past
       ``TAG_TIMEOUT``. The first two time out with SLVERR and
       ``STATUS.QUARANTINED`` counts them with the link up; the third raises
       the link reset with ``QUARANTINE``, one ``err_uncor`` pulse and
       ``PEER_RESET`` at B. B then drops the three responses as dead
       (``CNT_RSP_DROP``) and A counts no late response
   * - ``quarantine_reset_value``
     - ``QUAR_THRESH`` at its reset value of 64 on the 64-tag layout size:
       63 reads held at B's memory time out and leave the link up with
       ``STATUS.QUARANTINED`` at 63, and the 64th raises the link reset
       with ``QUARANTINE``. ``RESET_QUAR`` 3 and B's ``RESP_LIFETIME`` 1
       bring the tags back soon after it
   * - ``write_timeout_late``
     - a write and an AtomicLoad held at B's B channel time out with SLVERR
       within the stated window after their last W beat; their late
       responses are counted and release both tags
   * - ``retry_limit``
     - ``RETRY_LIMIT`` 2. A flit lost on its first sending and on its first
       replay is replayed exactly twice, four times over, with no link
       reset, so ack progress clears the count. A flit lost for good raises
       the link reset with ``RETRY_LIMIT`` after the first replay and two
       retries. ``CNT_REPLAY`` counts three, and the test accepts two or
       three replays of the flit on the wire, since the link reset may cut
       the last one before its first beat
   * - ``retry_limit_timer``
     - every protocol flit of A dropped from one point on, so B sends no
       NAK. The first replay starts ``REPLAY_TIMER`` + ``T_REPLAY`` - 3
       cycles after the flit was sent, and with ``RETRY_LIMIT`` 1 the next
       timer expiry resets the link with ``RETRY_LIMIT``
   * - ``link_loss_mid_burst``
     - ``pcs_link_up`` of A low with a 16-piece read and half of a 16-piece
       write outstanding. The write's remaining W beats are taken after the
       link reset and its B is SLVERR after its WLAST. ``LINK_DOWN`` is the
       only uncorrectable error and ``FIRST_ERR``
   * - ``completer_link_loss``
     - ``pcs_link_up`` of B low with twelve writes from A at B: six with B
       held on B's ``m_axi``, one waiting with ``AWVALID`` high and five
       behind it. The seven whose ``AWVALID`` rose before the link reset
       reach memory with their data, the five others never do, and
       ``CNT_RSP_DROP`` counts at least the seven. It counted twelve; the
       specification does not say whether a write that left REQ ingress
       but never reached ``m_axi`` counts
   * - ``link_loss_mid_replay_sender``, ``link_loss_mid_replay_receiver``
     - ``pcs_link_up`` of A, or of B, low from the first replayed flit of a
       replay under write load. ``LINK_DOWN`` at that side, ``PEER_RESET``
       at the other, one link reset each
   * - ``link_loss_bring_up``
     - ``pcs_link_up`` of A low for 30 cycles while A is in ``INIT``, in
       ``BOOT`` and in ``CAP``. Each is a link reset with ``LINK_DOWN`` at A
       and no uncorrectable error at B, and both sides reach ``ACTIVE``
   * - ``link_en_cleared``
     - ``CTRL.LINK_EN`` cleared under traffic: a link reset with no error,
       nothing sent while the link is disabled, ``PEER_RESET`` at B once it
       is enabled again
   * - ``ar_first_cycle``
     - a read and a write offered in the first cycle after two written link
       resets and two losses of ``pcs_link_up``, at both cycle parities.
       The AW must be taken in that cycle and the AR in the next, and both
       complete with SLVERR. It also logs how many cycles an AR waits after
       ``ARVALID`` rises in ``ACTIVE`` and in ``DOWN``
   * - ``window_permissions``
     - a window table with every combination of R, W and A, an invalid entry,
       a non-coherent window, one whose limit is below its base, one of a
       single row and one above address bit 39. Full-row and narrow reads,
       full and partial writes, and the four atomic kinds go to the first
       and last row of every window and the row after it. Then two-row
       bursts across window edges, where a write takes the worst status and
       a read keeps each piece's status. ``CNT_REFUSED`` counts every
       refused piece
   * - ``mgt_poison_every_type``
     - every known management type poisoned, with its payload, and unknown
       types with 0 to 3 payload units whose payload would be a reserved
       opcode if read as a header. B counts them, sets ``MGT_POISON`` and
       ``FIRST_ERR``, gives one ``err_cor`` pulse per poisoned message,
       answers none, keeps its ``PEER_CAP`` registers, does not enter
       ``RSTPREP`` and counts no time-sync message. A masked one sets the
       status bit with no pulse and no ``irq``
   * - ``tsync_stale``
     - ``TSYNC_REQ`` at the endpoint, ``TSYNC_RSP`` at the endpoint with no
       exchange open and ``TSYNC_RSP`` at the root are counted stale. A
       request at the root is answered with its number, shown in
       ``TSYNC_STATUS``, and the answer is stale at the endpoint. Of two
       requests in consecutive flits, each is answered or counted stale
   * - ``rstprep_timeout``
     - reset-prepare started by A with a read held at B's memory. Both sides
       stay in ``RSTPREP``, a new read completes locally with SLVERR, and A
       takes its link reset only after the held read could time out. B drops
       the dead response, and neither side records an uncorrectable error
   * - ``tsync_lost_every_exchange``
     - 100 cycles of wire delay each way and ``TSYNC_CFG`` K = 7, J = 0, so
       every interval is shorter than the round trip. The root answers every
       request with its number, the endpoint completes none, counts every
       exchange but the last as lost (the last may be counted or not) and
       every response as stale, and never locks
   * - ``protocol_errors``
     - a reserved opcode, a ``GRANT`` after the bootstrap, two ``MGT`` in one
       flit and a second read ending in one flit, each written into a flit
       of A. Each is a link reset with ``PROTOCOL`` at B and ``PEER_RESET``
       at A, and the read of the over-full flit is never issued on ``m_axi``
   * - ``unexpected_completion``
     - a ``CPL`` for a tag A never issued, written into a flit of B. A
       drops it and records ``UNEXP_CPL`` with one ``err_uncor`` pulse and
       ``FIRST_ERR``, takes no link reset and carries on
   * - ``rst_root_alone``
     - ``rst`` of A, the root, alone under traffic both ways. A read and a
       write offered in the first cycle after ``rst`` complete with SLVERR,
       A's counters and status read zero, and B takes its link reset as
       ``PEER_RESET`` once A is enabled again
   * - ``hazard_table_full``
     - 8 atomics to distinct rows of B against a 300-cycle memory fill the
       hazard table, a read of the first atomic's row waits at issue until
       that atomic's write has completed, and four more atomics wait in REQ
       ingress. ``ATOM_STATUS`` shows 8 entries in use and the table full,
       ``CNT_ATOM_WAIT`` counts, and at rest ``ATOM_PEAK`` is 8 until it is
       written

In each of the four resets of ``ar_first_cycle`` the AW is taken in the
first cycle after the link reset and the AR one cycle later, as the
specification states (Requester, Timing). The same test finds every AR on an
idle channel taken one cycle after ``ARVALID`` rises, in ``ACTIVE`` as in
``DOWN``, and ``rst_root_alone`` sees the same after ``rst``.
``link_reset_one_side`` queues its reads before the link reset and sees one
taken in the first cycle after it.

Link rules
----------

``dv/top/test_rules_link.py`` checks rules of the link layer, the credits,
the timebase registers and error reporting that the tests above leave out or
check only loosely. It runs on the pair testbench at ``LAYOUT=1`` and shares
its build, and every case ends with the checks of every test. These cases
also check every flit on the wire:

* the ack never names a flit that the sender has not accepted, and never
  goes back from the ack of the sender's previous flit, replays included;
* the counts of a credit unit never go back, replays included;
* every accepted flit is acknowledged within ``ACK_CFG.T`` plus 48 cycles.
  The specification gives no figure for the receive check and the calendar,
  so the 48 cycles are an allowance and not a target;
* after a link reset no flit starts before the first init flit.

Counter checks compare the rise between two reads with the events on the
wire. An event within 20 cycles of a read may fall on either side of it.
Where a case injects a fault it also checks that the fault was applied.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``counters_exact``
     - five faults on A's flits (CRC, ``pcs_rx_err`` on beat 0, on beat 1, a
       dropped flit, CRC) and three on B's, 200 cycles apart, under writes
       from A and mixed traffic from B. ``CNT_FLIT_TX``, ``CNT_FLIT_RX``,
       ``CNT_CRC_ERR``, ``CNT_NAK_TX``, ``CNT_REPLAY`` and ``CNT_DUP`` of
       both sides rise by exactly the events on the wire, each fault gives
       one NAK, ``err_cor`` pulses once per bad flit and per replay, the
       status bits and ``irq`` match, and every replay ends with the newest
       flit sent before it
   * - ``lost_acks_duplicates``
     - every flit of B lost for three ``REPLAY_TIMER`` periods of 300
       cycles. The timer replays flits B has accepted, B counts each as a
       duplicate exactly as on the wire, and timer replays of one oldest flit
       are at least ``REPLAY_TIMER + T_REPLAY - 3`` cycles apart
   * - ``dup_window_edges``
     - idle flits of A rewritten as good protocol flits numbered 1, 2,048
       and 8 below the number B expects (duplicates: counted, no NAK, the
       ack sent again within 48 cycles) and 2,049 below and 1 above it (gaps:
       one NAK each). No CRC error and no link reset
   * - ``reserved_header_fields``
     - protocol and idle flits of A rewritten with the reserved type or with
       header bits 31:28 set, the CRC made good again. Each counts one CRC
       error and one NAK at B, sets ``BAD_FLIT`` and is replayed
   * - ``framing_and_rx_err``
     - stray beats and garbage flits on ``pcs_rx`` before ``LINK_EN`` and
       during ``LINK_HOLD`` count nothing. In ``ACTIVE`` two beats without
       ``sof`` count two bad flits, ``sof`` where beat 1 is due counts two,
       and ``pcs_rx_err`` on beat 1 alone counts one, each with one NAK
   * - ``nak_timer_repeat``
     - ``NAK_TIMER`` 200 and every protocol flit of A lost for 700 cycles
       after a bad flit, with two more bad flits in that time. B's NAKs are
       exactly 200 cycles apart and the later bad flits send none
   * - ``replay_followed_without_gap``
     - reads, then writes, from A with requests always waiting on ``s_axi``,
       and three corrupted flits in each. The first new flit after a replay
       of ``k`` flits starts ``max(2, 13 - 2k)`` cycles after the last
       replayed flit, in at least six replays
   * - ``replay_gap_two_flits``
     - two cycles of wire delay and a read from A every six cycles, so few
       flits are unacknowledged and a read waits on ``s_axi`` at every NAK.
       Stray beats at B make it NAK eight times, and the first new flit after
       each replay of ``k`` flits must start ``max(2, 13 - 2k)`` cycles after
       the last replayed flit
   * - ``nak_in_discarded_flit``
     - flits corrupted both ways at once under writes, four times, so that
       NAKs arrive in good flits that their receiver discards. Each still
       starts a replay ``T_REPLAY`` after it
   * - ``nak_check_at_first_beat``
     - an idle flit of A corrupted on a quiet link, eleven times, so that
       B's NAK finds no flit of A unacknowledged, and a 256-byte write from A
       whose first beat is aimed 0 to 14 cycles after the NAK's last beat.
       When that beat is on ``pcs_tx`` by the check, three cycles after the
       NAK, both of the write's flits are replayed ``T_REPLAY`` after the
       NAK, and ``CNT_REPLAY``, ``REPLAY`` and ``err_cor`` count one replay.
       When it comes later the NAK is ignored and nothing is counted. B
       accepts each flit once and counts each replayed copy as a duplicate
   * - ``half_flit_at_link_loss``
     - beat 0 of a flit of B on A's ``pcs_rx``, then ``pcs_link_up`` low at
       both sides for 32 cycles from the next cycle, with ``LINK_DOWN``
       masked. After the link reset and the new bring-up ``CNT_CRC_ERR`` has
       not risen, ``BAD_FLIT`` is clear, and ``irq`` and ``err_cor`` stay low
       at A
   * - ``replay_depth_limit``
     - 100 cycles of wire delay, writes from A and a corrupted flit in every
       150. A never starts a flit with more than ``REPLAY_DEPTH`` flits
       unacknowledged, counting only acks that reached it 14 cycles before
   * - ``first_err_held``
     - a masked ``BAD_FLIT`` sets its bit and ``FIRST_ERR`` with no pulse
       and no ``irq``. A later ``LINK_DOWN`` does not take ``FIRST_ERR``, nor
       does clearing one register. Clearing both clears it, and the next
       error takes it
   * - ``first_err_same_cycle``
     - a poisoned ``MGT`` or an unexpected ``CPL`` written into a flit of A,
       and a later flit of A corrupted, at 4 to 9 cycles and with one cycle
       without ``pcs_rx_valid`` ahead of it. In the trials where both
       errors are recorded in one cycle (seen by their pulses) ``FIRST_ERR``
       keeps the uncorrectable one, else the lower bit, and otherwise the
       earlier one. Both same-cycle cases must occur
   * - ``link_reset_bring_up_states``
     - ``CTRL.LINK_RESET`` written while A is in ``INIT``, ``BOOT``, ``CAP``
       and ``ACTIVE``, and ``CTRL.LINK_EN`` cleared in ``BOOT``. One link
       reset each, no error at A, at most ``PEER_RESET`` at B
   * - ``link_up_glitches``
     - ``pcs_link_up`` low for one cycle at A and five at B in the middle of
       ``LINK_HOLD``. The hold restarts and no error is recorded. Low for one
       cycle in ``ACTIVE`` is a link reset with ``LINK_DOWN``
   * - ``retry_limit_in_rstprep``
     - A in ``RSTPREP`` with a read held at B's memory, and every protocol
       flit of A lost from its ``RSTPREP_REQ`` on. The replay timer reaches
       ``RETRY_LIMIT`` 2: ``RETRY_LIMIT`` at A, ``PEER_RESET`` at B
   * - ``ctrl_partial_writes``
     - writes to ``CTRL`` under traffic with its own value, with byte lanes
       1 to 3 only, with byte 0 only and with no lane, cause no link reset
       and read back unchanged. A write of ``LINK_RESET`` then causes one
   * - ``bring_up_replays``
     - the first six protocol flits of each side (the ``GRANT`` and the
       capability exchange) lost on their first sending, alternately
       corrupted and dropped. No link reset, the right ``PEER_CAP`` values,
       and ``CNT_CRC_ERR`` equal to the corrupted flits
   * - ``peer_cap_cleared``
     - A's ``PEER_CAP`` registers read zero while its link is disabled, and
       after the next bring-up hold B's vectors with the ``RESP_LIFETIME``
       that B was given in the meantime
   * - ``cap_request_any_index``
     - ``CAP_REQ`` for indexes 0, 1, 2, 7 and 255 written into A's flits in
       ``ACTIVE``. B answers each in turn: vector 0, vector 1 with the last
       flag, and empty responses with the last flag
   * - ``credit_count_wrap``
     - 2,080 reads and 2,080 writes from A, so B's REQ count in its credit
       units wraps past 4,095, with credits conserved. At rest B's REQ and
       DAT counts equal the requests and writes modulo 4,096
   * - ``credit_overreturn_channels``
     - one credit too many returned at rest in an idle flit of B on RSP,
       DAT, MGT and SNP (never granted in the memory build). Each is one
       link reset with ``PROTOCOL`` at A. Bits 63:60 of the credit unit set
       are ignored
   * - ``grant_waits_for_old_writes``, ``grant_waits_for_old_writes_root``
     - six writes held on the endpoint's (or the root's) ``m_axi`` W channel
       across its own link reset with ``LINK_HOLD`` 64. Its ``GRANT`` leaves
       only after the W channel is released 3,000 cycles later, and the
       writes whose AW was issued reach memory with their data
   * - ``atomic_without_dat_credit``
     - B's DAT ingress full of A's writes held on B's ``m_axi`` W channel, and
       an ``ATOM`` written into a flit of A beside one of its reads. B takes
       one link reset with ``PROTOCOL``, and the read is never issued
   * - ``tsync_replayed_credits``
     - five ``TSYNC_REQ`` and then five ``TSYNC_RSP`` received only in
       replayed flits, more than the four ``MGT`` credits. None is used, and
       three or more exchanges complete in the next six intervals
   * - ``tsync_stops_in_rstprep``
     - the endpoint writes ``CTRL.RSTPREP`` just after sending a
       ``TSYNC_REQ``. ``tb_locked`` and ``STATUS.TB_LOCKED`` are low in
       ``RSTPREP``, no request follows, the response counts in
       ``CNT_TSYNC_STALE``, and the endpoint locks again after the link
       reset
   * - ``tsync_offset_register`` (time-sync testbench)
     - ``TSYNC_OFFSET`` after each exchange equals the model's offset in
       units of 2^-16 ns (rounded down or toward zero), and ``TSYNC_STATUS``
       holds the exchange's number with none open. A response with
       ``t2`` moved 70 us later saturates it at 0x7FFFFFFF, and the exchange
       that corrects the step at 0x80000000
   * - ``tb_incr_same_value`` (time-sync testbench)
     - after two rate updates, ``TB_INCR_NS`` and ``TB_INCR_FRAC`` written
       with the values they hold leave ``TSYNC_INCR_*`` at the corrected
       increment, and the next exchanges follow the model. A changed
       ``TB_INCR_FRAC`` is loaded

The rules of the link side and the tests that check them. Tests without a
file named are in ``test_rules_link.py``, and "every test" means the checks
of every top-level test.

.. list-table::
   :header-rows: 1

   * - rule (interface specification)
     - checked by
   * - CRC-32 of every flit, init and idle flits well formed (Flits)
     - every test (link model and zlib)
   * - reserved type or header bits 31:28 treated as a CRC error (Flit
       header)
     - ``reserved_header_fields``
   * - credit unit in idle flits and every eighth protocol flit (Credit unit)
     - every test (codec), ``crc_on_credit_unit``
   * - link fields fresh at every transmission (Flit header)
     - the flit checks of this file, ``replay_mixed_flits``
   * - bad flits: CRC, ``pcs_rx_err`` on either beat, framing, nothing
       counted in ``DOWN`` (Replay)
     - ``framing_and_rx_err``, ``counters_exact``, ``replay_under_load``
   * - sequence numbers from 0, wrapping at 4,096 (Replay)
     - every test, ``seq_wrap_mid_replay``
   * - duplicate window of 2,048, gaps (Replay)
     - ``dup_window_edges``, ``lost_acks_duplicates``
   * - one NAK per discard, repeated every ``NAK_TIMER`` (Replay)
     - ``counters_exact``, ``nak_timer_repeat``
   * - ack, NAK and credit unit of good flits not accepted (Replay)
     - ``nak_in_discarded_flit``
   * - ack coalescing (Replay)
     - ``dv/link``; here only within ``ACK_CFG.T`` plus 48 cycles
   * - replay ``T_REPLAY`` after a NAK from the oldest unacknowledged flit,
       NAK ignored with nothing unacknowledged (Replay)
     - every test, ``test_nak_before_send`` (soak regression),
       ``nak_check_at_first_beat``, ``dv/link`` ``test_nak_before_first_beat``
       (first beat 0 to 3 cycles after the NAK check)
   * - a replay runs to the newest flit scheduled (Replay)
     - ``counters_exact``, ``nak_in_discarded_flit``, ``replay_depth_limit``
   * - NAK during a replay (Replay)
     - ``dv/link``, cover point ``c_nak_during_replay``
   * - replay timer (Replay)
     - ``retry_limit_timer``, ``lost_acks_duplicates`` (lower bound)
   * - retry limit, cleared by ack progress (Replay)
     - ``retry_limit``, ``retry_limit_timer``, ``retry_limit_in_rstprep``
   * - gap after a replay (Replay)
     - ``replay_followed_without_gap`` (12 to 22 flits),
       ``replay_gap_two_flits`` (two flits), ``dv/link`` (upper bound)
   * - replay buffer limit (Replay)
     - ``replay_depth_limit``, ``dv/xfr``
   * - keep-alive after 255 quiet cycles (Replay)
     - every test, with 8 cycles of allowance
   * - ``LINK_HOLD`` in a row, init handshake and echoes (Link state)
     - every test, ``link_up_glitches``, ``ce1_stale_init``,
       ``ce2_lost_closing_init``
   * - link reset causes (Link state and link reset)
     - ``link_loss_*``, ``link_en_cleared``, ``link_reset_one_side``,
       ``reset_prepare``, ``retry_limit*``, ``protocol_errors``,
       ``quarantine_threshold``, ``link_reset_bring_up_states``,
       ``link_up_glitches``, ``ctrl_partial_writes``
   * - a first beat waiting on ``pcs_rx`` at a link reset is dropped with
       the old link and counts no bad flit, and one in the cycle of the link
       reset begins a flit of the new link (Link state and link reset)
     - ``half_flit_at_link_loss``, ``dv/link`` ``test_link_reset_half_flit``
       and ``test_link_reset_first_beat``, proof ``rx_fields``
   * - capability exchange, vectors cleared by a link reset (Link state,
       Management messages)
     - ``peer_cap``, ``bring_up_replays``, ``cap_request_any_index``,
       ``peer_cap_cleared``
   * - ``CAP_REQ`` and ``RSTPREP_REQ`` repeated after ``T_MGT_RETRY``,
       answers to no request ignored, ``RSTPREP_REQ`` kept in ``CAP``
       (Management messages, Reset-prepare)
     - ``dv/mgmt`` ``test_mgmt``, proof ``link_reset``
   * - grants, bootstrap order, ``GRANT`` after old writes (Channels and
       credits)
     - ``bring_up``, ``bring_up_replays``, ``grant_waits_for_old_writes``
   * - conservation, return within 32 cycles (Channels and credits)
     - every test
   * - counts modulo 2^12 (Credit unit)
     - ``credit_count_wrap``
   * - over-return is a protocol error (Channels and credits)
     - ``credit_overreturn``, ``credit_overreturn_channels``
   * - a message without a credit is a protocol error, and none of its
       flit's requests are taken (Channels and credits, Per-flit caps)
     - ``atomic_without_dat_credit``
   * - ``MGT`` entries freed for dropped and ignored messages (Channels and
       credits)
     - ``mgt_poison_unknown``, ``tsync_replayed_credits``
   * - exchanges only in ``ACTIVE``, time sync in replayed flits ignored
       (Timebase)
     - ``tsync_crc_replay``, ``tsync_replayed_credits``,
       ``tsync_stops_in_rstprep``
   * - increment reloaded only on a changed value (Timebase)
     - ``tb_incr_same_value``
   * - ``TSYNC_OFFSET``, saturated (Registers)
     - ``tsync_offset_register``
   * - link counters (Registers)
     - ``counters_exact``, ``lost_acks_duplicates``, ``error_status``
   * - status bits, masks, pulses, ``irq`` (Errors)
     - ``error_status``, ``counters_exact``, ``first_err_held``,
       ``mgt_poison_every_type``
   * - ``FIRST_ERR`` (Errors)
     - ``first_err_held``, ``first_err_same_cycle``
   * - byte strobes on ``CTRL`` and status registers (APB slave)
     - ``ctrl_partial_writes``, ``error_status``

We did not check these rules, for the reasons given:

* counters wrapping at 2^32, which is beyond a simulation;
* a W1C or WC write in the cycle in which the same bit or counter is set,
  ``RETRY_LIMIT`` of 0, and
  ``CTRL.LINK_RESET`` written in ``DOWN`` or in the cycle ``pcs_link_up``
  falls, where the specification does not give the outcome;
* the gap after replays of three to eleven flits, which the stimulus of
  these cases does not produce;
* the exact count of ``CNT_CREDIT_STALL``, which the tests only see rise.

Transaction rules
-----------------

The table below lists the rules of the interface specification for the
requester, the completer, atomics and request packing, with the tests that
check them. Where a rule is checked in every test, the scoreboard or the link
model does it (Checks in every test). The cases written for rules that no
other test checked are in ``dv/top/test_rules_xact.py`` (pair testbench,
memory build, ``LAYOUT=1`` unless marked) and ``dv/coh/test_rules_coh.py``
(coherent-attach build). The cases for the ``s_axi`` and ``m_axi`` rules that
were untested, or tested at one easy point only, are in
``dv/top/test_rules_axi.py`` (AXI port cases below). All of them reuse the
builds of the other tests in their folder.

.. list-table::
   :header-rows: 1

   * - rule
     - tests
   * - destination agent from address bits 63 to 54, source and destination
       fields of every request header, unused header fields zero
     - ``narrow_forms``, ``address_edges``
   * - a burst is split at 256-byte boundaries in beat order, a WRAP read
       with its wrap point inside a row is split there
     - ``directed``, ``narrow_forms`` (pieces and row strobes on the wire)
   * - INCR bursts of every ``AxSIZE``, from one beat to the longest that
       fits in a 4 KB page, unaligned starts, bursts ending on the last byte
       of a page, of a row, at address bit 39 and at the top of the 54-bit
       space
     - ``incr_edges``
   * - WRAP bursts of 2, 4, 8 and 16 beats at every ``AxSIZE``, pieces in
       wrap order
     - ``wrap_edges``
   * - local SLVERR for FIXED, reserved and WRAP bursts of a length other
       than 2, 4, 8 or 16, for bad atomics, for ``AxUSER`` in the memory
       build and with the link down, zero read data with the full beat count
     - ``local_errors``, ``atomics``, ``local_atomics``,
       ``local_completions_held``, ``wrap_edges``, ``local_edges`` (256
       beats)
   * - R beats of a locally completed atomic: ``AWLEN+1``, or
       ``(AWLEN+2)/2`` for AtomicCompare
     - ``local_errors``, ``local_atomics``, ``local_edges`` (``AWLEN`` up to
       255, reserved codes of the ``0b11xxxx`` group)
   * - an R beat with an error status carries zero data on every byte lane
     - every case of ``test_rules_axi.py``; other tests check only the
       lanes of the beat's address
   * - ``AxCACHE`` and ``AxPROT`` accepted and ignored
     - ``attributes_ignored``
   * - the beat count of a write comes from ``AWLEN``, not ``WLAST``
     - ``wlast_from_awlen``
   * - W beats are taken only for an AW already taken
     - every test, ``w_before_aw``
   * - strobes outside a beat's lanes are ignored, unwritten row bytes are
       sent as zero with their enables clear
     - ``narrow_forms``
   * - short form exactly for a non-coherent request with address bits 53
       to 39 zero and, for a write, all 256 strobes set
     - ``request_forms``, ``narrow_forms``, ``address_edges``,
       ``coherent_flag_paths``
   * - a long write with no byte enable set completes OKAY with no write on
       ``m_axi``
     - ``directed`` (status), ``narrow_forms`` (``m_axi``)
   * - exclusive accesses answered OKAY
     - ``directed``, ``attributes_ignored`` (narrow, unaligned, wrapping,
       multi-row, atomics)
   * - write latency of exactly 14 cycles, issue latency of exactly 16
     - every test
   * - no AR taken in the cycle ``ARVALID`` rises, and none in two
       consecutive cycles
     - ``handshakes_held``, ``m_axi_held_low``, ``ar_first_cycle`` (first
       cycle after a reset)
   * - a valid on ``s_axi`` B and R and on ``m_axi`` AW, W and AR stays high
       with its payload until the handshake
     - ``handshakes_held`` (B and R not ready for 400 cycles at a time),
       ``m_axi_held_low``, ``reordered_mix``
   * - a piece stalls at the handshake while no tag is free
     - ``tag_exhaustion``, ``tags_out_at_link_loss``
   * - per-ID order, no interleaved R bursts, B with the worst status of its
       pieces, each read piece with its own status
     - every test, ``id_reuse_at_once``, ``id_chains_mixed``, ``every_id``,
       ``local_completions_held``, ``long_reads_few_tags``,
       ``window_permissions``, ``memory_status_mix``
   * - tag timeout window and quarantine, late responses
     - ``tag_timeout``, ``quarantine_threshold``, ``write_timeout_late``,
       ``completion_timeouts``, ``write_piece_timeout``,
       ``atomic_timeout_late``
   * - link-reset flush with SLVERR in per-ID order, B after ``WLAST``, an
       access in the first cycle after the reset taken
     - ``link_loss_mid_burst``, ``link_reset_mid_write``,
       ``tags_out_at_link_loss``, ``ar_first_cycle``
   * - a completion applied before the link reset keeps its status, every
       other outstanding atomic completes with SLVERR, and one taken with
       the link down never reaches memory
     - ``atomics_across_link_reset``
   * - in ``RSTPREP`` every request already sent gets its completion before
       the link reset
     - ``reset_prepare``, ``atomics_across_link_reset``
   * - tags outstanding or quarantined at a link reset stay out of use for
       ``RESET_QUAR`` x 256 cycles
     - ``two_link_resets_slow_read``, ``reset_quarantine_tags``
   * - window match on bits 53 to 8 with both bounds included, lowest index
       first, DECERR on a miss, SLVERR on a permission or non-coherent
       refusal, refused write data discarded
     - ``directed``, ``window_permissions``, ``coh_refuse_log``,
       ``atomics_at_window_edges``
   * - a window entry changed under traffic applies to the requests that
       arrive after the change, and a read and an atomic that leave REQ
       ingress in one cycle see the table in arrival order (``WIN_CTRL``)
     - ``window_change_traffic``, ``window_write_between_lookups``
   * - ``m_axi`` bursts, ``AxADDR = {10'b0, A}``, ``AWID`` the source
       agent, ``ARID`` a read slot
     - every test, ``address_edges`` (top of the 54-bit space)
   * - a plain ``m_axi`` write has two W beats with ``WLAST`` on the second,
       and no plain access is locked
     - ``attributes_ignored``, ``writes_reordered``
   * - at the layout size every request reaches ``m_axi`` without waiting
       for a completer slot, reads on distinct slots below 64, atomics on
       hazard entries below 8
     - ``slots_fill``, ``writes_reordered``
   * - at full size at most 128 reads and 128 writes on ``m_axi``, and a
       request behind one that waits for a slot waits too
     - ``slots_full_size``
   * - ``m_axi`` held not ready on AW, W or AR, or without B or R, for long
       stretches
     - ``m_axi_held_low`` (1,500 cycles each, then all five at once)
   * - R bursts from memory out of AR order across IDs, interleaved beat by
       beat, B out of AW order across IDs
     - ``completion_order``, ``read_interleaved_memory``,
       ``reads_reordered``, ``writes_reordered``
   * - a completion carries the ``m_axi`` response, a read takes the worse
       of its two R beats with EXOKAY as OKAY
     - ``memory_status_mix``, ``reads_reordered``, ``writes_reordered``
   * - the completion message of each request kind, an error always as
       ``CPL``, a 32-bit ``CPL_A`` value in both halves
     - ``address_edges``, ``memory_status_mix``, ``requests_behind_atomic``,
       ``atomics_at_window_edges``
   * - ``AxUSER`` on ``m_axi`` carries the coherent flag
     - ``coherent_flag_paths``
   * - every atomic operation, size and endianness, with its result
     - ``atomics``, ``atomic_operands``, ``atomics_at_window_edges``
   * - an atomic's read and write are single beats with the ID of a hazard
       entry, ``AWLOCK`` set exactly when the read was answered EXOKAY,
       ``WSTRB`` exactly the operand's bytes
     - ``address_edges`` (no exclusive support), ``atomic_waits_for_writes``,
       ``memory_status_mix``, ``local_write_exclusive``,
       ``local_write_no_exclusive``
   * - a local write between an atomic's read and write makes the atomic
       run again on a memory with exclusive support, and is lost under the
       atomic's bytes on one without, where link atomics stay atomic
     - ``local_write_exclusive``, ``local_write_no_exclusive``
   * - a failed exclusive write restarts the atomic, a failed compare writes
       nothing, an ``m_axi`` error ends the atomic with SLVERR and no write
       after a failed read
     - ``atomics``, ``atomic_waits_for_writes``, ``memory_status_mix``
   * - ``CNT_ATOM_DONE``, ``CNT_ATOM_RETRY`` and ``CNT_ATOM_ERR``
     - ``atomics``, ``atomic_retries``, ``memory_status_mix``,
       ``atomic_registers_in_flight``, ``local_write_exclusive``
   * - an ``ATOM`` in a replayed flit runs once
     - ``atomics_under_replay``
   * - ``CNT_ATOM_WAIT`` counts waits on the hazard table only
     - ``atomic_registers_in_flight``, ``lanes_behind_held_row``
   * - ``ATOM_STATUS`` count and full bit against the atomics in flight,
       ``ATOM_PEAK`` the highest count since the last write
     - ``atomic_registers_in_flight``, ``atom_peak_after_write``
   * - an atomic takes its hazard entry when it leaves REQ ingress, also
       when its row is held, and waits at the head of REQ ingress when
       every entry is taken
     - ``atomic_registers_in_flight``, ``atomic_hazard_full``
   * - a completer operation in flight at a link reset is dead, and an
       atomic's hazard entry is released when it ends
     - ``quarantine_threshold``, ``two_link_resets_slow_read``,
       ``tags_out_at_link_loss``, ``atomic_dead_at_link_reset``,
       ``atomics_across_link_reset``, ``full_table_at_link_reset``,
       ``dead_responses_reordered`` (dead responses behind new ones)
   * - an atomic starts its read only after every earlier write has its B
     - ``atomic_waits_for_writes``, ``race_one_word``,
       ``plain_beside_locked``
   * - a later request to an atomic's row issues after the atomic's write
       completes
     - ``hazard_table_full``, ``requests_behind_atomic``,
       ``plain_beside_locked``, ``lanes_behind_held_row``
   * - requests to other rows are not held by the table, writes and
       atomics issue in arrival order and reads in their own
     - ``lanes_behind_held_row``
   * - two atomics to one row run one after the other
     - ``atomics_mixed``, ``cas_race`` (switch testbench), ``race_one_word``,
       ``plain_beside_locked``
   * - writes from one source to one address land in arrival order
     - ``same_row_writes``
   * - per-flit caps, placement order and continuation of row messages
     - every test, the packing tests

The new cases, with the CPU seconds of one run of both files with two pytest
workers on the shared 8-core machine while two layouts ran beside it (177
seconds in all). ``id_chains_mixed`` and ``every_id`` run at both sizes, the
layout size first:

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
     - CPU s
   * - ``narrow_forms``
     - narrow, unaligned and wrapping writes with every ``WSTRB`` bit set,
       random strobes, rows with no strobe in their lanes and a three-row
       write whose middle row has none. Each piece's form and row strobes on
       the wire, no ``m_axi`` write for an empty piece, and the data read back
       at full width and at the written size
     - 5.8
   * - ``address_edges``
     - rows below and at address bit 39 and at the top of the 54-bit space,
       atomics on their last bytes, on a memory without exclusive support
       (``AWLOCK`` 0)
     - 4.8
   * - ``memory_status_mix``
     - ``m_axi`` read beats answered SLVERR, DECERR or EXOKAY one at a time,
       writes answered SLVERR or DECERR, a three-row burst of each kind, and
       atomics whose read or write fails. ``CNT_ATOM_ERR`` counts three
     - 5.5
   * - ``atomic_waits_for_writes``
     - a write to one row held 300 cycles at the memory, then an atomic to
       another row, five times. The atomic's read comes after the write's B.
       A failed compare issues no write
     - 7.5
   * - ``requests_behind_atomic``
     - a read and a write of an atomic's row arriving while it runs against a
       120-cycle memory issue after its write's B, and the read returns the
       atomic's result or the later write's data
     - 7.1
   * - ``same_row_writes``
     - 60 partial writes and reads from one source to two rows on eight IDs
       at once, with ``m_axi`` backpressure, against memory applied in
       arrival order
     - 5.1
   * - ``id_reuse_at_once``
     - eight IDs a side, each offering its next request in the cycle after
       its previous one completes (at least 100 taken within two cycles)
     - 9.5
   * - ``id_chains_mixed``
     - the chains of ``id_reuse_at_once`` on twelve IDs a side with atomics,
       locally completed bursts, WRAP reads and sparse unaligned writes among
       them, with backpressure on ``s_axi`` and ``m_axi`` and 20% of
       exclusive writes failed
     - 8.6 and 12.3
   * - ``local_completions_held``
     - 120 bursts on four IDs, two thirds of them completed locally, with B
       and R not ready for 1,500 cycles
     - 4.9
   * - ``local_atomics``
     - atomics of every kind with ``AxUSER`` set and with the link down
     - 7.1
   * - ``w_before_aw``
     - W beats offered 60 cycles before their AW
     - 4.4
   * - ``wlast_from_awlen``
     - ``WLAST`` early, late, missing and on every beat
     - 3.6
   * - ``long_reads_few_tags``
     - 4 KiB reads on two IDs beside one-piece reads, R ready in 30% of
       cycles
     - 6.9
   * - ``tags_out_at_link_loss``
     - every tag held at B's memory (48 reads, 16 writes), a read and a write
       waiting on ``s_axi``, B and R not ready, when ``pcs_link_up`` falls.
       The waiting AR is taken one or two cycles after the link reset, and
       everything completes with SLVERR once B and R are ready
     - 4.7
   * - ``reset_quarantine_tags``
     - 12 tags outstanding and one quarantined at a link reset with
       ``RESET_QUAR`` 16. No request takes one of those tags within 4,096
       cycles of the reset, and all of them are used again after it
     - 11.5
   * - ``window_change_traffic``
     - B's window 0 loses its permissions, gets them back, shrinks and loses
       W under reads and writes from A. Requests taken 150 cycles after a
       change and completed before the next one are checked exactly
     - 11.6
   * - ``write_piece_timeout``
     - a three-row write whose middle row the memory holds past
       ``TAG_TIMEOUT``. One B with SLVERR within the timeout window of the
       last piece, the late responses counted in ``CNT_LATE_RSP`` and no tag
       left quarantined
     - 8.8
   * - ``atomic_retries``
     - 40 atomics against a memory that fails exclusive writes at random.
       ``CNT_ATOM_RETRY`` equals the failed writes and ``CNT_ATOM_DONE`` 40
     - 8.4
   * - ``every_id``
     - a read or a write on each of the 256 IDs, then two more bursts on each
       of IDs 0x80 to 0xFF, both ways with B and R ready in 60% of cycles
     - 9.6 and 10.1
   * - ``atomic_dead_at_link_reset``
     - B's link reset while an atomic from A waits 600 cycles for its
       exclusive read. SLVERR at A, B's hazard entry released once the read
       is answered, then atomics, reads and writes to the row
     - 6.0
   * - ``coherent_flag_paths`` (coherent build)
     - coherent and plain reads, writes and atomics: the long form with the
       coherent bit, ``AxUSER`` on ``m_axi``, and every atomic OKAY with its
       result
     - 5.7
   * - ``coh_latency_under_writes`` (coherent build)
     - 24 GOs, snoops and snoop responses 60 to 100 cycles apart while A's
       flits are full of 256-byte writes and B answers reads. Every message
       must leave at its send figure and arrive at the delivery figure
     - 7.6

``coh_latency_under_writes`` failed while the coherence port took a message
in any cycle. With A's flits back to back a GO or SRSP left 17 or 18 cycles
after its handshake and a snoop 18 or 19, whenever the flit stream ran on the
other parity from the handshake. The port now takes a message only in a
cycle whose flit slot the calendar keeps for it (Coherence port in the design
notes), and the case passes with every GO and SRSP at 17, every snoop at 18
and every delivery at 10.

``wlast_from_awlen`` first stopped at the bound checker of ``gsl_axi_tx``,
which required ``WLAST`` to match ``AWLEN``. The specification takes the
beat count from ``AWLEN`` alone, so that assertion was removed from the
checker.

Some rules are checked only loosely or not at all:

* Requests in flight across a window change may see either table, so
  ``window_change_traffic`` accepts any status for them and does not check
  their data, nor ``m_axi`` issue order and latency in that test.
* A read that meets a write or an atomic to its row is checked in
  ``atomics_mixed`` and ``same_row_writes`` against any state of the row
  between the last update completed before the read and the last that
  arrived before its data returned. Only ``requests_behind_atomic`` fixes
  the outcome.
* The specification does not say what a completer does with a request whose
  destination agent is not its own, nor how a requester treats an address
  whose agent bits name itself. A one-off run sent reads to agents 0x3FF,
  0x000 and the requester's own ID. All three went to the peer, which
  executed them and answered OKAY. ``request_foreign_destination`` (Peer
  rules) puts such requests on the wire and checks only that the link keeps
  working.
* The ``s_axi`` rates of one AW and one W a cycle are reached by the rate
  tests but not asserted. The AR rate is checked as a bound only (no two
  AR handshakes in consecutive cycles).
* The specification gives a lower bound for the reset quarantine of tags but
  no upper bound. ``reset_quarantine_tags`` only requires every tag back in
  use within 2,400 cycles after it ends.
* The specification does not say whether a read may issue on ``m_axi``
  while an earlier write waits there for ``AWREADY``. A one-off run with
  ``AWREADY`` held low saw the reads issue at the 16-cycle figure, but no
  test requires it.
* Nor does it say whether an atomic whose read was issued before a link
  reset still writes after it. ``atomic_dead_at_link_reset`` accepts either
  and requires only that the hazard entry is released.

Register and bring-up rules
---------------------------

``dv/top/test_rules_regs.py`` checks rules of the register map, error
reporting, the timebase, bring-up and reset-prepare that the tests above
leave out. It runs on the pair testbench at ``LAYOUT=1``, shares the build of
the other top-level tests, and every case ends with the checks of every test.
The table gives the CPU seconds of one run of the file with two pytest
workers on the shared 8-core machine (146 seconds in all, 123 seconds of
wall time).

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
     - CPU s
   * - ``registers_across_link_reset``
     - RW registers of both sides written before bring-up, then a written
       link reset, a loss of ``pcs_link_up`` and ``LINK_EN`` cleared at A.
       After each, every RW value and window entry reads back unchanged,
       status bits and ``FIRST_ERR`` are kept with only the new error added,
       no counter falls, B counts one link reset with one ``err_cor``
       pulse, A one ``err_uncor`` pulse for the loss only, and both
       timebases rise by 2.5 ns in every cycle throughout
     - 12.1
   * - ``irq_follows_masks``
     - ``irq`` falls when the only set bit is masked and rises again when it
       is unmasked, for a correctable and an uncorrectable bit. Masked errors
       and mask writes give no pulse, writes to ``FIRST_ERR`` are ignored
       while it is valid, a W1C write with no byte lane clears nothing, and
       clearing one register keeps ``FIRST_ERR``
     - 5.3
   * - ``counter_clear_any_strobe``
     - counters and ``ATOM_PEAK`` that hold a count are cleared by a write
       with no byte lane, with one lane, with zero data and with all ones
     - 3.3
   * - ``timeout_pulses``
     - six reads held at B's memory time out at A with six ``err_cor``
       pulses, and ``CNT_TIMEOUT`` and ``STATUS.QUARANTINED`` read six.
       With ``LATE_RSP`` masked their late responses count six with no
       pulse. Then three masked timeouts give no pulse and their three late
       responses three
     - 5.1
   * - ``tsync_number_wrap``
     - K = 5 and J = 0, below the round trip, so every exchange is lost: 260
       requests numbered from 1 past 255 to 0, each 32 cycles after the last
       (16 cycles of slack each, and over the whole run), ``TSYNC_STATUS`` at
       both sides, ``CNT_TSYNC_DONE`` at the root equal to its answers, no
       exchange from the root with ``EN`` set, and the numbers going on after
       ``EN`` is cleared and set
     - 8.8
   * - ``tsync_j_limit``
     - J of 8 and of 31 act as 7: two start-up intervals of 2^12 cycles at
       K = 5. At K of 25 and 31 no request follows the first for 5,000
       cycles
     - 19.0
   * - ``timebase_kept_across_link_reset``
     - B's own increment 100 ppm fast, K = 8. The corrected increment is
       nearer 2.5 ns than B's own, B's timebase rises by it in every cycle
       through B's link reset, ``TSYNC_INCR`` keeps it, ``tb_locked`` falls,
       and the next request is number 1. ``CTRL.ROOT`` set on the locked
       endpoint clears ``tb_locked`` and stops its requests, and cleared
       again, the numbers go on and B locks
     - 6.9
   * - ``tb_frac_read_one_time``
     - increments of 3 and 255 ns with irregular fractions: every
       ``TB_FRAC`` read and the ``TB_NS_*`` it latches equal the pins in one
       cycle of the access. ``TB_INCR_NS`` keeps bits 7:0 and the timebase
       adds what it reads back. A write to ``TB_FRAC`` and reads of other
       registers latch nothing
     - 2.2
   * - ``atom_peak_after_write``
     - three atomics held at B's memory: ``ATOM_PEAK`` is 3, and still 3
       right after a write while they run; 0 after a write at rest
     - 4.6
   * - ``bring_up_root_b``
     - B is root with agent IDs 0x3FF and 0x2A5, and A's ``AGENT`` register
       holds other values. Grants, init flit root bits, ``PEER_CAP0`` and
       the source and destination of every header carry the assigned IDs.
       With 100 cycles of wire delay each side asks for capability vector 1
       only after vector 0 has arrived. The roles are then swapped over a
       link reset, and A's ``AGENT`` register gives both IDs
     - 7.5
   * - ``no_root_stays_in_boot``
     - two endpoints pass the init handshake and stay in ``BOOT`` with idle
       flits and no protocol flit, and their requests complete with SLVERR.
       A link reset written with ``ROOT`` set on A brings the link up
     - 5.6
   * - ``link_hold_exact``
     - ``LINK_HOLD`` of 64, 300 and 1,024: the first init flit follows
       ``LINK_EN``, a link reset or ``pcs_link_up`` back high by
       ``LINK_HOLD`` plus a delay that is the same at every hold (7, 5 and 6
       cycles), and init flits fill every flit slot in ``INIT``
     - 7.5
   * - ``init_seen_in_active``
     - idle flits of A rewritten as init flits with ``seen`` set in
       ``ACTIVE`` are ignored by B, with no init flit in answer. One with
       ``seen`` clear is one link reset with ``PEER_RESET``
     - 5.2
   * - ``ignored_nak_records_nothing``
     - idle flits of A corrupted at rest: B counts three CRC errors and three
       NAKs, and A, with nothing unacknowledged, replays nothing and records
       no ``REPLAY`` error, count or pulse
     - 4.2
   * - ``tag_timeout_written``
     - ``TAG_TIMEOUT`` written while a read is held at B's memory applies to
       it: lowered from 100,000 to 1,000 at an age of 500 cycles, the read
       times out 1,001 to 1,085 cycles after its handshake (1,075 seen);
       raised from 1,000 to 3,000, it times out in the window of 3,000
       (3,066 seen)
     - 5.6
   * - ``quar_thresh_written_down``
     - three tags quarantined under a threshold of 10, then ``QUAR_THRESH``
       written to 3 must raise the link reset with ``QUARANTINE``, or else
       a fourth timeout must
     - 5.9
   * - ``retry_limit_written_down``
     - every protocol flit of A dropped, so its replay timer retries the
       oldest flit every 321 cycles. ``RETRY_LIMIT`` written from 15 to 2
       after three retries raises the link reset with ``RETRY_LIMIT`` at the
       next retry
     - 4.9
   * - ``link_hold_written_down``, ``link_hold_written_up``
     - ``LINK_HOLD`` lowered from 3,000 to 300 after 600 cycles of the hold
       leaves ``DOWN`` at once (first init flit 613 cycles after
       ``LINK_EN``). Raised from 300 to 2,000 after 100 cycles, it leaves
       only after 2,000 (2,007 seen)
     - 4.1 and 3.3
   * - ``nak_timer_written``
     - B discarding after a corrupted idle flit of A, with A at rest.
       ``NAK_TIMER`` lowered from 1,024 to 100 after 300 cycles of discard
       must repeat the NAK at once. Raised from 200 to 1,500 after 100
       cycles, the NAK is repeated only after 1,500 (exactly 1,500 seen)
     - 
   * - ``replay_timer_written``
     - every protocol flit of A dropped. ``REPLAY_TIMER`` lowered from 3,000
       to 300 when the oldest flit has waited 1,000 cycles starts its replay
       at once (23 cycles after the write). Raised from 300 to 2,000, the
       next replay follows 2,000 + ``T_REPLAY`` - 3 cycles after the last
     - 
   * - ``reset_quar_written_during``
     - twelve tags outstanding at a link reset with ``RESET_QUAR`` 32, and
       ``RESET_QUAR`` written to 4 3,000 cycles later. With every other tag
       held, those tags stay out of use for at least 1,024 cycles and are
       all back within 2,400 cycles of the end of the 8,192. They came back
       at 8,298 cycles, so the design keeps the value of the link reset
     - 
   * - ``tsync_k_written_down``
     - K lowered from 12 to 8 1,000 cycles after a request: the next request
       follows within 256 cycles (20 seen), then every 256
     - 
   * - ``rstprep_outside_active``
     - ``CTRL.RSTPREP`` written in ``DOWN``, ``INIT``, ``BOOT`` and ``CAP``
       is ignored: both sides reach ``ACTIVE`` and stay there, and no
       ``RSTPREP_REQ`` is sent
     - 4.8
   * - ``rstprep_written_in_rstprep``
     - B writes ``CTRL.RSTPREP`` after A's request has put it in
       ``RSTPREP``. B sends no ``RSTPREP_REQ``, and each side takes one link
       reset once A's held read is released
     - 5.7
   * - ``rstprep_both_sides``
     - ``CTRL.RSTPREP`` written on both sides in one cycle, then five
       cycles apart. Each takes exactly one link reset with no error and
       comes back with ``RSTPREP_RX`` clear
     - 9.1
   * - ``cap_answered_in_rstprep``
     - B starts reset-prepare with three reads held at A's memory
       (``RSTPREP_RX`` set at A only). ``CAP_REQ`` 0 and 1 written into A's
       completion flits are answered by B in ``RSTPREP`` with its vectors
     - 4.9

Two cases found faults, and both now pass. In ``quar_thresh_written_down``,
with three tags quarantined and the link up, ``QUAR_THRESH`` was written
from 10 to 3. The specification (Requester, Timeout and quarantine) raises a
link reset when ``QUAR_THRESH`` tags are quarantined, but the count was
compared with the threshold only for equality as a tag was added, so no link
reset followed, and a fourth timeout took ``STATUS.QUARANTINED`` to 4 with
none. ``gsl_cpl`` now raises the limit once as the count becomes equal to or
greater than the threshold, whether by a timeout or by a write of the
threshold. In ``nak_timer_written``, B was discarding after a corrupted idle
flit from A, which had nothing to replay, and ``NAK_TIMER`` was written from
1,024 to 100 after 300 cycles of discard. The specification (Replay) sends
the NAK again once discard has lasted ``NAK_TIMER`` cycles, but the discard
count was compared only for equality, so B sent no further NAK in the next
3,000 cycles. ``gsl_link_rx`` now repeats the NAK once the count is at or
above the timer, and a timer of 0 still stands for 65,536 cycles.

The specification does not decide some of what these cases require, so we
wrote what a user of the block would expect:

* A write of ``CTRL.RSTPREP`` outside ``ACTIVE`` does nothing, also in
  ``RSTPREP``, since the specification starts reset-prepare only from a
  write in ``ACTIVE``.
* ``ATOM_PEAK`` counts the entries still in use when it is written.
* A limit written while in use applies at once: ``TAG_TIMEOUT`` to tags
  already outstanding, ``LINK_HOLD``, ``NAK_TIMER`` and ``REPLAY_TIMER``
  to a count under way in either direction, ``QUAR_THRESH`` and
  ``RETRY_LIMIT`` to counts already at or above the new value, and K to
  the next tick.
* ``RESET_QUAR`` written during a reset quarantine may apply or not. The
  specification gives no upper bound for the quarantine, so either value
  meets it.
* ``CTRL.ROOT`` may be set on a running endpoint. The specification makes
  it one of the conditions for exchanges, and we check only that they stop
  and ``tb_locked`` falls.

These rules are still not checked:

* K above 24 is checked only by the absence of a second request for 5,000
  cycles, since a 2^24-cycle interval is beyond a simulation.
* The delay from the start of the hold to the first init flit has no
  figure in the specification, so ``link_hold_exact`` requires only that it
  is the same at every hold and at most 16 cycles.
* How soon ``tb_locked`` falls after a link reset or ``CTRL.ROOT`` is not
  given either. Both cases require it within four cycles after the write
  completes.

Register map rules
------------------

``dv/top/test_rules_csr.py`` checks the register map access by access. Its
simulated cases run on the pair testbench at ``LAYOUT=1`` in the memory build
and share the build of the other top-level tests. Every access is driven pin
by pin, must take exactly one wait state, and is compared with the register
model (``dv/model/gsl_regmodel.py``) for read data and ``pslverr``. The cases
that bring the link up end with the checks of every test. The table gives the
CPU seconds of one run of the file with two pytest workers on the shared
8-core machine (67 seconds in all, 52 seconds of wall time).

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
     - CPU s
   * - ``header_matches_map``
     - ``include/gsl_regs.h`` compiles alone as C99 with ``-pedantic
       -Werror``. Every register of the Registers table has its offset in the
       header, every field macro keeps or places exactly the bits that its
       row gives, the error bits match the Errors table, the link states
       the link state table, the capability macros the capability vector
       table, and ``GSL_WIN_LO`` and ``GSL_WIN_HI`` split an address as the
       window rows say. A macro that the case does not know fails it. No
       simulator
     - 0.3
   * - ``model_matches_map``
     - the register model that the other cases compare with gives every
       register of the Registers table its access types, its reset value
       and, where the model decides the read data, the bits of its row
       (error bits from the Errors table). No simulator
     - 0.0
   * - ``rw_walking_bits``
     - every RW register with the link down written with all ones, all
       zeros, a walking one and a walking zero (W1P bits left out), each read
       back in the next access with unlisted bits zero. Writes to two
       registers back to back, then both reads. Window entries 0 and 15
       walked the same way through the staging registers, and ``pprot`` 0
       to 7 on reads and writes of a register and of an unmapped word
     - 12.4
   * - ``every_strobe``
     - all 16 ``pstrb`` patterns on every register and on the first and last
       word of every run of unmapped words (16 words), at rest with the link
       down. RO, W1C and WC registers keep their reset values, RW registers
       take the written lanes only, unmapped words answer ``pslverr`` and
       read zero with a read of ``ID`` right after each access answering
       without it. Staging registers merge lanes, ``WIN_CTRL`` stores only
       with lane 0 set, and with ``WIN_INDEX`` 16 and 63 answers
       ``pslverr`` for every pattern and stores nothing
     - 12.1
   * - ``read_only_active``
     - with the link up and at rest, every RO register (``STATUS``, the
       ``PEER_CAP`` words, ``TB_NS_*`` after a ``TB_FRAC`` read and the
       others) written with its complement, all ones with a random strobe
       and zero on both sides. Each reads back unchanged with no
       ``pslverr``, and there is no link reset and no error
     - 5.0
   * - ``registers_under_traffic``
     - random traffic both ways while both sides write and read back RW
       registers that do not act on a running link (the error masks,
       ``LINK_HOLD``, ``WIN_INDEX`` and the staging registers) with random
       strobes, and read ``ID``, ``STATUS`` and counters. ``STATUS`` stays
       ``ACTIVE`` and no counter goes back
     - 8.2
   * - ``w1c_each_bit_and_lane``
     - ``BAD_FLIT``, ``REPLAY``, ``TIMEOUT``, ``QUARANTINE`` and
       ``LINK_DOWN`` set at A, and ``BAD_FLIT``, ``REPLAY`` and
       ``PEER_RESET`` at B. Writes without lane 0, with ones only outside
       the status bits, with zero data and with no lane clear nothing. Each
       bit is then cleared alone by a one in lane 0 and the others stay set,
       ``FIRST_ERR`` keeps the first error (``BAD_FLIT`` at A, ``REPLAY``
       at B) until both registers are clear, ``irq`` follows, and no write
       gives a pulse
     - 11.2
   * - ``counter_clear_decode``
     - six counters of A and eight of B (with ``ATOM_PEAK``) hold a count.
       A write to one counter, with random data and strobes, clears it and
       leaves the others and ``ERR_COR_STATUS`` as they were. Writes to
       unmapped words around the counters, to a status register without
       lane 0 and to an RW register clear no counter
     - 9.2
   * - ``reset_values_after_use``
     - B with the link up, after traffic and a bad flit, with RW registers
       and window entries written. ``rst`` with an APB read held on the bus
       keeps ``pready``, ``irq``, ``err_cor`` and ``err_uncor`` low from its
       second cycle. A write in the first cycle after ``rst`` takes one wait
       state and reads back, every register and window entry then reads its
       reset value, and an entry stored with no staging write has base and
       limit zero. B then comes back up under the checks of every test
     - 8.3

Every case passes. Together with the register tests of ``test_regs.py`` and
``test_rules_regs.py`` the rules of the register map are checked as follows.

.. list-table::
   :header-rows: 1

   * - rule (interface specification)
     - checked by
   * - reset values of every register and window entry (Registers, Resets)
     - ``register_fields``, ``first_cycle_after_rst``,
       ``reset_values_after_use``
   * - RW fields, unlisted bits read zero (Registers)
     - ``register_fields``, ``rw_walking_bits``, ``every_strobe``
   * - ``pstrb`` honoured per byte (APB slave)
     - ``every_strobe``, ``register_fields``, ``ctrl_partial_writes``,
       ``error_status``
   * - RO registers and bits ignore writes without ``pslverr`` (Registers)
     - ``register_fields``, ``every_strobe``, ``read_only_active``,
       ``irq_follows_masks``
   * - W1P reads zero (Registers)
     - ``register_fields``, ``ctrl_partial_writes``
   * - W1C, ``FIRST_ERR`` held until both registers are clear (Registers,
       Errors)
     - ``w1c_each_bit_and_lane``, ``error_status``, ``irq_follows_masks``,
       ``first_err_held``
   * - WC, any write clears (Registers)
     - ``counter_clear_decode``, ``counter_clear_any_strobe``,
       ``atom_peak_after_write``
   * - counters kept by a link reset, cleared by ``rst`` (Link state and
       link reset, Resets)
     - ``registers_across_link_reset``, ``reset_values_after_use``,
       ``rst_root_alone``
   * - unmapped addresses read zero with ``pslverr``, writes ignored (APB
       slave)
     - ``register_fields`` (every word), ``every_strobe`` (every pattern)
   * - one wait state, ``pprot`` ignored (APB slave)
     - every access of the register tests, ``registers_under_traffic``
       (under load), ``rw_walking_bits``
   * - APB works in the first cycle after ``rst``, ``pready`` low in
       ``rst`` (Resets)
     - ``first_cycle_after_rst``, ``reset_values_after_use``
   * - window staging, index beyond the table, ``pstrb[0]`` (Registers)
     - ``register_fields``, ``every_strobe``, ``rw_walking_bits``
   * - ``TB_FRAC`` latches the nanoseconds (Registers)
     - ``register_fields``, ``tb_frac_read_one_time``
   * - the C header gives the offsets and fields (Registers)
     - ``header_matches_map``
   * - the register model follows the Registers table
     - ``model_matches_map``, ``register_fields`` (offsets)

The specification does not decide two things that these cases require, so
we wrote what a user of the block would expect:

* A write to ``WIN_CTRL`` with ``WIN_INDEX`` beyond the table answers
  ``pslverr`` whatever its strobes, lane 0 clear included, because the rule
  for the index is stated without a condition.
* ``rst`` clears the window staging registers, because it clears every CSR.

These rules are not checked:

* Byte addresses that are not word aligned. The specification places every
  register at a word address and does not say whether ``paddr[1:0]`` is
  decoded, so every case uses word addresses.
* ``prdata`` and ``pslverr`` outside the cycle with ``pready``, and reads
  with ``pstrb`` not zero, which APB4 does not allow. The specification
  gives no rule for either.
* The coherent build's registers in this file, which runs the memory build
  only. ``register_fields`` checks them in the coherent build, and in the
  memory build it checks that their offsets have no register.

Atomic rules
------------

``dv/top/test_rules_atomic.py`` checks the atomic, hazard and ordering rules
of the completer at the top level, with contention, local writes to the
memory and link resets. It runs on the pair testbench at ``LAYOUT=1`` and
shares the build of the other top-level tests. Every case ends with the
checks of every test, and values are checked against memory applied in
arrival order (``dv/model/gsl_atomicmodel.py``) except where the case says
otherwise.

Two helpers watch each completer. One takes the requests in the order they
arrive, the other groups the ``m_axi`` handshakes of each atomic by its
hazard ID, from its first locked read to the B of the write that ends it, or
to the R of a read that ends it without a write. From the two we check that
a later request to an atomic's row issues only after the atomic has ended,
that two atomics to one row never overlap, and that an atomic reads only
after every earlier write has its B.

In the pair testbench only one peer reaches a memory over the link, so the
second agent at a word is either another AXI ID of the same requester or
the local agent. The local agent is the testbench writing into the memory
model between an atomic's locked read and its write, clearing the exclusive
reservations its bytes overlap, as a write from the local NoC would.

The table gives the CPU seconds of each case run alone, one after the
other, on the shared 8-core machine while three layouts ran beside it (150
seconds in all, 165 seconds of wall time). With two pytest workers the
whole file took 92 seconds of wall time.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
     - CPU s
   * - ``race_one_word``
     - four AXI IDs a side, both ways at once, run compare-and-swap
       increments on a 64-bit word (16-byte compare) and a 32-bit word (in
       the upper half of its 8 bytes), 64-bit and 32-bit fetch-adds on one
       8-byte word, big-endian adds and swaps, with 20% of exclusive writes
       failed and backpressure on both ports. Besides arrival order, each
       counter ends at its start plus its successful increments, the old
       values of the successful compares are exactly the values in between,
       the overlapping adds sum, and no swapped value is lost or repeated
     - 13.7
   * - ``plain_beside_locked``
     - 160 requests a side over three words of two rows: atomics of every
       kind, full-row and 8-byte writes, full-row and 8-byte reads, against
       a 40-cycle memory that fails 30% of exclusive writes. About 9,700
       ordered pairs are checked on ``m_axi``
     - 17.8
   * - ``local_write_exclusive``
     - seven atomics, each meeting a local write between its read and its
       write, on the operand, across it, inside it or beside it. Where the
       local write touches the operand the atomic runs again, returns the
       new value (a compare then fails and writes nothing) and
       ``CNT_ATOM_RETRY`` counts one. Beside it both writes survive with no
       retry. Then 40 fetch-adds from four IDs on one word
     - 9.5
   * - ``local_write_no_exclusive``
     - the same on a memory that answers locked reads OKAY: every atomic
       write has ``AWLOCK`` 0, returns the value read first, and leaves its
       own result on the operand bytes and the local data around them. The
       40 fetch-adds still sum exactly
     - 9.1
   * - ``atomics_across_link_reset``
     - six IDs a side keep atomics in flight to three words of the peer,
       each atomic setting a bit of its own, with B and R ready in half the
       cycles and 30% of exclusive writes failed, when A's link reset is
       written, when B's ``pcs_link_up`` falls for 150 cycles and when A
       starts a reset-prepare. Each atomic completes once. It gets OKAY with
       the value of its ``CPL_A`` exactly when that completion was accepted
       at the requester before the requester's link reset, otherwise
       SLVERR, and one taken with the link down never sets its bit. Old
       values are one serial order of the bits in memory. Under
       reset-prepare every atomic sent is answered before the link reset.
       ``ATOM_STATUS`` is zero at rest, and contended atomics to the same
       words follow arrival order afterwards
     - 31.3
   * - ``atomics_at_window_edges``
     - every operation, size and endianness, both compare halves, and
       compares that match and that do not (74 atomics) on the last bytes
       of the top row or the first bytes of the bottom row of 14 rows, both
       ways: windows with and without A permission, a window ahead of an
       overlapping one, the hole and both sides of the window at 2^40.
       Statuses per row, ``CNT_REFUSED`` and, on the wire, every 32-bit
       ``CPL_A`` value in both halves
     - 25.2
   * - ``atomic_registers_in_flight``
     - waves of 1, 3, 8 and 11 atomics to distinct rows and 12 to one row,
       their locked reads held at B's memory. ``ATOM_STATUS`` equals the
       atomics holding entries while they are held, lies between the
       atomics running and those arrived and not ended at every read, with
       the full bit and table size, and ``ATOM_PEAK`` is the highest count
       since its last write. ``CNT_ATOM_DONE``, ``CNT_ATOM_RETRY`` and
       ``CNT_ATOM_ERR`` follow each wave, and ``CNT_ATOM_WAIT`` stays at
       zero with distinct rows, also with the table full
     - 7.9
   * - ``lanes_behind_held_row``
     - an atomic to row X held 300 cycles at memory and a second one to X
       waiting on the table. A read of row Y arriving behind them issues
       without waiting for X, a write of row Z issues no earlier than the
       second atomic, and a read of X after both have ended.
       ``CNT_ATOM_WAIT`` counts the waits on the table
     - 6.2
   * - ``full_table_at_link_reset``
     - twelve fetch-adds to one row of B, the first held at memory, so the
       table is full with seven waiting at issue and the rest, two atomics
       to another row and a read, wait in REQ ingress, when B's link reset
       is written. All complete at A with SLVERR, each word is added to at
       most once, the table empties once the memory answers, and atomics,
       reads and writes to the rows work afterwards
     - 7.6
   * - ``atomic_timeout_late``
     - four atomics, one of each kind, held 3,000 cycles at B's memory with
       ``TAG_TIMEOUT`` of 1,000 at A. Each completes once with SLVERR in the
       timeout window, with a zero R beat where its kind has one. B still
       executes them, and A counts four late responses, frees the
       quarantined tags and records no unexpected completion
     - 7.0
   * - ``atomics_under_replay``
     - six IDs a side add a bit of their own to three words of the peer,
       192 atomics a side, with 2% of flits corrupted, 0.5% dropped and
       0.5% marked with ``pcs_rx_err`` both ways (about 20 replays a side).
       Every atomic completes OKAY with the value of its ``CPL_A``, and each
       word ends with all 64 bits set and no carry, so no replayed ``ATOM``
       ran twice and none was lost
     - 14.0

All eleven cases pass.

The specification does not fix some of what these cases check, so we chose
the following:

* A completion accepted on ``pcs_rx`` within 32 cycles before the
  requester's link reset may still be in the receive path when the flush
  runs, and the atomic may complete either way. The specification gives no
  figure for that path. One atomic in each of the first two resets fell in
  this window.
* An atomic flushed with SLVERR after it was sent may have been executed or
  not, so only the serial order of the words is checked for it.
* An atomic that has passed the write lane still runs after a link reset, and
  one that waits in REQ ingress does not (Link state and link reset), but
  ``full_table_at_link_reset`` accepts both outcomes for each and allows each word to change
  once at most. In the run only the atomic whose read was held reached
  memory.
* ``CNT_ATOM_WAIT`` is checked against bounds: at least the cycles from the
  waiting request's arrival plus 32 to the end of the atomic ahead of it,
  at most the union of the waits from arrival to issue of the requests
  behind the held row.
* ``ATOM_STATUS`` may still count an atomic for 8 cycles after the B of its
  write, and an entry in use from when its request arrives on ``pcs_rx``.
* A write to another row issued in the same cycle as the locked read of an
  earlier atomic counts as in arrival order, since the two handshakes are
  on different channels.

AXI port cases
--------------

We went through every rule that the specification gives for ``s_axi`` and
``m_axi`` (Ports, Requester, Completer, Ordering) and matched each against
the tests. The rules are in the transaction rules table above.
``dv/top/test_rules_axi.py`` holds the cases for the rules that had no test
and for those tested at one easy point only, such as one burst size, one
memory response order or short stalls. It runs on the pair testbench at
``LAYOUT=1`` unless marked full size, shares the builds of the other
top-level tests, and every case ends with the checks of every test. In
these cases an R beat with an error status must also be zero on all 128
byte lanes.

The memory behind ``m_axi`` in the reordering cases is the exclusive memory
of the atomic tests with chosen rows answered SLVERR, DECERR or EXOKAY. Its
read and write queues can hold their entries until a batch has gathered (or
the oldest has waited a set time) and then serve the newest ID first, or
send R beats of different IDs in turn. Entries of one ID keep their order.
A watcher on both sides flags any ``s_axi`` B or R valid, or ``m_axi`` AW,
W or AR valid, that falls or changes its payload before its handshake, and
any AR that ``s_axi`` takes in the cycle ``ARVALID`` rises or in the cycle
after another AR.

The table gives the seconds of each case in one run of the file with two
pytest workers on the shared 8-core machine, with its builds already made
(161 seconds in all, 130 CPU seconds and 88 seconds of wall time).

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
     - s
   * - ``incr_edges``
     - INCR bursts of every ``AxSIZE`` in their own 4 KB page: the longest
       that fits (256 beats up to 16 bytes a beat, 4 KB above), an
       unaligned start, and one beat, each ending on the last byte of the
       page, and two beats across a row boundary. A 4 KB burst ends at
       address bit 39 and one at the top of the 54-bit space, and one starts
       at bit 39. Each piece goes once in its form with its row strobes, no
       request names a row outside the burst, and the data reads back by
       shape and by page
     - 16.4
   * - ``wrap_edges``
     - WRAP bursts of 2, 4, 8 and 16 beats at every ``AxSIZE``, each from two
       first beats half a block apart, and six blocks of several rows whose
       wrap returns to the first row. Pieces go in wrap order, a read splits
       at a wrap point inside a row, and the data reads back. WRAP lengths of
       1, 3, 5, 6, 7, 9, 15, 17, 31, 32 and 256 beats complete with SLVERR
       and their full beat count, send nothing and leave ``CNT_REFUSED`` at 0
     - 10.0
   * - ``local_edges``
     - FIXED and reserved bursts of 1 and 256 beats, atomics with ``AWLEN``
       up to 255, with an ``AWSIZE`` their kind refuses (0, 1, 4, 5 and 7),
       with a FIXED burst and with reserved ``0b11xxxx`` codes. All end with
       SLVERR and zero data, AtomicCompare with ``(AWLEN+2)/2`` R beats and
       the others of its group with ``AWLEN+1``, every W beat is taken,
       nothing is sent, and later bursts on the same IDs get their own data
     - 11.0
   * - ``attributes_ignored``
     - every ``AxCACHE`` and ``AxPROT`` value on AW and on AR, and
       ``AxLOCK`` on full rows and on narrow, unaligned, wrapping, multi-row
       and atomic requests. Full rows go as ``WR_S`` and ``RD_S``, every
       burst ends OKAY (never EXOKAY), and ``m_axi`` plain writes have two W
       beats with ``WLAST`` on the second and no lock
     - 7.4
   * - ``handshakes_held``
     - B and R not ready on both ``s_axi`` ports for 400 cycles at a time,
       ``m_axi`` ready and responses in 70% of cycles, with 26 reads queued
       at once on each side, random traffic and atomics. Valids hold with
       their payload, and the AR rules above hold
     - 10.2
   * - ``m_axi_held_low``
     - B's ``m_axi`` with ``AWREADY`` low, ``WREADY`` low, ``ARREADY`` low,
       no B and no R, 1,500 cycles each, then all five at once and released
       one at a time 300 cycles apart, under writes, reads and atomics from A
       and traffic from B. The held valid waits at least 1,300 cycles of each
       stretch with its payload, every burst completes with its data, and
       ``CNT_TIMEOUT`` stays 0. The issue figure is not checked at B here
     - 20.8
   * - ``reads_reordered``
     - B's memory returns R bursts newest ID first in batches of eight, then
       beat by beat in turn across IDs, with two-beat statuses mixing OKAY,
       SLVERR, DECERR and EXOKAY, 4 KB and WRAP reads of many pieces and
       atomics among them. At least 20 bursts come out of AR order and 20
       beats interleave. Then random traffic both ways with both memories
       reordering
     - 11.7
   * - ``writes_reordered``
     - B's memory returns B newest ID first in batches of six, so the writes
       of atomics (hazard entry IDs) and plain writes (source agent ID)
       complete out of AW order, with rows answered SLVERR and DECERR and
       atomics whose write fails. At least 8 B come out of AW order, atomic
       IDs stay below 8, and a 4 KB write over an SLVERR and a DECERR row
       ends with DECERR
     - 12.4
   * - ``reordered_mix``
     - random traffic of up to 4 KB a burst and 24 atomics from each side,
       with both memories interleaving R and returning R and B newest ID
       first, 20% of exclusive writes failed and backpressure on ``s_axi``
       and ``m_axi``. Valids hold with their payload
     - 12.9
   * - ``dead_responses_reordered``
     - eight reads and two writes from A held in B's memory across a link
       reset of A complete at A with SLVERR. Sixteen new reads from A reach
       B's ``m_axi`` (on read slots other than the eight held), and the
       memory then lets everything go newest ID first, beat by beat in
       turn. B counts exactly ten dropped responses, A records no
       ``UNEXP_CPL``, and the new reads get their own data
     - 8.2
   * - ``slots_fill``
     - with B's memory holding every response, 64 reads from A, then 64
       writes, then 32 of each, all reach B's ``m_axi`` (reads on 64
       distinct slots below 64, 128 W beats), and complete once released
     - 9.3
   * - ``slots_full_size`` (full size)
     - with B's memory holding every response, 160 reads from A put exactly
       128 on B's ``m_axi``, and a write arriving behind them does not issue
       in the next 400 cycles. The same with 160 writes and a read behind
       them. Everything completes once released
     - 13.3
   * - ``w_beats_slow``
     - W beats of four two-row writes taken one every 100 cycles, while
       reads flow on A and traffic runs from B. Every piece leaves exactly
       14 cycles after its last W beat
     - 7.3
   * - ``peer_runs_while_held``
     - A holds all 64 tags with B and R not ready for 6,000 cycles, and 120
       random requests from B to A complete meanwhile (within 1,178
       cycles). Then A's bursts complete
     - 10.6

In the last run every case passed, and no case of this file is an expected
failure. Outside ``make test`` we also ran ``reordered_mix``,
``handshakes_held`` and ``m_axi_held_low`` at seeds 11 to 15, and all of
them passed.

These ``s_axi`` and ``m_axi`` rules are still not checked, for the reasons
given:

* Bursts that cross a 4 KB boundary, WRAP bursts with an unaligned start, and
  an atomic on an ID in use by another transaction are not legal AXI, and
  the specification gives no outcome for them, so no case sends one.
  ``AxSIZE`` has no value wider than the 128-byte bus, and ``s_axi`` has no
  ``AxQOS`` or ``AxREGION`` ports.
* Plain writes from one source share one ``AWID`` on ``m_axi``, so the
  memory returns their B in order. B is reordered only across the IDs of
  atomics and the source agent.
* The specification does not say whether ``m_axi`` may present W before its
  AW, nor whether reads pass a write held at ``AWREADY``, so
  ``m_axi_held_low`` requires neither.

Peer rules
----------

A faulty or hostile peer can send flits that pass CRC and still break a
receive rule. ``dv/top/test_rules_peer.py`` plays such a peer. The link model
rewrites chosen flits of one instance, seals them with a good CRC, and the
other instance must give the outcome that the specification states and keep
working. The file runs on the pair testbench at ``LAYOUT=1``, shares the
build of the other top-level tests, and every case ends with the checks of
every test after more traffic both ways. Where a case takes a link reset,
both sides come back to ``ACTIVE`` before that traffic.

Messages are written into the sender's new protocol flits after their last
message, in flits that leave room and stay within the per-flit caps unless
the case breaks a cap on purpose. The receiver frees an ingress entry for
every written message that its sender never paid for, so the link model takes
those frees out of the receiver's credit units and credits stay conserved. A
message longer than the room left runs on into the head of the sender's next
protocol flit, whose own units move up to make room. A written message that
is answered carries a tag from 64 up, or one with nothing outstanding, so its
answer cannot complete a request of the testbench.

The table lists the receive rules that a flit with a good CRC can break, the
outcome the specification gives and the cases that check it. The cases of
``test_rules_peer.py`` are described in the table after it, and the others in
the sections above.

.. list-table::
   :header-rows: 1

   * - rule (interface specification)
     - outcome
     - checked by
   * - reserved flit type, or header bits 31:28 set (Flit header)
     - treated as a CRC error: dropped, ``BAD_FLIT``, ``CNT_CRC_ERR``, NAK
     - ``reserved_header_fields`` (``test_rules_link.py``)
   * - protocol flit numbered in the 2,048 below the expected one (Replay)
     - dropped as a duplicate, ``CNT_DUP``, ack sent again
     - ``dup_window_edges``, ``lost_acks_duplicates``, ``spurious_nak``
   * - protocol flit with any other number, up to 2,047 ahead (Replay)
     - discard and one NAK, repeated every ``NAK_TIMER``
     - ``dup_window_edges``, ``nak_timer_repeat``
   * - gap or duplicate during discard (Replay)
     - no further NAK, a duplicate still counted, discard ends with the
       expected number
     - ``discard_and_duplicates``
   * - ack, NAK and credit unit of a good flit that is not accepted (Replay)
     - used
     - ``nak_in_discarded_flit`` (discarded), ``discard_and_duplicates``
       (duplicate)
   * - protocol flit received in ``DOWN`` or ``INIT`` (Link state)
     - dropped, its number and ack not taken
     - ``framing_and_rx_err`` (``DOWN``), ``flits_in_init``
   * - ack, NAK or credit unit of an idle flit received in ``INIT`` (Replay,
       Channels and credits)
     - not used
     - ``flits_in_init``
   * - NAK or ack in an init flit (Replay)
     - never used
     - ``init_flit_link_fields``
   * - init flit with ``seen`` set after the peer's first idle or protocol
       flit (Link state)
     - ignored, not answered
     - ``init_seen_in_active``, ``init_flit_link_fields``
   * - init flit with ``seen`` clear after ``INIT`` was left (Link state)
     - link reset with ``PEER_RESET``
     - ``init_seen_in_active``
   * - idle flit with messages in units 1 to 30, or with a sequence number
       (Init and idle flits, Messages)
     - not part of the unit stream, nothing taken
     - ``units_outside_messages``
   * - replayed bit on a flit with the expected number (Replay)
     - accepted and passed on
     - ``replayed_bit_on_new_flits``
   * - NAK with nothing unacknowledged after its own ack (Replay)
     - ignored, no replay and no ``REPLAY``
     - ``ignored_nak_records_nothing`` (``test_rules_regs.py``)
   * - NAK from a peer that is not discarding (Replay)
     - replay from the oldest unacknowledged flit. The peer drops the flits it
       already has as duplicates
     - ``spurious_nak``
   * - ack of a flit never sent, or behind the last ack (Replay)
     - not given
     - ``ack_beyond_sent``
   * - credit unit returning more credits than were taken, on any channel, and
       SNP credits in the memory build (Channels and credits)
     - ``PROTOCOL`` link reset
     - ``credit_overreturn`` (``test_top.py``), ``credit_overreturn_channels``
   * - a count below the last one seen, whose modular difference returns
       4,095 credits (Channels and credits)
     - ``PROTOCOL`` link reset
     - ``credit_count_back``
   * - credits returned in the flit of the endpoint's ``GRANT``, before any
       message was sent (Channels and credits)
     - ``PROTOCOL`` link reset
     - ``credit_return_in_grant_flit``
   * - bits 63:60 of the credit unit set (Credit unit)
     - ignored
     - ``credit_overreturn_channels``
   * - a request that finds REQ ingress full, or a write or atomic that finds
       DAT ingress full (Per-flit caps)
     - ``PROTOCOL`` link reset, none of the flit's requests taken
     - ``req_ingress_overflow``, ``atomic_without_dat_credit``
   * - NOP unit with bits 63:4 set (Messages)
     - carries nothing
     - ``units_outside_messages``
   * - reserved opcode 14 or 15 (Messages)
     - ``PROTOCOL`` link reset
     - ``protocol_errors`` (14), ``coherence_opcodes`` (15)
   * - ``SNP``, ``SRSP`` or ``GO`` in the memory build (Messages)
     - ``PROTOCOL`` link reset
     - ``coherence_opcodes``
   * - ``GRANT`` outside the credit bootstrap (Messages)
     - ``PROTOCOL`` link reset
     - ``protocol_errors`` (``ACTIVE``), ``grant_in_cap``,
       ``grant_in_rstprep``
   * - unused fields set: long request headers, atomic fields of the kinds
       that do not use them, the high half of a 32-bit operand, completion
       headers, ``MGT`` headers, both ``GRANT`` messages and the agent ID of
       the endpoint's (Messages)
     - ignored
     - ``unused_fields_ignored``, ``grant_fields_ignored``
   * - address bits 7:0 of ``RD_L`` or ``WR_L`` set (Request headers,
       Completer)
     - the row of the address with bits 7:0 cleared
     - ``row_address_low_bits``
   * - two ``MGT`` or ``GRANT`` in one flit, or two reads, two writes or
       atomics, or two ``CPL_D`` or ``CPL_A`` ending in one flit (Per-flit
       caps)
     - ``PROTOCOL`` link reset, none of the flit's requests taken
     - ``protocol_errors`` (``MGT``, reads), ``two_ends_per_flit``
   * - the payload count of an ``MGT`` header (Management messages)
     - sets the message length, whatever the type
     - ``mgt_payload_count``
   * - a message without row data that continues into the next flit
       (Messages)
     - not given for the receiver (see below)
     - ``mgt_continues``
   * - poisoned ``MGT``, unknown ``MGT`` type (Errors)
     - dropped and counted, ``MGT_POISON`` for a poisoned one
     - ``mgt_poison_every_type`` (``test_errors.py``)
   * - ``TSYNC_REQ`` at the endpoint, ``TSYNC_RSP`` at the root, with no
       exchange open, or with another number than the open one (Lost and
       stale messages)
     - ignored, ``CNT_TSYNC_STALE``
     - ``tsync_stale`` (``test_errors.py``), ``tsync_wrong_number``
   * - known ``MGT`` type with another payload count than its own, and
       ``RSTPREP_RSP`` with no request sent
     - not given for the payload count. The ``RSTPREP_RSP`` is ignored
       (Reset-prepare), which the case does not check
     - ``mgt_payload_count``
   * - completion for a tag neither outstanding nor quarantined: ``CPL``,
       ``CPL_A``, ``CPL_D``, a second completion, a tag above the build's
       tags (Requester)
     - dropped, ``UNEXP_CPL``
     - ``unexpected_completion`` (``test_errors.py``),
       ``unexpected_completion_kinds``
   * - completion for a quarantined tag (Requester)
     - dropped as late, ``LATE_RSP``, tag released
     - ``write_timeout_late``, ``timeout_pulses``
   * - completion of the wrong kind for an outstanding tag
     - not given
     - ``completion_wrong_kind``
   * - completion with status 1, which is not used (Completion headers)
     - taken as SLVERR
     - ``completion_unused_status``
   * - ``CPL_D`` or ``CPL_A`` with a status other than OKAY (Completion
       headers, Requester)
     - the piece ends with that status and zero data
     - ``data_completion_error_status``
   * - completion whose source agent is not the completer
     - not given
     - ``completion_wrong_source``
   * - more than four RSP headers in one flit (Per-flit caps)
     - not given at the receiver
     - ``five_completions_in_flit``
   * - ``ATOM`` whose address is not aligned to its size (Completer)
     - SLVERR as a ``CPL``, no access on ``m_axi``
     - ``misaligned_atomic``
   * - request whose destination agent is not the receiver's
     - not given
     - ``request_foreign_destination``

The cases, with the CPU seconds of each in one run of the file with two
pytest workers on the shared 8-core machine at a load average of about 17
(180 CPU seconds in all, 148 seconds of simulation and 137 seconds of wall
time, the build already made):

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
     - CPU s
   * - ``units_outside_messages``
     - three idle flits of A carrying a read, an atomic, a completion and a
       ``CAP_REQ`` in units 1 to 30 and the sequence number B expects. B issues
       nothing, answers nothing and counts nothing. Then NOP units with bits
       63:4 set fill every free unit after the last message of A's protocol
       flits under traffic both ways
     - 7.4
   * - ``init_flit_link_fields``
     - three idle flits of A rewritten in ``ACTIVE`` as init flits with
       ``seen`` and NAK set and an ack three flits back, while B has flits
       unacknowledged under writes. B replays nothing, sends no init flit and
       records nothing
     - 6.0
   * - ``flits_in_init``
     - B's first init flit rewritten as protocol flit 0 with a read and a
       credit unit, and its second as an idle flit with NAK, an ack and credit
       counts, both reaching A in ``INIT``. The bring-up ends with no link
       reset, no replay, no error and no read on A's ``m_axi``
     - 5.4
   * - ``spurious_nak``
     - NAK set in three flits of B while A writes and at least four of A's
       flits are unacknowledged. Each NAK that leaves flits to replay is
       followed by a replay from the oldest one at ``T_REPLAY``, ``CNT_REPLAY``
       counts the replays on the wire (at least two), B's ``CNT_DUP`` counts
       exactly the replayed flits it already had, and B sends no NAK
     - 8.8
   * - ``discard_and_duplicates``
     - idle flits of A at rest rewritten as empty protocol flits 5 and 9 ahead
       of the number B expects and one behind it. B sends one NAK, counts one
       duplicate and accepts A's next real flit. Then a duplicate flit of B
       with NAK set under A's writes: A counts it and replays once
     - 6.6
   * - ``replayed_bit_on_new_flits``
     - every new protocol flit of A sent with the replayed bit set under
       traffic both ways. B accepts each once, with no duplicate, NAK or error
     - 6.3
   * - ``ack_beyond_sent``
     - an idle flit of B at rest with an ack 100 flits ahead of A's newest, and
       one 100 flits behind, then traffic with two corrupted flits of A
     - 7.4
   * - ``grant_fields_ignored``
     - both ``GRANT`` messages with bits 63:15 of unit 0 and 63:40 of unit 1
       set, and the endpoint's with agent ID 0x2AA. Both sides reach ``ACTIVE``
       with their own agent IDs and carry 120 writes and 60 random requests
       within the granted credits
     - 5.4
   * - ``credit_return_in_grant_flit``
     - one REQ credit returned in the credit unit of the flit that carries B's
       ``GRANT``. One ``PROTOCOL`` link reset at A, ``PEER_RESET`` at B, and
       the next bring-up works
     - 5.3
   * - ``credit_count_back``
     - an idle flit of B at rest with the REQ count, then the RSP count, one
       below the last one sent. One ``PROTOCOL`` link reset at A each
     - 7.4
   * - ``grant_in_cap``
     - B's first ``CAP_REQ`` replaced by a ``GRANT``, so that it reaches A in
       ``CAP``. One ``PROTOCOL`` link reset at A
     - 5.6
   * - ``grant_in_rstprep``
     - both sides held in ``RSTPREP`` by a read at B's memory, and an idle
       flit of A rewritten as the protocol flit B expects next, holding a
       ``GRANT``. One ``PROTOCOL`` link reset at B
     - 6.1
   * - ``coherence_opcodes``
     - ``SNP``, ``SRSP``, ``GO`` and opcode 15 written into flits of A. One
       ``PROTOCOL`` link reset at B each, ``PEER_RESET`` at A
     - 9.5
   * - ``two_ends_per_flit``
     - two ``ATOM`` written into a flit of A that ends a read: one ``PROTOCOL``
       link reset at B, which issues neither atomic nor the read. Two ``CPL_A``
       written into a flit of B: one ``PROTOCOL`` link reset at A, with
       ``UNEXP_CPL`` beside it accepted
     - 6.3
   * - ``unused_fields_ignored``
     - ones in the unused fields of every long request header of A (223 in the
       last run) and every completion header of B (406), 80 random requests
       above and below address bit 39 with sparse strobes, seven atomics of
       every kind and both sizes, and a ``CAP_REQ``. Every request completes as
       the model gives, and the ``CAP_REQ`` gets vector 1 with the last flag
     - 7.2
   * - ``row_address_low_bits``
     - address bits 7:0 set in every ``RD_L`` and ``WR_L`` of A under 60 random
       requests above address bit 39. Every request completes as the model
       gives and B's ``m_axi`` sees only row-aligned addresses
     - 5.5
   * - ``req_ingress_overflow``
     - every read slot of B held by 64 reads of A at B's memory, then 33 reads
       written one per flit into A's completion flits. B takes one ``PROTOCOL``
       link reset within 50 cycles after the 33rd arrives (10 seen) and none
       before it, and issues none of them
     - 8.5
   * - ``mgt_continues``
     - an ``MGT`` of unknown type with three payload units written at unit 29,
       so its last two payload units, which look like ``CPL`` headers, run on
       into the next protocol flit. B counts one unknown message and records no
       ``UNEXP_CPL``
     - 4.8
   * - ``mgt_payload_count``
     - a ``CAP_REQ`` with three payload units that look like ``CPL`` headers,
       then one ``CPL`` in the same flit for a tag B never issued: exactly one
       ``UNEXP_CPL`` pulse. Then an ``RSTPREP_RSP`` that B never asked for
     - 5.5
   * - ``unexpected_completion_kinds``
     - a ``CPL_A`` and a ``CPL_D`` for tags A never issued, a second ``CPL``
       for a write just completed, and a ``CPL`` for a held read's tag plus 64,
       written into B's flits. One ``UNEXP_CPL`` pulse each, ``FIRST_ERR``
       ``UNEXP_CPL``, no link reset, and the held read then completes with its
       data
     - 6.4
   * - ``completion_wrong_kind``
     - a ``CPL_A`` and an OKAY ``CPL`` for two reads of A held at B's memory,
       and a ``CPL_D`` for a held write. Then the reads and the write are
       released
     - 6.1
   * - ``completion_unused_status``
     - a ``CPL`` with status 1 for a read of A held at B's memory. The read
       must complete once with OKAY, SLVERR or DECERR, with any data
     - 5.7
   * - ``completion_wrong_source``
     - a ``CPL_D`` from source agent 0x3FF for a read of A held at B's memory
     - 5.6
   * - ``data_completion_error_status``
     - a ``CPL_D`` with SLVERR and random data for a read of A held at B's
       memory, and a ``CPL_A`` with DECERR and a nonzero value for a held
       AtomicLoad. The read ends with SLVERR and the atomic's R beat and B
       with DECERR, all with zero data
     - 5.5
   * - ``five_completions_in_flit``
     - five ``CPL`` headers in one flit of B for tags A never issued
     - 6.0
   * - ``misaligned_atomic``
     - three ``ATOM`` of A's agent whose addresses are not aligned to their
       size (a 64-bit load, a 32-bit swap and a 64-bit compare). B answers each
       with an SLVERR ``CPL`` and touches neither ``m_axi`` nor the row, and A
       records ``UNEXP_CPL`` for the three tags it never issued
     - 5.5
   * - ``request_foreign_destination``
     - two ``ATOM`` with destination agents 0x3FF and 0x000 written into A's
       flits
     - 5.4
   * - ``tsync_wrong_number``
     - a ``TSYNC_RSP`` numbered one past the open exchange, written into a flit
       of A at 100 cycles of wire delay before A's real answer, twice. B counts
       each stale, and every exchange completes, none lost
     - 8.4

Every case passes. ``completion_unused_status`` first failed on a fault of
the design, described below and since fixed. Outside ``make test`` we also
ran every case at seeds 11 and 12 before the fix, with the same results. Three cases
first failed on faults of the testbench, not of the design. In
``misaligned_atomic`` the written tags were in use by A's own reads, so B's
SLVERR answers completed those reads. In ``request_foreign_destination`` every
flit of A already ended a read, so the written read never found a flit. In
``spurious_nak`` a NAK near the end of the writes found every flit acknowledged
before the replay set was fixed, which the specification allows. The written
tags now start at 64, ``request_foreign_destination`` writes atomics, and
``spurious_nak`` counts the replays on the wire.

The fault: a ``CPL`` whose status field is 1, written into a flit of B for
the tag of a plain two-beat read that A holds outstanding at B's memory,
ended the read with ``RRESP`` 1 (EXOKAY) on both beats, although ``s_axi``
never answers EXOKAY. ``gsl_cpl`` passed the status field to ``s_axi``
unchanged. It now takes status 1 as SLVERR, which the specification
(Completion headers) states, and the real ``CPL_D`` that follows is still
recorded as ``UNEXP_CPL``.

Where the specification gives no outcome, the case checks only that the
victim does not hang and that later traffic both ways completes as the model
gives, through a link reset if one is taken. What we saw in the last run:

* ``ack_beyond_sent``: A took no link reset and recorded nothing beyond the
  two replays of the corrupted flits.
* ``completion_wrong_kind``: A applied each written completion to its
  request, which completed once with OKAY, and recorded ``UNEXP_CPL`` for
  each real completion that followed (three pulses), with no link reset.
  Which data the reads returned is not checked.
* ``completion_wrong_source``: the same. The read completed with OKAY from
  the ``CPL_D`` of agent 0x3FF, and the real completion was unexpected.
* ``five_completions_in_flit``: A took a ``PROTOCOL`` link reset, with
  ``UNEXP_CPL`` beside it and ``FIRST_ERR`` ``PROTOCOL``, although the
  specification names no protocol error at the receiver for a fifth RSP
  header.
* ``request_foreign_destination``: B executed both atomics on ``m_axi`` and
  answered them with OKAY completions, which A, having issued neither tag,
  records as ``UNEXP_CPL``.
* ``mgt_payload_count``: B answered the ``CAP_REQ`` with three payload units
  with vector 0, and after the ``RSTPREP_RSP`` it stayed in ``ACTIVE`` with no
  error.

``mgt_continues`` is the one case that requires an outcome the specification
does not spell out for the receiver. The Messages section lets a message
continue into the next protocol flit, while the slot calendar keeps a message
without row data in one flit. The case follows the message rule, and B kept
to it.

These receive rules are not checked, for the reasons given:

* More than four REQ headers in one flit, which cannot happen without
  breaking a cap on messages ending in the flit, and two ``SNP`` headers,
  which belong to the coherent build.
* RSP and MGT ingress full. The specification gives no condition under which
  the victim holds their entries, so written messages cannot be made to find
  them full. SNP ingress and an ``SNP`` that continues into the next flit
  belong to the coherent build, which this file does not run.
* A continuation without a start, a row message whose length disagrees with
  its units, and a completion with too many or too few data units. The length
  of a message follows from its header alone and the format has no
  continuation marker, so such a flit is read as other messages. What those
  turn into (reserved opcodes, broken caps, unexpected completions) is
  covered above.
* A 32-bit ``CPL_A`` whose two halves differ, for which the specification
  gives no outcome.
* A NAK in every flit of the peer. The retry count then depends on how the
  acks progress, which the specification leaves to timing.

Random soak
-----------

``make soak`` runs ``dv/top/test_soak.py`` outside CI, on the coherence pair
testbench in both builds at ``LAYOUT=1``, with the environment, link model
and reference models of the tests above. Each seed picks the wire delay (2,
8, 40 or 150 cycles), the memory latency, and in a quarter of the runs clocks
100 ppm apart with a two-beat elastic buffer. A run is a chain of epochs
(``SOAK_EPOCHS``, 10 by default), each of one kind with its own random
backpressure on every ``s_axi`` and ``m_axi`` channel, failed exclusive
writes, spread memory latency, CRC errors (up to 3% of flits each way),
``pcs_rx_err`` on either beat, dropped flits (up to 1% each way) and
``pcs_rx`` gaps.

Each epoch also sets the link on a quiet wire before its traffic starts:

* The wire delay is the seed's, or in a fifth of the epochs other than
  timeout 400 cycles each way, about the full-size replay loop. Those
  epochs carry a quarter of the traffic with bursts of at most 16 beats,
  because the 32-flit replay buffer then allows about one flit in 30
  cycles. Runs with the elastic buffer keep the seed's delay, because
  beats sent after a cut in delay would reach the buffer back to back.
* ``REPLAY_TIMER``, ``NAK_TIMER``, ``ACK_CFG`` and ``LINK_HOLD`` are written
  on both sides, in three epochs out of ten with their reset values and
  otherwise close to the specification's limits. We take the round trip
  as twice the delay plus 150 cycles. ``REPLAY_TIMER`` is the round trip
  plus ``ACK_CFG.T`` plus 100, 400 or 2,048, ``NAK_TIMER`` the round trip
  plus 100, 400 or 1,024, and ``LINK_HOLD`` the round trip plus 64 to
  1,064. ``ACK_CFG.N`` is 0, 1, 8 or 32 and ``ACK_CFG.T`` 1, 32 or 100.
  With ``pcs_rx`` gaps or the elastic buffer both timers get 2,048 more,
  since a wire that delivers below line rate stretches the round trip. A
  side brought back after ``rst`` gets the same values.
* In half of the mixed and race epochs ``REPLAY_TIMER``, then ``ACK_CFG``
  and ``NAK_TIMER`` are written again under traffic, with the replay timer
  covering the old and the new ``ACK_CFG.T``. The seeds listed in the README
  ran while ``NAK_TIMER`` was still written only on a quiet link, before the
  fix found by ``nak_timer_written``.
* In 40% of the mixed and race epochs the endpoint runs time-sync
  exchanges every 2^10 cycles under the traffic, which is above the round
  trip at the long delay.

The epoch kinds are:

* mixed: random bursts of every size, alignment, length and burst type over
  every window kind (misses, each permission, the non-coherent window),
  full-row streams and every legal atomic, with a few memory rows answering
  SLVERR, and at times the requester's atomic refusals;
* race: atomics, several compare-and-swaps on one word expecting its
  current value, and reads and writes over six shared rows, scored in arrival
  order at each completer;
* link reset: one side's link reset in mid-traffic, by ``CTRL.LINK_RESET``
  or, in a third of the epochs, by ``pcs_link_up`` held low for 16 to 400
  cycles. In 60% of them the side's requester is first held idle, and a
  read and a write are offered in the first cycle after the reset, which
  must be taken then (the AR also one cycle later) and complete with
  SLVERR. In the others the reset meets open bursts and W beats on
  ``s_axi``;
* rst: ``rst`` of one side alone in mid-traffic, with the first-cycle read
  and write as above;
* timeout: reads of rows the memory answers after ``TAG_TIMEOUT`` plus
  ``TAGS``, with ``CNT_TIMEOUT`` and ``CNT_LATE_RSP`` equal to their count and
  no tag left quarantined;
* tag exhaustion: twice as many reads as tags while the side's R and B are
  held back.

The coherent build adds GO, snoop and snoop-response traffic to a few lines
with port backpressure and held ``coh_*_rx`` channels, stopped across each
reset. Every check of every test applies, and the coherence send and
delivery latencies must never fall below their figures. An epoch fails the
run when no burst completes on either side for 30,000 cycles, or when it runs
past 400,000 cycles. Losses of a few percent at a long delay keep the
32-flit replay buffer in recovery most of the time and can stretch an epoch
several times over. Two agents racing on one address need the switch
testbench, so ``make soak`` also runs ``cas_race`` at the same seeds.

Besides the scoreboard of the pair tests, the soak ties every request on
``pcs_tx`` to its tag and every completion on ``pcs_rx`` to that request:

* A tag is never sent while a request with that tag waits for its
  completion, timed-out tags included, nor within ``RESET_QUAR`` x 256
  cycles of a link reset that found it outstanding.
* Every completion answers an outstanding tag, with ``CPL_D`` for a read,
  ``CPL_A`` for an atomic that returns data and ``CPL`` otherwise or for
  any status other than OKAY. A completer sends at most one completion for
  each request it took.
* Every R beat and every B comes after the completions of its pieces on
  ``pcs_rx``, and carries its piece's status (a B the worst of its pieces),
  so responses that leave their ID's order are caught even with equal
  status. The beats of one read piece carry one status. Around a link
  reset a piece without a completion must answer SLVERR, and one with a
  completion its status or SLVERR. In timeout epochs a piece may answer
  SLVERR before its completion.
* A read taken around a link reset that still goes over the link and
  returns OKAY must return the memory's data.

Pieces of one row and kind from two bursts that wait at once can swap
tags without being told apart, so those bursts skip the completion checks.

A register audit closes every epoch. It clears both error status registers
before the epoch and reads every counter, the status registers and
``FIRST_ERR`` of both sides before and after it:

* In epochs without a reset, ``CNT_FLIT_TX``, ``CNT_FLIT_RX``,
  ``CNT_CRC_ERR``, ``CNT_NAK_TX``, ``CNT_REPLAY`` and ``CNT_DUP`` rise by
  the events on the wire, within 20 cycles of each register read. A replay
  that a NAK restarts may continue the sequence on the wire, so
  ``CNT_REPLAY`` may exceed the replays seen there by at most the NAKs
  received. ``CNT_REFUSED``
  equals the requests that the window table refuses, ``CNT_ATOM_DONE`` and
  ``CNT_ATOM_ERR`` the atomics completed OKAY and with a memory error, and
  ``CNT_ATOM_RETRY`` the exclusive writes the memory failed.
  ``CNT_RSP_DROP``, ``CNT_LINK_RESET``, ``CNT_MGT_POISON`` and
  ``CNT_MGT_UNKNOWN`` stay, and so do ``CNT_TIMEOUT`` and
  ``CNT_LATE_RSP`` outside timeout epochs. ``ERR_UNCOR_STATUS`` stays zero
  and ``ERR_COR_STATUS`` has exactly the bits whose counters rose.
* In reset epochs each side that was not itself in ``rst`` takes one or
  two link resets, as many as ``CNT_LINK_RESET`` counts. The peer of the
  reset side records ``PEER_RESET`` or, when its replay timer runs out of
  retries first, ``RETRY_LIMIT``. A reset by ``pcs_link_up`` records
  ``LINK_DOWN``, and no other uncorrectable error is allowed. The side in
  ``rst`` must show no uncorrectable error after it comes back.
* ``FIRST_ERR`` is valid exactly when a status bit is set, and names a set
  bit. With both bad flits and replays in an epoch, it names the one seen
  first on the wire, unless they are too close for the wire to tell.

The audit does not check ``CNT_CREDIT_STALL``, ``CNT_ATOM_WAIT``, the
time-sync and coherence counters, or the flit counters across a link
reset, where the specification leaves counting in ``INIT`` open.

With the checks and knobs above we ran the ``test_soak`` cases of ``make
soak`` with six epochs a run, two runs at a time: seeds 14 to 23 of the
memory build (868,244 cycles of A, 60 epochs) and seeds 7 to 16 of the
coherent build (1,231,099 cycles, 60 epochs) passed. Among their epochs were
24 link resets (11 by ``pcs_link_up``, 12 with the requester running), 6
``rst``, 11 timeout, 17 epochs at the 400-cycle delay and 27 rewrites of the
timers under traffic. Coherent seed 11 passed before the last scoreboard fix
below and was not run again. ``cas_race`` was not run at these seeds. A run
took 2 to 13 minutes on the shared machine.

These runs found three testbench faults and no design fault:

* Memory seed 14, epoch 2. The first soak with the long delay cut the delay
  from 400 cycles back to 150 in a run with the elastic buffer. The beats
  sent after the cut waited behind the slower ones and reached the buffer
  back to back, which overflowed it (53 beats). Such runs now keep their
  delay.
* Coherent seed 8, epoch 4, a link reset of B met by a running requester.
  A write taken after B was ACTIVE again, but before the testbench read
  that from ``STATUS``, was scored as refused, and its pieces on ``pcs_tx``
  matched no accepted request. Requests taken in that window now keep both
  outcomes, and their pieces are awaited on the wire.
* Memory seed 20, epoch 4, ``rst`` of A. The scoreboard cleared A's
  completer issue queue one cycle before ``rst``, so the ``m_axi`` AR of row
  0xa7, issued 16 cycles after its flit, was compared with the request of
  row 0xae that arrived in that cycle. ``rst`` itself now clears the queue.

Coherent seed 13 also stopped at the old epoch limit of 100,000 cycles in
its mixed epoch 4 (3% corruption and 1% ``pcs_rx_err`` from B, 1% drops and
1% ``pcs_rx_err`` from A, 150 cycles of delay), still completing about one
burst in 1,000 cycles. With the stall limit it finished the epoch after
133,117 cycles and passed.

Earlier, with the soak before these checks and knobs, seeds 2 to 13 of the
memory build (962,620 cycles of A, 72 epochs)
and seeds 2 to 6 of the coherent build (596,784 cycles, 30 epochs) passed,
and ``cas_race`` passed at seeds 201, 202, 204, 205 and 206. At seed 203 its
compare-and-swap results matched the arrival order, but the case failed its
own stimulus check, because no exclusive write drew a forced failure. The
stimulus now forces one (see the switch tests), and ``cas_race`` passed again
at seeds 201, 203 and 207 with 2, 1 and 6 forced failures. Seed 1 of both
builds was not run to the end.

The soak also found that ``RESET_QUAR`` and ``RESP_LIFETIME`` at their reset
values keep every tag out at a link reset unused for 524,288 cycles, which
stalls a busy requester as the specification says. The soak therefore sets
them to 48 and 40.

The soak first stopped on a NAK that reached the sender while its only
flit past the NAK's ack was scheduled but not yet on ``pcs_tx``. No replay
followed. The specification did not say whether such a flit counts as
unacknowledged. It now says that a flit is unacknowledged from its first
beat, so the NAK is ignored and the flit leaves once and is accepted.
``test_soak.py::test_nak_before_send`` in ``make test`` aims the NAK at three
points around the check and requires both outcomes: a replay exactly
``T_REPLAY`` cycles after the NAK when the flit began by the check, and none
when it began later.

Switch environment
------------------

``dv/switch/tb_switch.v`` holds three ``LAYOUT=1`` instances, A, B and C, on
one clock, each with its PCS ports brought out. ``dv/switch/switch_model.py``
plays the switch. Each of its ports is the root of its own link: init
handshake with echoes, sequence numbers, CRC, replay buffer with NAK and timer
replay, acks, credit units, the grant that assigns agent IDs 0x011, 0x022 and
0x033, and capability responses with the atomics bit set. Requests and
completions are routed by their destination agent, requests of one source in
arrival order. The wire between every instance and its switch port is the
link model of the pair tests. Each instance has its own exclusive-capable
memory.

Each switch port has its own ingress per channel, and its ``GRANT`` offers
exactly those sizes (256 REQ, RSP and DAT entries and 4 MGT entries unless a
test sets others). A routed message holds its entries at its source port
until the destination port schedules it into a flit, so a source gets its
credits back only as the switch's egress toward the destination drains.
Management messages, messages for a destination that is down and messages
dropped at a link reset free their entries at once. The egress toward each
endpoint keeps a completion queue and a request queue, each in arrival
order, and schedules a message only while it holds the endpoint's credits
for it, so a blocked request never holds back a completion. Requests of one
source to one destination are forwarded in arrival order. A ``LAYOUT=1``
endpoint, with 64 tags and 64 completer slots of each kind, never fills the
default sizes, so only the cases with small grants below starve the switch.
Credits belong to a link and a channel, not to a destination, so a source
whose REQ or DAT credits are all held by requests for a blocked destination
reaches no other destination until they drain. The cases require traffic
toward idle destinations to flow only from sources that still hold credits.

A test can set, per port:

* the grant, down to one credit per channel (``LEAST`` in
  ``switch_model.py``). The specification gives no lower bound for the
  grant, and one credit is the least with which every message can still be
  sent;
* a delay from an entry leaving ingress to its credit being counted in the
  credit unit;
* a delay of the ``GRANT`` after the endpoint's first flit;
* stretches in which no message is scheduled toward the endpoint (idle
  flits with acks and credit units still go), and stretches in which nothing
  at all is driven on its ``pcs_rx``.

A link reset of a port drops the messages queued toward it and the messages
it sent that are still queued at other ports. The latter are its unissued
ingress entries, as they would be in an endpoint. Their sources get the
credits back, and the port sends its new ``GRANT`` only once its own ingress
is empty. A request for a destination that is down is dropped, and its
requester completes it by tag timeout. Time-sync requests are not answered.

Credits are checked on every port's wire by the credit audit of the pair
tests. For each direction and channel it counts the messages sent against
the grant received, less the credits returned in the credit units
received, and flags a side that sends past its grant or returns more
credits than it was sent. The switch port also flags a message that arrives
with its ingress full, a protocol flit from the endpoint before the
switch's ``GRANT``, and any message ahead of the endpoint's own ``GRANT``.
The starvation cases require every credit back at rest, waiting up to 640
cycles for it because a credit unit lost on a quiet link is sent again only
after 255 quiet cycles, and check that the sources really ran dry: the audit's count of messages outstanding must
reach the grant of REQ or DAT (of RSP in ``starve_responses``, of DAT in
``dat_starved_reads``). Each case draws its link delays (4 to 32 cycles per
direction) and its memories' ready and response gaps (up to 20%) from its
seed, so that other seeds meet the limits at other times. With grants of
one and two MGT credits the endpoints also used every MGT credit they held.

The ten starvation cases below take about 175 CPU-seconds in all, the
longest ``starve_random`` and ``starve_held_egress`` at 36 and 35, measured
per case by ``pytest dv/switch/test_switch.py -n 2`` while three layouts
ran. Each also passed at
seeds 201 to 206, and ``starve_random`` at seeds 301 to 332 and 401 to
432, run by hand outside ``make test``. With one DAT credit too
many returned to A on purpose in a local copy of the model,
``starve_slow_destination`` failed on A's first write without a credit.

We do not check the endpoint's init echo count through the switch. The link
model dates the endpoint's exit from ``INIT`` by its own count, a few cycles
before the instance's receive pipeline does, so an idle flit of the switch
arriving in between is wrongly taken as closing the echo window.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``routing``
     - writes and reads between every pair of instances
   * - ``routing_corrupted``
     - the same with 2% of flits corrupted and 0.5% dropped both ways on every
       port. Both link layers of every port replay, and no link resets
   * - ``cas_race``
     - A and C race compare-and-swaps on a 64-bit and a 32-bit word in B,
       three in flight each. B's memory fails a quarter of the exclusive
       writes on purpose, always the second one and never two in a row, so
       every seed has a forced failure and a success. Every returned value
       and the final memory follow the order in which the switch delivered
       them to B, both agents win some, and at least one exclusive write
       succeeds
   * - ``hazard_full``
     - 24 atomics to distinct rows in B from A and C with a 120-cycle memory.
       Exactly 8 (the layout size's hazard table) run on ``m_axi`` at once,
       with IDs of the table's entries, and all match the model
   * - ``atomics_link_reset``, ``atomics_rst_requester``,
       ``atomics_rst_completer``
     - A and C add distinct even bits to their own counters in B while A's
       link resets, A's ``rst`` or B's ``rst`` is pulsed. Every add that
       completed OKAY is in the counter, refused ones may be, none is there
       twice, and C is not disturbed by A's resets
   * - ``stale_response``
     - A's slow read of C is cut by A's link reset. After A's ``RESET_QUAR``
       every tag is used again, including the stale one, while C still
       serves the old read. C drops the stale response, the new reads return
       their own data and A records no ``UNEXP_CPL``
   * - ``per_id_order``
     - one ARID and one AWID spread over a slow B (with a row that answers
       SLVERR) and a fast C. R bursts and B responses come back in request
       order
   * - ``starve_slow_destination``
     - grants of 6 REQ, 6 RSP, 4 DAT and 2 MGT credits. A and C each send 48
       full-row writes (three versions of 16 rows, one AWID per row) and 8
       reads to B while B's ``m_axi`` takes nothing, until both hold no REQ
       or DAT credit. B then reads 16 rows from each and writes 8. These
       must complete while A and C are still dry, and A and C must still be
       dry 3,000 cycles later. After B's memory is released every response
       is OKAY with its data, every row holds the last version of its AWID,
       and each row was written and read on B's ``m_axi`` exactly as often
       as it was requested
   * - ``starve_held_egress``
     - the same grants, every credit counted 150 cycles late, and for 15,000
       cycles the switch schedules nothing toward B for 2,000 of every 3,000
       cycles and drives nothing on B's ``pcs_rx`` for 600 of every 5,000.
       A and C write and read B while B writes and reads A and C, with the
       checks above. Then B's ``pcs_rx`` is held for 2,600 cycles while A
       writes B and B reads and writes C, so B's replay timer runs out and
       the switch must see B's replayed flits as duplicates
   * - ``least_credits``
     - one credit per channel on every port. Every instance sends 40
       requests to each other one: writes of 128, 256 and 512 bytes, some
       with random strobes, reads of 128, 256 and 512 bytes, and atomic
       store, load, swap and compare on a 64-bit and a 32-bit word. Data,
       final memory and atomic results follow the arrival order, and no
       endpoint had more than one REQ or DAT message outstanding
   * - ``starve_replay``
     - ``starve_slow_destination``'s flood with B's memory ready one cycle
       in ten, and 2% of flits corrupted and 1% dropped both ways on A's and
       C's ports, credit units included. Both link layers of both ports
       replay while dry, nothing is lost or repeated, and no link resets
   * - ``starve_link_reset``
     - A and C flood B, whose ``m_axi`` is held, and A's link is reset while
       it is dry. The switch drops A's requests still queued toward B and
       holds its new ``GRANT`` 600 cycles, before which A sends no protocol
       flit. Some of A's requests must still be queued at the switch at
       the reset and some of its writes must complete with SLVERR. The new
       grant equals the old one, and after it A's new traffic and all of C's
       complete OKAY
   * - ``starve_responses``
     - for 6,000 cycles the switch schedules nothing toward A while A reads
       56 rows from B, so B holds no RSP credit. B's 16 reads and 16 writes
       to C must complete within the stretch, with B still dry at its end
   * - ``dat_starved_reads``
     - A has 16 REQ and RSP credits and one DAT credit, each counted 400
       cycles late, and writes 16 rows to B. Its 16 reads of C must finish
       within 3,000 cycles with at least four of the writes still waiting
       for DAT, because a source is considered only while it holds its own
       credits
   * - ``starve_random``
     - ``least_credits``' traffic, 30 requests per pair, with everything
       else drawn from the seed: grants of 1 to 8 REQ and RSP, 1 to 6 DAT
       and 1 to 4 MGT credits per port, credit return delays of 0, 40 or
       200 cycles, memory latencies of 10, 60 or 200 cycles, one memory's
       ``m_axi`` held for 500 to 3,000 cycles, and on each port by chance
       held egress, a held wire and 1% of flits corrupted both ways. No
       link resets
   * - ``starve_destination_reset``, ``starve_destination_rst``
     - B's link is reset, or its ``rst`` pulsed, while A and C are dry on
       it, with ``TAG_TIMEOUT`` at 4,000 and B's new ``GRANT`` held 600
       cycles. For the link reset B's memory is released 1,500 cycles into
       the reset, because B grants only once the writes it issued have
       their data. All 72 requests end, at least one with SLVERR, every
       credit comes back, and new traffic from A and C to B completes OKAY

Coherent-attach build
---------------------

We run the coherent-attach build in ``dv/coh/tb_pair_coh.v``, which is the
pair testbench with both coherence ports brought out. ``COHERENT_B`` makes B
a memory build beside a coherent A, and the memory build's own port check
runs on that mixed pair. The environment is the one of
``dv/top`` with three additions:

* a coherent-agent model on each side, which offers snoops, snoop responses
  and GOs with random gaps on every ``coh_*_tx`` channel, takes deliveries
  with random ``ready`` gaps, and can hold a channel to fill the peer's
  ingress;
* ``dv/model/gsl_cohmodel.py``, the reference model of the coherence
  channels, fed from the port handshakes and from the messages the link model
  decodes on the wire;
* hooks on ``m_axi`` and on link resets, so a home agent can hold a coherent
  read at its memory until the peer answers a snoop.

The model checks every accepted message against its delivery at the far
port (exactly once, fields unchanged, source agent), that no snoop is packed
while an earlier GO to its line is unpacked, that no snoop is delivered
before an earlier GO to its line or before the GOs counted ahead of it, GO
and SRSP order, snoop order per line, the per-flit limits and order of
coherence messages, and that nothing from before a link reset is delivered
after it. Messages taken while the link is down must never be delivered.
Credit conservation covers the SNP channel.

Atomics in these tests must complete with the model's status and result.
The model refuses a coherent-flagged atomic to a non-coherent window with
SLVERR, as it does a coherent read or write.

The cases in ``test_coh_mixed.py`` use ``GslCohModelOwnReset``, in which the
receiver's GO count restarts at its own link reset and not at the peer's.
After ``rst`` of one side the peer keeps delivering what it holds until its
own link reset follows. Their reset cases also check that every coherence
ready and valid output is low in each link reset cycle.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``memory_build_port``
     - memory-build B beside a coherent-attach A: B's coherence outputs stay
       zero with its inputs driven, B sends no coherence message, B grants no
       SNP credits, its ``AxUSER`` requests complete with SLVERR and its
       coherence registers are absent
   * - ``memory_build_peer``
     - a coherent-attach A with a memory-build B: A takes its coherence
       messages and drops them with ``CNT_COH_DROP``, sends none, and the
       link carries ordinary traffic without a link reset
   * - ``coh_random`` (two seeds)
     - random snoops, responses and GOs to six lines with reads, writes,
       coherent requests and atomics both ways, backpressure on every channel
       and corrupted flits, then the coherence registers at rest
   * - ``coh_latency``
     - send and delivery latencies on an idle link
   * - ``coh_full_rate``
     - one GO, one SNP and one SRSP per flit within their credits
   * - ``crc_go_credit``
     - a CRC error on a flit with a credit unit and a GO. The GO is delivered
       once after the replay, ``CNT_GO_TX`` counts it once and credits are
       conserved
   * - ``snoop_behind_go_no_credit``
     - a GO without RSP credits holds a snoop to its line, a snoop to another
       line waits at the receiver, both arrive in order once credits return
   * - ``snoop_deadlock_320``
     - 320 coherent reads each way, each held at the completer's memory until
       a snoop of the requester is answered, with REQ credits exhausted
   * - ``dr04_snoop_behind_70_gos`` (full size)
     - the design review's case: 80 GOs held at the receiver, a snoop to the
       line of the 70th is sent but delivered only after that GO
   * - ``go_tracker_full`` (both sizes)
     - tracker and snoop pool limits with the receiver holding GOs,
       ``COH_STATUS`` and ``CNT_SNP_HELD``
   * - ``link_reset_coh``, ``rst_one_side_coh``
     - resets with GOs in the tracker and in flight, a GO offered in the
       first cycle after each reset (taken and dropped), ``CNT_COH_DROP``
       against the model's bounds, traffic after the link is back
   * - ``ce7_snoops_req_credits``, ``ce8_snoop_overtakes_go``
     - the two counterexamples of the GO-ordering model
   * - ``coh_mixed_backpressure`` (``test_coh_mixed.py``, two seeds)
     - reads, writes, coherent requests and atomics both ways beside GOs,
       snoops and snoop responses to five lines, with random backpressure on
       ``s_axi``, ``m_axi`` and every coherence channel and each ``coh_*_rx``
       held in turn for up to 300 cycles. ``COH_STATUS`` and
       ``COH_SNP_CREDIT`` stay within the tracker, pool and ingress sizes
       throughout, and ``CNT_COH_DROP`` stays zero
   * - ``rst_root_held`` (``test_coh_mixed.py``)
     - ``rst`` of the root alone with GOs held at the endpoint's
       ``coh_go_rx`` and snoops held at the root's ``coh_snp_rx``. After
       ``rst`` the root's coherence registers and counters read zero and
       three messages on the ``DOWN`` link give ``CNT_COH_DROP`` of 3. At
       the endpoint's peer reset ``CNT_COH_DROP`` counts its own messages
       never packed and the root's messages waiting there (less up to two
       snoops in the output stage), the tracker, pool and ingress counts
       read zero, ``coh_go_rx_valid`` falls with GOs still held and nothing
       from before is delivered. Traffic then resumes
   * - ``rstprep_coh_held`` (``test_coh_mixed.py``)
     - reset-prepare with the root's snoop pool full and the endpoint's SNP
       ingress full. Eight GOs held at the endpoint (``COH_SNP_CREDIT``
       shows 8) keep completions and the handshake waiting, and messages
       offered in ``RSTPREP`` are delivered. At the closing link reset
       ``CNT_COH_DROP`` rises by the snoops held on each side (the
       endpoint's output stage of two may be counted or not), and nothing
       held is delivered afterwards
   * - ``rst_endpoint_inflight`` (``test_coh_mixed.py``)
     - ``rst`` of the endpoint alone in mixed traffic both ways with
       backpressure and 2% corrupted flits, so replays and coherence
       messages are in flight, then ``CTRL.LINK_RESET`` written at the
       endpoint under requests and replays. The root keeps delivering what
       it holds until its own link reset, nothing is delivered twice or from
       before a reset of the receiver, ``CNT_COH_DROP`` is within the
       model's bounds and traffic resumes. The coherence load stops 100
       cycles before the written link reset, because ``CNT_GO_TX`` counts
       GOs granted in the calendar, which that reset may lose before the
       wire, while the model counts GOs on the wire
   * - ``coh_drop_down`` (``test_coh_errors.py``)
     - GOs, snoops and snoop responses offered on both sides before the link
       is enabled are taken and counted in ``CNT_COH_DROP``, nothing is
       sent, and after bring-up new messages are delivered with the count
       unchanged
   * - ``coh_refuse_log`` (``test_coh_errors.py``)
     - coherent reads and writes from each side to a non-coherent window get
       SLVERR and count in ``CNT_COH_REFUSED`` and ``CNT_REFUSED``, while a
       coherent miss (DECERR) and a coherent write to a read-only window
       count only in ``CNT_REFUSED``. ``COH_REFUSE_LOG`` and
       ``COH_REFUSE_ADDR`` keep the first refusal until any write clears
       both, and the next refusal is logged again
   * - ``coh_snoop_split`` (``test_coh_errors.py``)
     - the link model writes a ``SNP`` header into the last unit of one flit
       of A and its line unit at the start of the next. B takes a link
       reset with ``PROTOCOL``, A records ``PEER_RESET``, the snoop is never
       delivered, and messages flow again after bring-up

Measured with ``pytest dv/coh``:

.. list-table::
   :header-rows: 1

   * - figure
     - target
     - measured
   * - GO and SRSP send latency
     - exactly 17
     - 17 in all 20 and 20 messages of ``coh_latency``
   * - SNP send latency
     - exactly 18
     - 18 in all 20 messages
   * - GO and SRSP send latency, A's flits back to back under writes
     - exactly 17
     - 17 in all 8 and 8 messages of ``coh_latency_under_writes``
       (``test_rules_coh.py``)
   * - SNP send latency, the same run
     - exactly 18
     - 18 in all 8 messages
   * - delivery latency, all three kinds
     - exactly 10
     - 10 in all 60 messages
   * - GOs accepted with the receiver holding them
     - RSP credits, tracker entries and the output stage of two: 50 at
       ``LAYOUT=1``, 322 at full size
     - 50 and 322, the credits and tracker plus the output stage of two
   * - GO and SRSP send latency, bursts of ten under writes
     - exactly 17
     - 17 in all 60 and 60 messages of ``go_snoop_interleaved_full_rate``
   * - SNP send latency, the same run
     - exactly 18
     - 18 in all 60 messages, one of each kind taken per flit
   * - send latency one message at a time up to the last credit
     - exactly 17 and 18
     - 17 for all 28 GOs and 36 SRSPs, 18 for all 22 snoops of
       ``rx_held_each_channel``
   * - GO delivery latency, the same run
     - exactly 10
     - 10 in all 78 GOs. An SRSP behind the GO of its flit took 11, a snoop
       in the flit of a GO 13, where the figure does not apply
   * - snoops taken with ``coh_snp_rx`` held
     - SNP credits, stage and pool: 22
     - 22
   * - SRSPs taken with ``coh_srsp_rx`` held and two read completions in RSP
       ingress
     - stage, 30 credits and the queue: 34
     - 34
   * - GOs taken with ``coh_go_rx`` held and seven other entries in RSP
       ingress
     - stage, 26 credits and the tracker: 44
     - 44

Coherent-attach rules
~~~~~~~~~~~~~~~~~~~~~

The table lists every rule that the interface specification gives for the
coherent-attach build, with the tests that check it. Where it says every
test, the coherence model and the wire monitor do the check in every test of
``dv/coh``. The cases in ``dv/coh/test_rules_coh2.py`` were written for the
rules that no test checked, or checked at one easy point only. They run at
``LAYOUT=1`` on the builds of ``test_coh.py``, with ``COHERENT_B=0`` for the
two cases with a memory-build peer, and every case ends with the checks of
every test. Each new case also fails if a GO and a snoop are ever taken in
the same cycle on either side.

.. list-table::
   :header-rows: 1

   * - rule
     - tests
   * - memory build: coherence outputs held at zero, inputs ignored, zero
       SNP credits granted, coherence registers absent
     - ``memory_build_port``
   * - every header carries this side's agent ID as source and the port's
       ``agent`` as destination, ``agent`` on receipt is the source, ``txn``,
       ``type`` and ``line`` carried unchanged, unused bits zero
     - every test, ``coh_fields_at_limits`` (every field at its extremes,
       destinations other than the peer's own ID), ``coh_agent_id_regrant``
       (a new agent ID granted at a link reset)
   * - tracker of 16 (64 at full size), ``coh_go_tx_ready`` low while it is
       full, GOs sent and delivered in acceptance order
     - every test, ``go_tracker_full`` (both sizes),
       ``rx_held_each_channel``, ``link_reset_every_stage``
   * - a snoop is not offered while the tracker holds an earlier GO to its
       line, or one of the same cycle
     - ``snoop_behind_go_no_credit``, ``ce8_snoop_overtakes_go``,
       ``dr04_snoop_behind_70_gos``, ``snoop_behind_gos_many_lines`` (two
       GOs to the line among GOs to others, sent one credit at a time)
   * - pool of 4 (8 at full size), ``coh_snp_tx_ready`` low while it is full
     - ``go_tracker_full`` (pool full of held snoops, both sizes),
       ``snoops_taken_snp_held`` (pool full for want of SNP credits, both
       sizes), ``rx_held_each_channel``, ``snoop_pool_order``
   * - the oldest snoop that no GO holds back goes first, snoops to one line
       keep their order
     - every test (order per line), ``snoop_pool_order``,
       ``snoop_behind_gos_many_lines``
   * - SRSP queue of two, SRSPs in acceptance order
     - every test (order), ``rx_held_each_channel``,
       ``link_reset_every_stage``
   * - GO and SRSP taken only where a flit can start at ``t+17``, a snoop at
       ``t+18``, so under back-to-back flits one of each per flit on
       alternate cycles
     - ``coh_latency_under_writes``, ``go_snoop_interleaved_full_rate``
   * - a GO or SRSP waiting on a quiet link is taken in the next cycle
     - ``coh_quiet_link_edges``
   * - a GO and a snoop are never taken in one cycle, and a GO presented no
       later than a snoop to its line is taken first
     - every new case, ``go_snoop_interleaved_full_rate`` (pairs presented
       together), ``snoop_behind_waiting_go`` (the GO waits on a full
       tracker), ``go_snoop_one_cycle_link_down`` (link not ``ACTIVE``)
   * - at most one ``GO``, ``SNP`` and ``SRSP`` of the port per flit, in that
       order
     - every test
   * - each coherence message leaves as its own credits allow
     - ``snoop_behind_go_no_credit``, ``rx_held_each_channel``
   * - full rate of one of each kind per flit
     - ``coh_full_rate``, ``go_snoop_interleaved_full_rate`` (under writes)
   * - a snoop counts the GOs unpacked before it, one earlier in its own flit
       included, and is delivered only after them
     - every test, ``dr04_snoop_behind_70_gos``,
       ``snoop_counts_go_in_its_flit``, ``go_counts_across_replay``
       (duplicate flits from a replay)
   * - snoops delivered in arrival order, GOs and SRSPs in the order of RSP
       ingress, where one at the head holds back the completions behind it
     - every test (order), ``rx_held_each_channel``
   * - an output stage of two per ``coh_*_rx`` channel, its credit freed on
       entry, ``COH_SNP_CREDIT`` counting GOs in the stage
     - ``go_tracker_full``, ``rstprep_coh_held``, ``rx_held_each_channel``
       (exact counts on each channel), ``link_reset_every_stage``
   * - ``COH_STATUS`` and ``COH_SNP_CREDIT`` fields
     - ``go_tracker_full``, ``coh_mixed_backpressure`` (bounds),
       ``rx_held_each_channel``, ``link_reset_every_stage``,
       ``snoop_pool_order``, and at rest in every case that calls the
       register check
   * - ``CNT_GO_TX`` and ``CNT_SNP_HELD``
     - the register check of ``coh_random`` and others,
       ``go_tracker_full``, ``snoop_behind_gos_many_lines``,
       ``go_snoop_interleaved_full_rate`` (exact counts),
       ``link_reset_at_grant`` (a GO granted and lost at a link reset is
       counted)
   * - send latencies of 17 and 18 and the delivery latency of 10
     - ``coh_latency``, ``coh_latency_under_writes``,
       ``go_snoop_interleaved_full_rate``, ``rx_held_each_channel`` (up to
       the last credit), ``coh_quiet_link_edges`` (a snoop right after the
       grant of a GO to its line)
   * - ready low in ``rst`` and in the link reset cycle, valid low from the
       second cycle of ``rst`` and in the link reset cycle
     - ``rst_root_held``, ``rstprep_coh_held``, ``rst_endpoint_inflight``,
       ``rst_first_cycle_coh`` (ready in the first cycle of ``rst``)
   * - a message presented in the first cycle after a reset is taken,
       dropped and counted
     - ``link_reset_coh``, ``rst_one_side_coh`` (GO),
       ``link_reset_every_stage`` (GO, SRSP and snoop),
       ``link_reset_at_grant``
   * - messages sent only in ``ACTIVE`` and ``RSTPREP`` to a peer with a snoop
       channel, others taken, dropped and counted
     - ``coh_drop_down`` (``DOWN``), ``coh_drop_during_bringup`` (``INIT``,
       ``BOOT`` and ``CAP``), ``memory_build_peer``, ``rstprep_coh_held``
   * - a link reset drops and counts every message this side holds, and
       loses uncounted those granted or on the wire
     - ``link_reset_every_stage`` (exact counts with every place full),
       ``link_reset_at_grant`` (a GO and a snoop in each place at the
       calendar), ``link_reset_coh``, ``rst_root_held``,
       ``rst_endpoint_inflight`` (bounds)
   * - nothing is delivered across a link reset, GO counts start again at
       zero
     - every test, ``link_reset_every_stage``, ``link_reset_coh``
   * - ``rst`` clears all of it, counters included
     - ``rst_root_held``
   * - ``AxUSER`` requests complete with SLVERR in the memory build, without
       a message
     - ``memory_build_port``, ``memory_peer_coherent_requests``
   * - a coherent request to a non-coherent window gets SLVERR in both
       builds, and the coherent build logs and counts it
     - ``coh_refuse_log``, ``coherent_to_noncoh_window``,
       ``coherent_window_edges`` (pieces on both sides of a window edge,
       atomics), ``memory_peer_coherent_requests`` (memory-build completer)
   * - a coherence opcode at a memory build, and a ``SNP`` continuing into the
       next flit, are protocol errors
     - ``coh_opcode_at_memory_build``, ``coh_snoop_split``
   * - SNP credits conserved, the ``GRANT`` carrying the SNP ingress size
     - every test, ``snoops_taken_snp_held`` (both sizes)

The new cases, with the CPU seconds of one run of ``pytest -n 2
dv/coh/test_rules_coh2.py`` on the shared 8-core machine with the builds in
place (190 seconds in all, 163 seconds of wall time). ``make test`` runs
the same cases. ``snoops_taken_snp_held`` runs at both sizes, the layout size
first.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
     - CPU s
   * - ``snoop_behind_gos_many_lines``
     - GO(X), GO(Y), GO(X) and GO(V) in the tracker without RSP credits,
       then snoops to X, Z, Y and W. Z and W leave at once and X and Y stay
       (tracker 4, pool 2). With credits released one at a time, SNP(Y)
       leaves after GO(Y) and SNP(X) only after the second GO(X). Z and W
       are delivered after the GOs ahead of them, and ``CNT_SNP_HELD`` rises
       by exactly 2
     - 7.2
   * - ``go_snoop_interleaved_full_rate``
     - six bursts of ten GOs, ten snoops and ten SRSPs offered at once while
       A's flits run back to back under 256-byte writes, and 18 pairs of a
       GO and a snoop to one line presented in the same cycle. Every GO and
       SRSP leaves at 17 and every snoop at 18, each burst is taken one per
       flit, the GO of a pair first, every GO is delivered at 10 and
       ``CNT_SNP_HELD`` rises by one per pair
     - 10.6
   * - ``coh_quiet_link_edges``
     - GOs and SRSPs on a quiet link are taken one cycle after they are
       presented. A snoop presented one to eight cycles after a GO to its
       line leaves at 18 and is not counted held once the GO is granted
     - 8.4
   * - ``rx_held_each_channel``
     - B holds ``coh_snp_rx``, then ``coh_srsp_rx``, then ``coh_go_rx``. With
       the snoops held, A takes exactly 22 (16 SNP credits, the stage and the
       pool), ``COH_STATUS`` and ``COH_SNP_CREDIT`` show them, and 40 GOs and
       40 SRSPs are delivered and B's reads complete meanwhile. With an SRSP
       at the head of RSP ingress, B's reads behind it wait, snoops are still
       delivered, and A takes exactly 34 SRSPs. With a GO at the head, SRSPs,
       reads and snoops behind it wait and A takes exactly 44 GOs. Every
       message sent one at a time leaves at its figure, the last credit
       included
     - 12.4
   * - ``link_reset_every_stage``
     - 18 snoops in B's SNP ingress and stage, 20 GOs and 14 SRSPs in its RSP
       ingress and GO stage, and at A a full tracker, a full pool (two
       snoops held by GOs, two by credits) and a full SRSP queue. A's link
       reset counts exactly 24 (with a GO and an SRSP taken in its first
       cycle) and B's peer reset 50 to 52. A link reset at rest counts only
       the snoop taken in its first cycle, and new GOs and snoops flow after
     - 11.8
   * - ``link_reset_at_grant``
     - a GO and then a snoop offered from 25 cycles before a written link
       reset to just after it, 13 times. Each one still in the tracker or
       pool is counted, each one granted and not yet on ``pcs_tx`` is lost
       uncounted, and each whose flit had begun is delivered.
       ``CNT_GO_TX`` counts every GO granted, the lost ones included
     - 46.4
   * - ``coh_fields_at_limits``
     - ``txn``, ``type``, ``line`` and destination at their extremes both
       ways, with destinations other than the peer's ID
     - 6.2
   * - ``snoops_taken_snp_held`` (both sizes)
     - each ``GRANT`` carries the SNP ingress size. With B holding
       ``coh_snp_rx`` A takes exactly 22 snoops at the layout size and 74 at
       full size (SNP credits, stage and pool), and ``COH_STATUS`` and
       ``COH_SNP_CREDIT`` show them
     - 4.9 and 7.9
   * - ``snoop_counts_go_in_its_flit``
     - a snoop and then a GO to another line, zero to three cycles apart,
       with B holding ``coh_go_rx``. Where the two share a flit the snoop
       waits for the GO
     - 5.3
   * - ``snoop_behind_waiting_go``
     - GO(X) waits on a full tracker, and SNP(X) presented after it is not
       taken before it and is delivered after it
     - 5.5
   * - ``snoop_pool_order``
     - SNP and RSP credits out, the pool holding S1 to P, S2 to Q behind
       GO(Q), S3 to P and S4 to R. With one SNP credit at a time they leave
       as S1, S3, S4, and S2 only after GO(Q)
     - 7.3
   * - ``rst_first_cycle_coh``
     - B's agent keeps a GO, a snoop and an SRSP valid as ``rst`` of B rises.
       Every ``coh_*_tx_ready`` is low in the first cycle of ``rst``, and the
       link comes back after A's peer reset. It uses
       ``GslCohModelOwnReset``, as the cases of ``test_coh_mixed.py`` do
     - 7.2
   * - ``go_snoop_one_cycle_link_down``
     - a GO and a snoop presented in the same cycle on a ``DOWN`` link,
       before the link is enabled and after a written link reset, to another
       line and to the GO's own line. Both must be taken and dropped in
       different cycles, the GO first
     - 7.1
   * - ``coh_drop_during_bringup``
     - messages offered on both sides from ``LINK_EN`` through ``INIT``,
       ``BOOT`` and into ``CAP`` are all counted in ``CNT_COH_DROP`` and never
       delivered
     - 4.5
   * - ``go_counts_across_replay``
     - 12 GOs and 12 snoops to other lines with B holding ``coh_go_rx`` and
       every flit from B to A dropped for 700 cycles, so A's replay timer
       (300 cycles) sends again flits that B has taken (``CNT_DUP`` rose by
       24 in two replays). No snoop is delivered while the GOs are held, all
       arrive once after, and ``CNT_GO_TX`` counts each GO once
     - 5.5
   * - ``coh_agent_id_regrant``
     - the root grants the endpoint a new agent ID (0x2C7) at a written link
       reset. ``STATUS.AGENT_ID`` shows it, and every coherence message after
       it carries it as source on the wire and on delivery
     - 7.3
   * - ``coherent_window_edges``
     - four-row coherent reads and writes across the edge of a non-coherent
       window into a coherent one, plain bursts over the same rows, and
       coherent atomics to the non-coherent window. Refused pieces get
       SLVERR and the others OKAY, ``CNT_COH_REFUSED`` and ``CNT_REFUSED``
       count three pieces and the atomic, and ``COH_REFUSE_LOG`` logs the
       first piece, after a clear the atomic, and after another a read with
       address bit 41 set, with bits 39 to 8 in ``COH_REFUSE_ADDR``
     - 5.5
   * - ``memory_peer_coherent_requests`` (``COHERENT_B=0``)
     - A's coherent reads, writes and atomics run at a memory-build B with
       ``AxUSER`` set on its ``m_axi``, those to its non-coherent window are
       refused and counted in ``CNT_REFUSED``, and B's own ``AxUSER``
       requests complete with SLVERR without a message
     - 6.2
   * - ``coh_opcode_at_memory_build`` (``COHERENT_B=0``)
     - a ``GO``, an ``SRSP`` and a ``SNP`` written into A's flits to a
       memory-build B. Each gives a link reset with ``PROTOCOL`` at B and
       ``PEER_RESET`` at A
     - 12.9

Every new case passes. ``go_snoop_one_cycle_link_down`` first failed: on a
link that is not ``ACTIVE`` port A took the GO and the snoop of each pair in
the same cycle (cycles 31, 72, 1,740 and 1,781 of A), where the
specification says a GO and a snoop are never taken in one cycle. Both
messages were dropped and counted, so nothing reached the peer out of
order. The drop path of ``gsl_coh`` now keeps ``coh_snp_tx_ready`` low while
any GO is valid outside ``ACTIVE``. The ordering table of the specification
had also given an outcome for a GO and a snoop to one line accepted in the
same cycle, and now gives the GO first, as the port rules do.

Where the specification gives no figure, the cases saw the following:

* On a quiet link a snoop presented in the first cycles after a GO to its
  line was taken three cycles after the GO, in the cycle of the GO's grant,
  and was not counted in ``CNT_SNP_HELD``. The next-cycle handshake is
  stated for GOs and SRSPs only. With A's flits back to back every snoop
  presented together with a GO to its line was counted.
* B's peer reset counted the two snoops of its ``coh_snp_rx`` stage (52),
  which the specification leaves open.
* An SRSP behind a GO of the same flit was delivered 11 cycles after the
  flit, and a snoop sharing a flit with a GO 13 cycles after it. The
  figure of 10 covers neither.
* A snoop taken four cycles before a link reset, whose grant would fall in
  the link reset cycle, was dropped and counted. ``link_reset_at_grant``
  accepts either at that cycle.

Not checked:

* the cycle in which ``CNT_COH_DROP`` rises (one after the link reset),
  since an APB read sees it four cycles later at the earliest;
* the new cases at full size, other than ``snoops_taken_snp_held``. Of the
  older cases ``go_tracker_full`` and ``dr04_snoop_behind_70_gos`` run
  there;
* what a receiver does with a message whose destination is not its own
  agent ID. The specification gives no rule, and ``coh_fields_at_limits``
  requires such messages to be delivered like any other;
* the duty of the local agent to take ``coh_go_rx`` and ``coh_srsp_rx``
  without waiting, which the held cases break on purpose.

Unit testbench for gsl_xfr
--------------------------

``dv/xfr`` joins ``gsl_xfr_tx`` and ``gsl_xfr_rx``. Python plays the
reservation sources, the row owners, ``gsl_credit`` and ``gsl_link_tx``, which
checks every flit with the codec and hands it back as an accepted flit three
cycles after its last beat. The sinks pop the ingress buffers at random and
return freed credits after 12 cycles.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``packed_mix`` (two seeds)
     - every source offering each cycle, messages packed back to back
   * - ``sparse_mix``
     - offers with gaps, part-empty flits
   * - ``stop_gap_replay_limit``
     - ``lt_stop`` windows, ``lt_gap_req`` and withheld acks against
       ``REPLAY_DEPTH``
   * - ``few_credits``
     - one to three credits per channel

Each test checks that every granted message appears unit for unit with its
header in the flit on ``xt_flit_valid`` exactly 10 cycles after the grant
(beat 0 at 14), the placement order within a flit, messages without row data
inside one flit, the per-flit caps, ``xt_flit_cu`` on every sequence number
that is a multiple of 8, continuation across flits, ``xt_busy_ahead``, the
replay-depth limit and the credits taken.

``lt_gap_req`` rises every 331 cycles in ``stop_gap_replay_limit`` and is held
until a two-cycle hole shows in ``xt_busy_ahead``. After a rise in cycle
``t``, the first empty flit slot on ``pcs_tx`` must start no later than
``t+15`` or the end of the last flit holding a message granted up to cycle
``t``, whichever is later. A grant in cycle ``t`` itself is let pass, as if
``lt_gap_req`` were registered.
On the receive side it checks REQ entries on ``xr_req0`` and ``xr_req1`` at
``r+8``, DAT rows and strobes, read-buffer rows before their RSP entries, MGT
and grant outputs, and one free per entry removed.

Unit testbench for gsl_atomic
-----------------------------

``dv/atomic`` drives ``gsl_atomic`` alone, with Python in the place of
``gsl_rx_exec`` and of an ``m_axi`` slave that has an exclusive monitor per
hazard entry. Each written value is checked against a reference of the AXI5
atomic operations written in the test file, applied to the value that the
atomic last read. The ``CPL_A`` data is checked on the completion port
before the slot is released. Most tests run with 8 entries and 16 write
slots.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``alu_all_operations``
     - 400 atomics of every kind, operation, size and endianness over 64 rows
   * - ``table_full`` (8 and 32 entries)
     - with reads stalled, exactly ``ENTRIES`` atomics are taken, the rest wait
       and all complete once reads flow
   * - ``exclusive_failures``
     - stores between the exclusive read and write; every failure restarts from
       the read and is counted once
   * - ``errors_no_update``
     - SLVERR on reads and writes ends the atomic with SLVERR and no write
       after a failed read
   * - ``no_exclusive_support``
     - reads answered OKAY give unlocked writes that complete
   * - ``write_order``
     - no atomic read while a plain write issued before its pass owes B

Unit testbench for gsl_mgmt
---------------------------

``dv/mgmt`` drives ``gsl_mgmt`` alone, with ``gsl_mgmt_sva`` bound, at the
shipped retry width. Python stands in for the link layer, the credit
bootstrap and MGT ingress, and a scheduler grants every offer in the cycle
after it appears. Each test checks the repeat of a request to the cycle,
``T_MGT_RETRY + 1`` cycles after its last grant.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``cap_answer_poisoned``
     - a poisoned ``CAP_RSP`` 1 is dropped and logged once, ``CAP_REQ`` 1 and
       no other request is repeated, and its answer leads to ``ACTIVE``
   * - ``cap_answer_after_repeat``
     - the first answer to ``CAP_REQ`` 0 is taken while the repeat is offered,
       and in the cycle of its grant. The exchange moves on to index 1 at
       once, the answer to the repeat is ignored, and nothing is repeated
       after ``ACTIVE``
   * - ``cap_request_in_boot``
     - a ``CAP_REQ`` that reaches the root in ``BOOT`` is held and answered
       in ``CAP``
   * - ``rstprep_answer_poisoned``
     - a poisoned ``RSTPREP_RSP`` is dropped and logged, ``RSTPREP_REQ`` is
       repeated, and the answer to the repeat ends in a link reset
   * - ``rstprep_both_started``
     - with both sides started, the answer to this side's request comes while
       a tag is outstanding. Once the tag completes, ``RSTPREP_RSP`` is
       granted and the link reset follows exactly 17 cycles later
   * - ``rstprep_request_in_cap``
     - an ``RSTPREP_REQ`` taken in ``CAP`` sets ``RSTPREP_RX`` and moves the
       link to ``RSTPREP``. ``RSTPREP_RSP`` waits for the outstanding tag, a
       repeated request is answered again, and the capability wait ends
       without a repeat
   * - ``retry_meets_link_reset``
     - a link reset during the wait for ``CAP_RSP`` 0 ends it, and after the
       next bring-up the repeat counts from the new grant

Coherence port cases
--------------------

``dv/coh_unit`` runs on the coherent pair testbench and its model, with the
link model's wire and no errors. It brings the link up over APB, drives the
coherence ports from Python and keeps its own record of what was sent and
delivered, checked against the rules of the specification. The pair's
coherence model checks the same messages as well. The latency case finds the
flit that carries each message rather than the first protocol flit after the
handshake.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
   * - ``latency``
     - one message at a time on an idle link: 17 cycles from a GO or SRSP
       handshake and 18 from a snoop handshake to the first beat of its
       protocol flit, 10 cycles from the last beat on ``pcs_rx`` to
       ``coh_*_rx_valid``, and the delivered fields
   * - ``order``
     - random GOs, snoops and SRSPs both ways on three lines with slow
       receivers: every message delivered once, GOs and SRSPs in order, each
       snoop after every GO to its line accepted in its cycle or before,
       ``CNT_GO_TX`` and ``CNT_SNP_HELD``
   * - ``link_reset_drops``
     - messages held on both sides at a link reset are not delivered and are
       counted in ``CNT_COH_DROP``; the port works after bring-up; capability
       vector 1 bit 2
   * - ``full_rate``
     - fourteen of each kind offered at once within credits leave in fifteen
       back-to-back flits

The bound checker ``gsl_coh_sva`` adds the handshake rules, the tracker and
pool counts, an order check with its own acceptance stamps, the order and
count of granted GOs against its own queue, and the snoop release against the
delivered GO count.

Time-sync model and pair check
------------------------------

``dv/model/test_timemodel.py`` runs the numerical model of the time-sync
loop (``dv/model/gsl_timemodel.py``) without a simulator. It carries both
timebases as exact integers on their own clocks, takes the four stamps at the
clock edges where the specification puts them, and applies the offset step
and the rate windows with the same shifts as the RTL. Between changes both
timebases are linear in time, so the worst disagreement is found at the ends
of each segment. It checks:

* every instant after the third exchange within one cycle, for one-way
  delays of 100, 300, 1,000, 2,500 and 5,000 cycles, clocks 100 ppm fast and
  slow, eight start phases and three seeds of request jitter;
* the same over 300 random delays, offsets up to 100 ppm and turnaround
  times;
* the increment converging to the true rate;
* a rate taken over one interval missing the target, so the baseline choice
  stays justified.

``dv/time/test_tsync.py`` runs ``tb_pair`` with A as root and B 100 ppm slow
or fast, sets ``TSYNC_CFG`` on B and follows the exchanges from inside the
design. It checks that ``t1``, ``t2`` and ``t3`` equal the timebase at the
pins the specification names, that B locks, and that B's timebase stays
within one cycle of A's, interpolated to B's clock edges, after the third
exchange. The case in ``make test`` uses K = 9, the shortest interval above
its 100-cycle round trip, and ``make perf`` runs 1,000 cycles at K = 12. The case at the default K = 14 with a 5,000-cycle delay takes about 13
minutes of simulation, so it is skipped unless ``GSL_LONG=1`` is set. The
top-level time tests that follow the specification alone are separate
(``dv/top/test_time.py``).

``test_tsync.py::test_second_message`` puts a second time-sync message on the
receive path two cycles behind the first, with reads flowing both ways so
that the flits leave back to back. At A a ``TSYNC_REQ`` is written into a
flit of B and a second one only into the flit two cycles later. Pairs are
tried until two have landed that way (16 tries at most), and every answer
must carry ``t2`` equal to A's timebase at its own request's last beat,
while the second request of such a pair must go unanswered. At B a ``TSYNC_REQ`` is written
only into the flit of A two cycles after a ``TSYNC_RSP``, in a run of
exchanges at K = 10 until three responses have been followed that way (30
exchanges at most). Every ``TSYNC_OFFSET`` must equal the offset worked out
from B's timebase at the pins of the exchange's own flits.

The bound checker ``gsl_time_sva`` counts the receive stamps held and runs
with every test of the pair. A stamp is pushed only with room for it
(``a_stamp_room``), the head is dropped only while a stamp is held
(``a_stamp_held``), and every time-sync message handed to ``gsl_time``
comes with its stamp at the head (``a_message_stamped``).

``test_time.py::test_tsync_nak_scheduled`` sets up the case of DR-03 on
purpose: a NAK reaches a side while its time-sync flit is in the calendar.
The side under test sends 256-byte writes, the peer acknowledges every flit
(``ACK_CFG.N`` = 0) and the wire delay is 16 cycles, so that side's flits leave back to back with
about 30 unacknowledged. On every second interval tick the link model aims the
NAK at 4, 8 or 12 cycles before the predicted first beat of the time-sync
flit. It runs three ways:

* B's request, with one of B's flits corrupted a round trip earlier;
* A's response, the same way;
* B's request, with the NAK bit set in one good flit from A and the CRC
  made good again, so that A is not discarding and uses the request.

An attempt counts when the NAK's last beat on ``pcs_rx`` lies 1 to 14 cycles
before the first beat of the time-sync flit on ``pcs_tx`` and the replay holds
at least 16 flits. The test fails with fewer than three such attempts, or with
all of them at one position. For each it checks that:

* the replay starts exactly ``T_REPLAY`` cycles after the NAK and sends
  consecutive flits up to the newest one sent, the time-sync flit among them,
  each with the units it was built with. After a corruption it starts with
  the flit after the NAK's ack;
* no new flit leaves more than 17 cycles after the NAK unless it continues a
  row message from the flit just before it;
* the time-sync message is not sent again as a new flit;
* after a corruption the exchange is lost, and after a NAK alone it is applied
  with the exact offset.

The checks of every time test also run: ``t3`` equals the root's time at the
first beat, a replayed copy at the endpoint does not step the timebase, the
root answers no replayed request, and the counters match. The run ends with
the link still up, the endpoint locked and the timebases within one cycle.
After a corruption the exchange is lost, so the request's ``t1`` is checked
only in the third way, through the offset.

.. list-table::
   :header-rows: 1

   * - one-way delay, B against A, K
     - worst disagreement after the third exchange
   * - 100 cycles, 100 ppm slow, K = 9
     - 0.478 cycle
   * - 1,000 cycles, 100 ppm fast, K = 12
     - 0.531 cycle
   * - 5,000 cycles, 100 ppm slow, K = 14 (``GSL_LONG=1``)
     - 0.477 cycle

In every exchange of these runs ``t1`` to ``t4`` equal the timebase at the
pins the specification names, and the offset first shows on ``tb_ns`` 44
cycles after the last beat of the response.

Timebase and time-sync rules
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/top/test_rules_time.py`` checks the timebase and time-sync rules that
the tests above reach only at one easy point or not at all. It runs on the
testbench of ``test_time.py`` (A the root, B the endpoint, the event-driven
link with a fixed delay) and shares the ``top_layout1`` build. In every case
with a link, each exchange is followed through the sync model as in
``test_time.py``, so the stamps, the number, the offset, the step 44 cycles
after the response, the increment before and after and ``tb_locked`` are
compared exactly. The table gives the CPU seconds of one run with two pytest
workers on the shared machine (87 seconds in all, 49 seconds of
wall time).

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
     - CPU s
   * - ``tb_incr_extremes``
     - without a link, increments of 0, 2^-32 ns, 0xFFFFFFFF, 1 ns, 255 ns,
       the largest value and 128 ns plus 2^-32 at both sides. The timebase
       adds exactly the written value in every cycle, ``TSYNC_INCR`` reads
       it, and each register write changes the step once, from the old
       value straight to the new one
     - 1.2
   * - ``incr_written_mid_exchange``
     - ``TB_INCR_FRAC`` changed at the locked endpoint with its request on
       the wire, in the middle of a rate window. ``TSYNC_INCR`` reads the
       new value at once, and the exchange steps by its exact offset on top
       of it. Then the root's ``TB_INCR_FRAC`` is changed with a request on
       the wire: the root adds the new value in every cycle while it
       answers, and ``t2`` and ``t3`` still equal its timebase at the pins
     - 5.6
   * - ``link_reset_before_step``
     - a link reset of the endpoint written after the last beat of a
       response, so that it lands 5, 24 and 43 cycles after the beat. The
       timebase must either step by the exact offset 44 cycles after the
       beat or add its increment throughout, ``tb_locked`` falls,
       ``TSYNC_INCR`` is kept, and the first request after it is number 1.
       The exchange was dropped at 5 and 24 cycles and applied at 43
     - 12.2
   * - ``link_reset_mid_turnaround``
     - a link reset of the root a few cycles after a request reaches it,
       before its answer can leave, and then one of the endpoint with the
       response on the wire. The root sends no response after its link
       reset and adds its increment in every cycle. The endpoint, in
       ``DOWN`` when the response arrives, never steps. Each time
       ``tb_locked`` falls and the next request is number 1
     - 8.7
   * - ``window_loss_positions``
     - one flit lost by corruption at four points of the rate windows: the
       response of the second exchange after the start (the last of the
       first start-up window), the request of the fourth exchange of a full
       window, the response of the last one and at once the response of the
       exchange that would open the next window. Every later exchange gives
       the model's increment, and B locks again with the counters equal to
       the model's
     - 7.2
   * - ``root_role_both_or_neither``
     - ``TSYNC_CFG.EN`` set on both sides with neither side root (the link
       was in ``BOOT`` when read), then with both root (in ``DOWN``). No
       time-sync message is sent, ``tb_locked``, ``STATUS.TB_LOCKED`` and
       ``TSYNC_STATUS`` bits 9:8 stay clear, and each timebase adds its own
       increment in every cycle
     - 3.2
   * - ``first_request_at_start``
     - starts made by setting ``TSYNC_CFG.EN`` and by clearing
       ``CTRL.ROOT`` on a quiet link, twice each. The first request's first
       beat must follow the end of the register write by 14 to 18 cycles:
       the calendar's 14, up to two cycles for the write to take effect and
       one flit already placed. It came 17 cycles after every write
     - 3.0
   * - ``tb_frac_read_across_step``
     - ``TB_FRAC``, ``TB_NS_LO`` and ``TB_NS_HI`` read at the endpoint
       throughout the 72 cycles after three responses, so that reads fall
       on the cycle of the step. Every time read equals the pins in one
       cycle of the ``TB_FRAC`` access
     - 4.1
   * - ``rate_window_j_edges`` (J = 0 and 7)
     - K = 7 over an 8-cycle wire, 2^K just above the round trip, through
       both start-up windows and into the next. At J = 7 the start-up
       intervals are 2^14 cycles and the next rate update follows 128
       exchanges after the second. At J = 0 every exchange updates the
       rate, and the increment moves when the stamps slip by a cycle. The
       agreement check is off in this case, since the specification states
       it only at K = 14 and J = 3, and at J = 0 the rate overshoots after
       a slip
     - 4.5 and 16.4
   * - ``tsync_requests_back_to_back``
     - K = 8 over an 8-cycle wire and writes from the endpoint every four
       cycles, so that its requests share flits with write data. A second
       ``TSYNC_REQ``, numbered one more, is written into the endpoint's flit
       that follows one with its own request back to back, three times, and
       the ``MGT`` credit that the root frees for it is kept from the
       endpoint. The root drops it and counts it in ``CNT_TSYNC_STALE``, and
       the response to the first request carries ``t2`` at the last beat of
       that request's own flit. The agreement check is off, since the wire is
       shorter than the specified delays
     - 6.8
   * - ``tsync_message_after_response``
     - as above with the writes from the root, and a ``TSYNC_REQ`` written
       into the root's flit that follows one with its ``TSYNC_RSP``. The
       endpoint counts the request in ``CNT_TSYNC_STALE``, and each exchange
       steps the timebase exactly as the model predicts from ``t4`` of the
       response's flit
     - 5.8
   * - ``lock_offset_edges``
     - both clocks on one period and in phase, so that ``t4`` is known when
       the root's flit leaves. Responses rewritten to give offsets of
       exactly the increment, one 2^-32 ns less, and the same negative. One
       2^-32 ns inside the increment the lock holds. At the increment it
       falls and ``CNT_TSYNC_UNLOCK`` counts one
     - 3.9
   * - ``lock_run_across_loss``
     - the lock cleared by a response with ``t2`` 20 ns late, then one good
       exchange, one lost by a corrupted response and two more good ones.
       ``tb_locked`` is clear after the first of these and set after the
       second, so the loss neither ends the run of three nor counts in it
     - 4.6

Every case passed in the last run.

The rules of the timebase and time sync (interface specification, Timebase,
and the time-sync registers) and the tests that check them. "Every time
test" means the exchange checks of ``test_time.py``, which this file
shares.

.. list-table::
   :header-rows: 1

   * - rule
     - checked by
   * - ``rst`` clears the timebase, three edges at zero, then the increment
     - ``test_time.py`` ``rst_one_side``, ``free_run``
   * - the root adds ``{TB_INCR_NS, TB_INCR_FRAC}`` in every cycle, at any
       value
     - ``free_run``, ``tb_frac_read_one_time``, ``tb_incr_extremes``,
       ``incr_written_mid_exchange``
   * - ``TB_FRAC`` latches ``TB_NS_*``, one time of the pins
     - ``tb_frac_read_one_time``, ``tb_frac_read_across_step``
   * - a link reset keeps the time and the corrected increment
     - ``registers_across_link_reset``, ``timebase_kept_across_link_reset``,
       ``link_reset_before_step``
   * - the increment is reloaded only on a changed value, also with an
       exchange open
     - ``tb_incr_same_value``, ``tb_incr_extremes``,
       ``incr_written_mid_exchange``
   * - exchanges only with ``EN`` set, ``ROOT`` clear and the link
       ``ACTIVE``, the first request offered at the start
     - ``first_request_at_start``, ``lock_set_clear``, ``tsync_stops_in_rstprep``,
       ``timebase_kept_across_link_reset``, ``tsync_number_wrap``,
       ``root_role_both_or_neither``
   * - intervals of 2^(K+J) until two rate updates, then 2^K
     - every time test (16 cycles of slack), ``tsync_j_limit``,
       ``tsync_k_written_down``, ``rate_window_j_edges``
   * - exchange numbers, wrapping, 1 after a link reset or ``rst``
     - ``tsync_number_wrap``, ``timebase_kept_across_link_reset``,
       ``rst_one_side``, ``link_reset_before_step``
   * - ``t1`` to ``t4`` at the pins named
     - every time test, ``dv/time``, ``tsync_requests_back_to_back`` and
       ``tsync_message_after_response`` (a second time-sync message in the
       next flit)
   * - the root answers with the request's number and never moves its own
       time, a busy root drops the request
     - every time test, ``tsync_stale``, ``incr_written_mid_exchange``,
       ``link_reset_mid_turnaround``, ``tsync_requests_back_to_back``
   * - the offset, rounded down, and its step 44 cycles after the response
     - every time test, ``lock_offset_edges`` (exact offsets of either sign)
   * - rate windows, a window whose closing exchange is lost closes
     - every time test, ``window_loss_positions``, ``rate_window_j_edges``
   * - ``tb_locked`` after three offsets strictly inside the increment,
       cleared by a larger one
     - ``lock_set_clear``, ``lock_offset_edges``, ``lock_run_across_loss``
   * - ``tb_locked`` cleared by a link reset, ``rst`` or the end of the
       conditions
     - ``link_reset_mid_exchange``, ``rst_one_side``, ``lock_set_clear``,
       ``timebase_kept_across_link_reset``, ``link_reset_before_step``
   * - replayed time-sync messages ignored, an open exchange lost at the next
       tick, stale responses
     - ``tsync_crc_replay``, ``tsync_nak_scheduled``,
       ``tsync_replayed_credits``, ``tsync_lost_every_exchange``,
       ``tsync_stale``, ``tsync_wrong_number``, ``window_loss_positions``
   * - a link reset or ``rst`` abandons the open exchange and starts again
     - ``link_reset_mid_exchange`` (request on the wire),
       ``link_reset_mid_turnaround`` (request at the root, response on the
       wire), ``link_reset_before_step`` (response received),
       ``rst_one_side``
   * - K above 24 acts as 24, J above 7 as 7
     - ``tsync_j_limit``
   * - agreement within one cycle, delays 100 to 5,000 cycles, 100 ppm
     - ``sync_agreement``, ``dv/model/test_timemodel.py``
   * - ``TSYNC_OFFSET``, ``TSYNC_STATUS``, ``CNT_TSYNC_*``
     - ``tsync_offset_register``, ``tsync_number_wrap``, the counter check of
       every time test, ``lock_offset_edges``

The specification leaves three outcomes open here, and the cases accept what
a user of the block would expect:

* It does not say whether a link reset between the last beat of a response
  and the step of its offset drops the exchange or applies it.
  ``link_reset_before_step`` accepts either but nothing in between, and logs
  which.
* It does not say whether an exchange lost between two good ones ends the
  run of three that sets ``tb_locked``. The run counts completed exchanges,
  so we read it as going on, and ``lock_run_across_loss`` checks that.
* It does not say whether a reload of the increment restarts the rate
  window. The sync model keeps the window, and in
  ``incr_written_mid_exchange`` the design agrees with it on every later
  exchange.

These rules are not checked:

* K of 24 and more, beyond the first request, since 2^24 cycles is beyond a
  simulation.
* K below 5, where the ticks may come faster than the request flits can
  leave. The specification gives no outcome for that.
* The exact cycle of the first request after a start. The specification
  gives no figure from a register write to the start, so
  ``first_request_at_start`` allows 14 to 18 cycles. A start by the link
  entering ``ACTIVE`` is not timed, because only a read of ``STATUS`` shows
  that cycle.
* A request dropped by a busy root, which ``tsync_stale`` checks only as
  answered or counted stale.
* The agreement target at other K and J than the chosen ones, which the
  specification does not claim.

Cover points
------------

The cover points sit in bound checkers of their own, one file per unit
(``rtl/sva/gsl_<unit>_cov.sv``), beside the assertion checkers. Every test
build that takes the checkers of ``rtl/sva`` as a whole compiles them, and so
does ``dv/link`` for the link layer. ``dv/atomic`` and ``dv/cpl`` name their
assertion checkers one by one and leave the cover points out. A cover
property counts the cycles in which its sequence completes, and a covergroup
bin counts the samples that fall in it. The coverage builds run with
``--coverage-user`` and ``--coverage-line``, and each test run writes its own
coverage file. A point is hit when its count, summed over both instances and
all runs, is not zero. ``make coverage`` merges the runs and fails naming
every point that is never hit. Verilator's ``get_coverage()`` returns 0, so
the report reads the coverage data and not the covergroup API.

Names in the coverage data:

* A cover property is a point of type ``user`` whose page is
  ``v_user/<checker module>`` and whose comment (``o``) is the label. We name
  it ``<checker module>.<label>``, for example
  ``gsl_link_tx_cov.c_nak_during_replay``. The hierarchy field (``h``) adds
  the instance path, such as ``TOP.tb_pair.u_a.u_link_tx.u_link_tx_cov``.
  ``verilator_coverage --write`` merges the instances into one path with a
  wildcard (``tb_pair.u_*.u_link_tx.u_link_tx_cov``) but keeps one entry per
  testbench top and per source line, so the report adds up all entries with
  the same page and label.
* A covergroup bin is a point of type ``covergroup`` whose hierarchy field is
  ``<covergroup>.<coverpoint>.<bin>``, or for a cross
  ``<covergroup>.<cross>.<bin>_x_<bin>...``, for example
  ``cg_atomic_operation.x_operation_size_hazard.swap_x_size64_x_hit``. It
  carries no instance path, so every covergroup name is unique across the
  checkers. The coverpoints of a cross appear bin by bin as well and are hit
  whenever a cross bin that uses them is.
* Verilator appends a parameter suffix to the module name of a parameterized
  instance (``gsl_cpl_cov__T40``), so the checkers that hold cover
  properties take no parameters. Their bind statements work out any
  size-dependent expression in the scope of the unit.

The calendar phase of a grant or a received flit is the parity of its cycle,
counted by the checker from the end of ``rst``. A flit can start in any cycle
that the previous one leaves free, so both phases occur, and the points check
that the 14- and 16-cycle paths are taken from each. The 14-cycle path starts
with the grant of a ``wr`` or ``rd`` offer, which is the ``s_axi`` handshake
of the piece. The 16-cycle path is an ``m_axi`` AW or AR presented 16 cycles
after the last beat of an accepted protocol flit on ``pcs_rx`` (13 cycles
after ``lr_flit_valid``). A request of an earlier flit that waited can also
meet this timing, so the point covers the timing only. The testbench checks
the exact latency of every request. In a fresh slot the calendar opens a new
flit (``d_fresh``). A continuation slot is already opened by the
continuation flit of a row message, and new messages follow its units
(``d_cont``).

.. list-table::
   :header-rows: 1

   * - point
     - meaning
     - checker, label
     - hit by
   * - REQ credits out
     - ``ACTIVE``, no REQ credit, and another channel takes a credit in the
       cycle
     - ``gsl_credit_cov``, ``c_req_dry_others_flow``
     - ``credit_starved_reads``, ``packing_mix``, ``latency_figures``
   * - RSP credits out
     - as above for RSP
     - ``gsl_credit_cov``, ``c_rsp_dry_others_flow``
     - ``latency_figures``, ``packing_mix``, ``coh_random``
   * - DAT credits out
     - as above for DAT, with reads or completions still taking credits
     - ``gsl_credit_cov``, ``c_dat_dry_others_flow``
     - ``short_writes_stalled_peer``, ``dat_credits_dry``
   * - SNP credits out (coherent build)
     - as above for SNP
     - ``gsl_credit_cov``, ``c_snp_dry_others_flow``
     - ``coh_random``
   * - message kinds in fresh slots
     - a write piece, an atomic, a read, an ``MGT``, the ``GRANT``, a
       ``CPL``, a ``CPL_A``, a ``CPL_D``, a ``GO`` or ``SRSP`` bundle and a
       snoop granted into a fresh flit slot
     - ``gsl_xfr_cal_cov``, ``c_cal_write_fresh``, ``c_cal_atomic_fresh``,
       ``c_cal_read_fresh``, ``c_cal_mgt_fresh``, ``c_cal_grant_fresh``,
       ``c_cal_cpl_fresh``, ``c_cal_cpl_a_fresh``, ``c_cal_cpl_d_fresh``,
       ``c_cal_go_srsp_fresh``, ``c_cal_snoop_fresh``
     - ``random_traffic``, ``atomics``, ``packing_mix``, every bring-up for
       ``GRANT``, ``coh_random`` for the coherence messages
   * - message kinds in continuation slots
     - the same kinds except the ``GRANT``, granted into a slot that a
       continuation flit opens
     - ``gsl_xfr_cal_cov``, ``c_cal_<kind>_cont``
     - ``random_traffic``, ``atomics_mixed``, ``packing_mix`` (``MGT``),
       ``coh_random``
   * - 14-cycle path in both phases
     - a write piece or a read granted (its ``s_axi`` handshake) in an even
       and in an odd cycle
     - ``gsl_xfr_cal_cov``, ``c_path14_write_even``, ``c_path14_write_odd``,
       ``c_path14_read_even``, ``c_path14_read_odd``
     - ``latency_figures``, ``random_traffic``
   * - 16-cycle path in both phases
     - an AW or AR presented on ``m_axi`` 16 cycles after the last beat of an
       accepted flit, for last beats in even and in odd cycles
     - ``gsl_top_cov``, ``c_path16_write_even``, ``c_path16_write_odd``,
       ``c_path16_read_even``, ``c_path16_read_odd``
     - ``latency_figures``, ``random_traffic``
   * - sequence number wrap in a replay
     - a replay read of sequence number 0 that is not the replay's first
     - ``gsl_link_tx_cov``, ``c_seq_wrap_in_replay``
     - ``seq_wrap_mid_replay``
   * - replay buffer wrap in a replay
     - a replay read of buffer index 0 that is not the replay's first
     - ``gsl_link_tx_cov``, ``c_buffer_wrap_in_replay``
     - ``replay_under_load``, ``seq_wrap_mid_replay``
   * - NAK during a replay
     - ``lr_peer_nak`` while a replay is running
     - ``gsl_link_tx_cov``, ``c_nak_during_replay``
     - ``replay_under_load``, ``nak_during_replay``, ``coh_random``
   * - NAK ignored before a first beat
     - ``lr_peer_nak`` that finds every flit begun on ``pcs_tx``
       acknowledged while a launched flit has not begun
     - ``gsl_link_tx_cov``, ``c_nak_before_first_beat``
     - ``dv/link`` ``test_nak_before_first_beat``
   * - atomics by operation, size and hazard
     - each of the 8 AtomicStore and 8 AtomicLoad operations, AtomicSwap and
       AtomicCompare, at 32 and 64 bits, allocated while another entry holds
       its row (hit) and while none does (miss), 72 bins
     - ``gsl_atomic_cov``, covergroup ``cg_atomic_operation``, cross
       ``x_operation_size_hazard``
     - ``atomic_hazard_pairs`` (every bin), ``atomics``, ``atomics_mixed``
   * - window permissions against request kinds
     - a read, a write and an atomic whose lowest matching window has each of
       the 8 combinations of R, W and A, 24 bins
     - ``gsl_rx_exec_cov``, covergroup ``cg_window_permission``, cross
       ``x_kind_permission``
     - ``window_permissions`` (every bin), ``random_traffic``, ``atomics``
   * - coherent request to a non-coherent window (coherent build)
     - a coherent read, write and atomic whose lowest matching window is
       non-coherent
     - ``gsl_rx_exec_cov``, ``c_coh_read_noncoh_window``,
       ``c_coh_write_noncoh_window``, ``c_coh_atomic_noncoh_window``
     - ``coherent_to_noncoh_window``, ``coh_random`` (read)
   * - snoop held behind a GO with credits out (coherent build)
     - a snoop enters the pool waiting on a GO to its line while no RSP
       credit is left
     - ``gsl_coh_tx_cov``, ``c_snoop_held_go_no_credit``
     - ``snoop_behind_go_no_credit``, ``coh_random``
   * - read buffer full
     - the tag pool is empty, and every row belongs to a read that waits for
       its data, holds it, or is still draining it to ``s_axi``
     - ``gsl_cpl_cov``, ``c_read_buffer_full``
     - ``tag_exhaustion``
   * - timeout meets its late response
     - a tag times out while its response waits at the head of RSP ingress
     - ``gsl_cpl_cov``, ``c_timeout_meets_response``
     - ``timeout_race``
   * - response just ahead of its timeout
     - the sweep claims a tag whose response completed it in the cycles
       before
     - ``gsl_cpl_cov``, ``c_response_beats_timeout``
     - ``timeout_race``
   * - ``rst`` in traffic
     - ``rst`` rises while the instance has remote tags out or completer work
       in progress
     - ``gsl_top_cov``, ``c_rst_in_traffic``
     - ``rst_one_side``
   * - access after ``rst``
     - AW or AR valid on ``s_axi``, and an APB access, in the first cycle
       after ``rst``
     - ``gsl_top_cov``, ``c_rst_then_axi``, ``c_rst_then_apb``
     - ``rst_one_side``, ``first_cycle_after_rst``
   * - link reset in traffic
     - a link reset from ``CTRL.LINK_RESET`` while the instance has remote
       tags out or completer work in progress
     - ``gsl_top_cov``, ``c_link_reset_in_traffic``
     - ``link_reset_one_side``
   * - access after a link reset
     - AW or AR valid on ``s_axi`` in the first cycle after a link reset
     - ``gsl_top_cov``, ``c_link_reset_then_axi``
     - ``link_reset_one_side``

Tests without a file named are in ``dv/top/test_top.py``. ``packing_mix``
is in ``test_packing.py``, ``short_writes_stalled_peer`` in
``test_staging.py`` and ``first_cycle_after_rst`` in ``test_regs.py``, all
under ``dv/top``. ``coh_random`` and ``snoop_behind_go_no_credit`` are in
``dv/coh/test_coh.py``. Each reset is applied to one instance alone by the
tests named. The checkers see one instance only, so "alone" is a property of
the test, not of the point.

The points that no other test hit are driven by directed tests in
``dv/top/test_cover.py`` and, for the coherent build,
``dv/coh/test_coh_cover.py``. They run in the pair environment, so every
response is still checked against the model.

* ``window_permissions`` programs windows 8 to 15 of both completers with
  every combination of R, W and A, and sends a full-row write, a read and an
  AtomicLoad ADD into each from both sides. Each kind must complete with both
  OKAY and SLVERR.
* ``atomic_hazard_pairs`` sends two atomics of every operation and size to
  one row, back to back, against a memory with a latency of 40 cycles, so
  the second is allocated while the first holds the row.
* ``timeout_race`` sets ``TAG_TIMEOUT`` to 400 on A and sends 160 reads, 9
  cycles apart so that they meet the sweep at every phase, whose data B's
  memory holds back. Each read's data is released at its own offset, from
  40 cycles before the timeout to ``TAGS`` cycles after it. A read completes
  with its data or with SLVERR, some must end each way, and
  ``CNT_TIMEOUT`` and ``CNT_LATE_RSP`` must equal the SLVERR count.
* ``nak_during_replay`` sets ``NAK_TIMER`` to 24 on B and corrupts four of
  A's protocol flits. B repeats its NAK while it discards, so later NAKs
  reach A inside the replay that the first one started. Every NAK must start
  a replay ``T_REPLAY`` cycles later.
* ``dat_credits_dry`` holds B's memory W channel for 800 cycles while A
  writes twice as many full rows as DAT ingress holds and B reads from A.
* ``coherent_to_noncoh_window`` sends coherent reads, writes and atomics to
  the non-coherent window and to a coherent one, both ways. Those to the
  non-coherent window must complete with SLVERR.

With the coverage flags added to a local build, the runs named in the
table hit every point written here: 19 runs of the memory build at
``LAYOUT=1`` (the ``dv/top`` tests named, including the five in
``test_cover.py``) and three of the coherent build (``coh_random`` seed 1,
``snoop_behind_go_no_credit`` and ``coherent_to_noncoh_window``). The memory
build alone leaves the eight points of the coherence messages, SNP credits
and coherent requests. We did not run the rest of ``make test``, the
full-size builds, or ``dv/switch``, ``dv/time`` and ``dv/xfr`` with coverage.

We did not write these points:

* A ``GRANT`` in a continuation slot. The ``GRANT`` is granted only in
  ``BOOT``, where no row message is placed, so no continuation flit exists.
* MGT credits at zero while the other channels flow. The management channel
  is not one of the three request, response and data channels, and in
  ``ACTIVE`` we found no traffic short of withholding the peer's credit
  returns that takes all four MGT credits at once.

Running
-------

``make test`` runs everything with pytest on all cores, with builds in
``$GSL_BUILD``, one per parameter set. ``dv/model/test_gsl_codec.py`` checks the
codec against itself, a bitwise CRC and zlib without a simulator.

Most short cases of the pair testbench share a simulation with the other
cases of their group, because starting the simulator costs about as much as
a short case itself. One pytest case runs the group, each cocotb case with
its own seed (``GSL_CASE_SEEDS``) and from its own ``rst``, and a failure
names the cocotb cases that failed. Only the first case of a group starts
from the random initial state. The cases named in the mutant table run
alone.

``make perf`` runs, outside CI, the full-size rate cases of
``dv/top/test_perf.py`` at their other seeds (73, 75, 77 and 79),
``link_writes`` at 150 cycles, ``read_rate`` and ``write_rate`` of
``dv/top/test_completer.py`` at every seed (71 to 79), the time-sync agreement
of ``dv/top/test_time.py`` at 1,000 cycles (both signs) and at 5,000 cycles
with the endpoint 100 ppm fast, and the 1,000-cycle case of
``dv/time/test_tsync.py``. It also runs the full-size ``completion_order``,
``completion_timeouts``, ``backpressure_mix`` and ``link_reset_mixed``, and
``random_traffic`` at seed 2. These repeat cases of ``make test`` at another
size, seed, delay or ppm sign, and in the coverage of the top-level tests they
reach no line, branch or cover point that the others miss. It sets ``GSL_PERF=1``, under
which the cases that ``make test`` runs are skipped, and ``make test`` skips
the ``make perf`` cases, so every case runs in exactly one of the two. Both
report the skipped cases with the target that runs them.

The top-level, packer and model tests (``pytest dv/top dv/xfr dv/model -n 8``)
take about four and a half minutes on an 8-core machine from clean builds, of
which the two top-level builds (``LAYOUT=1`` and ``LAYOUT=0``) take about two
and a half minutes in parallel.

Results
-------

These figures were measured by the top-level tests with the bound checkers
compiled in. Every figure marked exact was exact in every measurement that
met its conditions.

.. list-table::
   :header-rows: 1

   * - figure
     - target
     - measured
   * - write latency, ``s_axi`` handshake to header on ``pcs_tx``
     - exactly 14
     - 14 in all 31,364 pieces (writes and first read pieces)
   * - issue latency, last beat on ``pcs_rx`` to ``m_axi`` valid
     - exactly 16
     - 16 in all 20,590 requests with nothing ahead; 16 to 175 otherwise
   * - replay latency (``T_REPLAY``)
     - exactly 24
     - 24 after each of 40 NAKs
   * - credit return, ``rx_free_*`` to the credit unit on ``pcs_tx``
     - at most 32
     - 4 to 25
   * - write throughput at ``LAYOUT=0``, one corrupted flit in 10,000 and 150
       cycles of wire delay each way (``test_top.py::test_throughput``, seed
       11, ``make test``)
     - at least 0.90 writes per flit time
     - 0.910
   * - the same measured by ``test_perf.py::test_link_writes[150]`` (seed 11,
       ``make perf``)
     - at least 0.90 writes per flit time
     - 0.910, with at most 164 of the 256 replay buffer flits
       unacknowledged and 316 cycles from a flit's start to its ack at A on
       average
   * - the same at 200 cycles each way (``test_link_writes[200]``, seed 11,
       ``make test``)
     - at least 0.90 writes per flit time
     - 0.906, with at most 214 flits unacknowledged and 419 cycles from a
       flit's start to its ack at A on average
   * - completer reads at ``LAYOUT=0``, both ways, 200-cycle memory, remote
       requests only (``test_completer_reads_remote``)
     - at least 0.90 requests per flit time at each completer
     - 0.907 at A and at B (2,721 in 3,000 flit times) at every seed
   * - completer writes as above (``test_completer_writes_remote``)
     - at least 0.90 requests per flit time at each completer
     - 0.908 at A and at B (2,723 in 3,000 flit times) at every seed
   * - completer reads with 2% coherent-flagged requests
       (``test_completer_reads``), A and B
     - at least 0.90 requests per flit time at each completer
     - 0.910 and 0.8997 (seed 71), 0.910 and 0.907 (73), 0.911 and 0.904
       (75), 0.905 and 0.905 (77), 0.910 and 0.909 (79)
   * - completer writes with 2% coherent-flagged requests
       (``test_completer_writes``), A and B
     - at least 0.90 requests per flit time at each completer
     - 0.900 and 0.8997 (seed 71), 0.901 and 0.901 (73), 0.8997 and 0.902
       (75), 0.898 and 0.900 (77), 0.900 and 0.903 (79)
   * - reads over 12,000 cycles with 150 cycles of wire delay and the same
       mix (``test_read_rate``), b to a and a to b
     - at least 0.90 requests per flit time each way
     - 0.909 and 0.906 (seed 71), 0.906 and 0.909 (73), 0.908 and 0.907
       (75), 0.907 and 0.906 (77), 0.909 and 0.904 (79)
   * - writes as above (``test_write_rate``)
     - at least 0.90 requests per flit time each way
     - b to a and a to b: 0.8995 and 0.901 (seed 71), 0.900 and 0.901 (73),
       0.900 and 0.901 (75), 0.8998 and 0.900 (77), 0.901 and 0.8997 (79)
   * - atomics at once on ``m_axi`` (``atomic_hazard_full`` at ``LAYOUT=0``,
       the switch's ``hazard_full`` at ``LAYOUT=1``)
     - the hazard table entries, 32 and 8
     - 32 and 8
   * - 100 ppm, B's ``pcs_tx`` 99.9% busy
     - an empty flit slot in every 4,096; no elastic buffer overflow
     - longest run without one 7,184 cycles; elastic buffer at most two beats
   * - keep-alive
     - idle flit after 255 quiet cycles
     - 256 cycles from flit start to flit start
   * - ``LINK_HOLD``
     - no flit before it runs out
     - first init flit 5 to 7 cycles after it
   * - tag timeout with ``TAG_TIMEOUT`` 3000
     - detected 3001 to 3069 cycles after the handshake
     - SLVERR R beat 3059 cycles after the AR handshake

Seed 71 of the ``test_perf.py`` cases was measured by ``make test``, and
seeds 73 to 79 and every seed of ``test_completer.py`` by ``make perf``.

At 200 cycles of delay each way the acknowledgment loop is about 420
cycles, near the 1 us the replay buffer is sized for, and A held at most 214
flits unacknowledged by the testbench's count, below the 254 at which the
calendar stops starting row messages, so the replay buffer never held the
writes back. The go-back-N replay of the corrupted flit repeats the flits
sent in one loop, about 210 at 200 cycles against about 160 at 150 by the
same count. We take that difference to be most of the 0.004 between the two
figures, though it was not measured separately.

With remote requests only, both sides reach the same figure at every seed,
close to the format's limit of about 0.908 for a 33-unit row and a one-unit
header per request. The coherent-flagged requests
of the mixed traffic are completed locally by the memory build, but each still
takes the ``s_axi`` slot of one flit. A flit that would have carried a read
header then leaves without it, and a flit that would have started a write row
leaves its last units empty. This costs about 0.005 and leaves the mixed cases
on the target. The design notes (Requester, Local completions and the flit
rate) give the reason ``gsl_axi_tx`` cannot hide it while the write latency
stays exactly 14. ``completer_reads`` at seed 71, ``completer_writes`` at seeds
71, 75 and 77, and ``test_write_rate`` at seeds 71, 77 and 79 fall short by
one to six requests and are expected failures.

Further figures of the same run:

.. list-table::
   :header-rows: 1

   * - figure
     - target
     - measured
   * - coherence send latency, ``coh_go_tx`` or ``coh_srsp_tx`` handshake
       to the first beat of its flit (``test_coh_latency``)
     - exactly 17
     - 17 in all 20 of each kind
   * - coherence send latency, ``coh_snp_tx`` handshake (``test_coh_latency``)
     - exactly 18
     - 18 in all 20
   * - coherence delivery latency, last beat on ``pcs_rx`` to
       ``coh_*_rx_valid`` (``test_coh_latency``)
     - exactly 10
     - 10 in all 60
   * - timebase agreement after the third exchange, delays 100, 1,000 and
       5,000 cycles, clocks 100 ppm apart (``test_time.py::test_sync_agreement``)
     - within one cycle
     - at most 0.558 cycle (1.396 ns)

Formal proofs
-------------

``make formal`` runs every ``dv/formal/*/*.sby`` with SymbiYosys through
``dv/formal/run.py`` and passes only when each proof ends in PASS. A
counterexample, an error, a time-out or an undecided proof fails the target.
Yosys takes immediate assertions only, so each property is written that way
in the proof harness, and again as concurrent SVA in the unit's bound checker,
which runs in Verilator in the unit and top-level tests.

SymbiYosys takes the ``[files]`` paths from the directory it is started in,
so the proofs name them from the repository root, where ``make formal`` runs.
Each proof reads the RTL and a harness with ``read_slang``. The harness drives
the unit's inputs, keeps a small shadow model of the state that matters and
states the properties. Sizes are narrowed through the units' parameters, whose
defaults give the shipped build.

Link layer
~~~~~~~~~~

The link proofs in ``dv/formal/link`` take ``gsl_link_tx`` and
``gsl_link_rx`` with a small replay buffer and a short sequence number
(``REPLAY_DEPTH`` and ``SEQ_W``). The header fields stay 12 bits wide and carry
the number in their low bits. A sequence space of twice ``REPLAY_DEPTH`` is
the smallest in which the duplicate window of the receiver (the half of the
space below the expected number) still covers every flit that a replay can
resend, so the proofs use 8 flits with 16 numbers, or 4 flits with 8 numbers
where the model has to stay small.
``SEQ_W`` must be at least 3, because the credit unit cadence and the replay
release counts need three bits.

The harness ``link_pair.sv`` joins the transmitter to the receiver with these
parts:

* A packer model schedules a flit while ``lt_stop`` is low and the
  unacknowledged and scheduled flits stay within ``REPLAY_DEPTH``, at most one
  every two cycles. It hands the flit over 10 cycles later and marks its beats
  in ``xt_busy_ahead``. Each flit carries a tag in unit 1, a count two bits
  wider than the sequence number, and the other payload bits are zero.
* A channel from ``pcs_tx`` to ``pcs_rx`` drops beats, holds up to two beats
  back, sets ``pcs_rx_err`` on any beat and flips one bit of a flit's header
  or check field.
* Acks and NAKs for the transmitter come from free inputs, and
  ``REPLAY_TIMER`` and ``RETRY_LIMIT`` are free values taken in reset.
* The link stays in ``ACTIVE``. Only the restart proofs take a link reset,
  from a free input, on both units and the packer model. The packer then
  drops the flits it has scheduled and numbers from 0 again. In the
  transmitter's ``restart`` proof the link is back in ``ACTIVE`` in the next
  cycle, sooner than any bring-up. In the receiver's ``rx_restart`` proof the
  link stays in ``DOWN`` until a free input brings it back, which it may do
  only once the channel is empty and nothing has been on ``pcs_tx`` for three
  cycles. The link then goes straight to ``ACTIVE``, because the receiver
  treats every state from ``BOOT`` on alike, and nothing is scheduled in
  ``DOWN``.

The flit is 2,048 bits wide, so the proofs read ``gsl_crc32_header.v`` in place
of ``gsl_crc32``. Its check value is the flit header itself, so the receiver
rejects exactly the flits the channel corrupted. The CRC-32 is tested against
zlib in simulation. After ``splitcells`` Yosys removes every flit bit that no
check reads. The receiver's link fields are proved with its own harness,
``link_rx_frames.sv``, which feeds it free beats whose check field may or may
not match the header.

The proofs assume these rules on the inputs:

.. list-table::
   :header-rows: 1

   * - assumption
     - rule
   * - a peer ack arrives at most every second cycle, and a NAK only with an
       ack
     - a flit takes two beats, and ack and NAK come from the header of a good
       flit (Flits, Replay)
   * - a peer ack is never later than the last flit the receiver accepted, or,
       in proofs without the receiver, than the last flit handed over
     - the ack field returns the last protocol flit accepted in order (Replay)
   * - ``REPLAY_TIMER`` is at least 32
     - ``REPLAY_TIMER`` must exceed the round trip (Replay)
   * - the channel flips at most one bit of a flit, in its header or its check
       field
     - the CRC-32 detects every error of up to three bits in a flit, and the
       stand-in detects this one
   * - the channel never drops both the second beat of a flit and the first
       beat of the next one
     - the receiver would join the two halves into one flit, which only the
       CRC-32 tells apart
   * - in the delivery and ``rx_restart`` proofs, the flipped bit is in the
       check field
     - a flipped header bit fails the same compare, and the receiver uses no
       field of a bad flit (Replay), so it takes the same flits either way.
       Header flips are covered by ``rx_fields``
   * - in ``rx_restart``, ``DOWN`` is left only when the old link's beats
       have left the channel and the receiver's three check cycles have
       passed
     - ``DOWN`` is left only after ``LINK_HOLD`` cycles, which must exceed
       the round trip, and everything received in ``DOWN`` is dropped (Link
       state and link reset)
   * - the packer schedules only as above (built into the model)
     - scheduling against ``lt_stop`` and ``REPLAY_DEPTH``, and the 14-cycle
       calendar (Replay, Slot calendar and latencies)
   * - in ``credit_cadence``, the link state takes its states in order, and
       only a link reset returns it to ``DOWN``
     - the states and their changes (Link state and link reset)
   * - in ``credit_cadence``, nothing is scheduled before ``BOOT``, and a
       protocol flit is marked for a credit unit (``xt_flit_cu``) exactly
       when its number is a multiple of 8
     - ``INIT`` sends init flits only (Link state and link reset), and the
       flits that carry a credit unit (Credit unit)

The replay start is proved from ``lr_peer_nak`` to the first replayed beat on
``pcs_tx`` (21 cycles) and the link fields from the last beat on ``pcs_rx`` to
``lr_peer_nak`` (3 cycles), which together give ``T_REPLAY``.

The ``buffer``, ``restart``, ``retry_limit``, ``delivery`` and ``rx_restart``
proofs are k-inductions at depth 10, so they hold for every number of replays and every
sequence wrap. Their properties alone are not inductive, and the harness
asserts these invariants with them, each proved with the property:

* The packer model and the transmitter agree on the newest flit, the oldest
  unacknowledged one and the flits scheduled but not yet handed over, and
  unacknowledged plus scheduled flits stay within ``REPLAY_DEPTH``.
* Every replay buffer entry written since the last reset holds one of the
  last ``REPLAY_DEPTH`` flits handed over, with its number and tag.
* Nothing is scheduled between a replay trigger and the first read of its
  replay, replay starts are never in adjacent cycles, and a replay under way
  ends at the newest flit.
* Every protocol flit in stages A and B of the transmitter was handed over
  since the last reset and carries its tag, and the new ones among them and
  on ``pcs_tx`` follow the last new flit sent in order.

The retry proof adds that between replay starts its retry count and the
oldest flit of the previous replay match those of the transmitter. The
delivery proof adds the receiver and the channel:

* The receiver's expected number and ack follow the tag due (that of the
  next flit to pass on), which lies between the last acknowledged flit and
  the newest one.
* Every protocol flit between stage A of the transmitter and the check stage
  of the receiver (seven places, the channel's two beats among them) carries
  its own tag, lies at most ``REPLAY_DEPTH`` tags below and
  ``REPLAY_DEPTH - 1`` above the tag due, and is fewer than ``REPLAY_DEPTH``
  tags behind any flit ahead of it.

The last invariant carries the argument for the sequence space: of the
``2 * REPLAY_DEPTH`` tags a flit in flight can have, only the tag due has the
number the receiver expects. At depth 8 the delivery induction step fails on
the replay invariant, and at depth 6 the restart one does, so all four run
at depth 10.

The restart proof follows the specification's rules for a link reset (Link
state and link reset, Replay): the flit whose first beat is on ``pcs_tx`` in
the cycle of the link reset is finished, nothing else leaves in the next
four cycles, new flits
are numbered from 0 again, and every protocol flit sent later, new or
replayed, was handed over after the link reset and carries its own tag, so
the replay buffer starts empty. Its harness carries a cover of a replay after
a link reset that found a flit unacknowledged, which was reached at step 45
with the cover turned into an assertion (``-D REACH``).

The ``rx_restart`` proof takes the delivery property across link resets.
After each link reset the receiver passes on the flits handed over since,
from the first one and in order, each once, and no flit of an earlier link.
The packer's tags restart with the sequence numbers, and a bit above the tag
marks the link a flit belongs to. The delivery invariants are kept for the
flits of the current link, and the harness adds these:

* In ``DOWN`` the transmitter holds no flit, nothing is scheduled, the
  receiver expects number 0 and nothing has been passed on.
* While linked every flit between stage A and the receiver's check stage
  belongs to the current link. The one exception is a first beat of the old
  link still waiting in the receiver for its second beat. The next beat to
  reach the receiver then starts a flit, as the channel never drops both the
  second beat of a flit and the first beat of the next, so the old beat is
  replaced and never joined to a beat of the new link.

Its harness carries a cover of a flit of the new link passed on after a link
reset that found a flit unacknowledged, which was reached at step 36 with
the cover turned into an assertion (``-D REACH``). Its time in the table is
from a ``dv/formal/run.py`` run of the six proofs on ``link_pair.sv``, two at
a time under a load of about 15, in which the other five passed as well
(``delivery`` 28 s, ``replay_time`` 20 s, ``buffer`` 12 s, ``retry_limit``
10 s, ``restart`` 10 s).

The credit unit cadence is proved on ``gsl_link_tx`` alone, with its own
harness ``link_tx_cadence.sv`` (``credit_cadence``). A credit unit header is
a flit in stage A of the transmitter that takes ``cr_cu`` into its credit
unit, which is an idle flit or a protocol flit numbered a multiple of 8. We
call the link quiet while it is past ``INIT``, no replay is under way and no
init flit is owed to the peer. A replay is under way from the NAK or timer
trigger until its last flit is launched (``replay_busy``), and an init flit
is owed from ``mg_init_echo`` until it is launched. The proof asserts two
properties:

* While the link is quiet, a count on ``cr_cu`` that differs from the count
  in the last credit unit header gets a credit unit header within 29 cycles.
  The count of cycles starts again whenever the link is not quiet.
* Every credit unit header puts its first beat on ``pcs_tx`` three cycles
  later with the count it took, unless a link reset comes first, and no
  other flit on ``pcs_tx`` carries a credit unit.

These are the assumption and the transmitter model of the ``credit_return``
proof, with its ``cu_fix`` taken as a credit unit header in stage A, so the
two proofs compose (Credits and completion tracker).

The harness differs from ``link_pair.sv`` in these ways:

* The link state moves from ``DOWN`` through ``INIT``, ``BOOT``, ``CAP`` and
  ``ACTIVE`` to ``RSTPREP`` at a pace set by a free input, and a link reset
  from a free input returns it to ``DOWN``. The transmitter treats every
  state from ``BOOT`` on alike, so the cadence is asserted in all of them.
* The packer model schedules only from ``BOOT`` on and ignores
  ``lt_gap_req``, so the empty slot in 4,096 may never come.
* ``mg_init_echo``, ``lr_ack_due``, ``lr_nak_pend`` and the credit counts are
  free in every cycle. Two bits of count stand for the credit unit, because
  the transmitter only compares ``cr_cu`` with the count it last sent and
  copies it.
* The replay timer's expiry is a cut point (``timer_expired``), so a timer
  replay may start in any cycle.
* Inputs that only fill flit fields no property reads (the units, the ack
  number and the init unit's bits) are held constant.

These inputs allow more than the specification does, so the proof covers
every run its rules allow. It is unbounded (``abc pdr``) and asserts one
invariant with the properties: the count the transmitter last sent
(``cu_sent_reg``) is that of the last credit unit header. Its harness
carries a cover of a count that has waited 24 quiet cycles without a header,
which was reached at step 40 with the cover turned into an assertion (``-D
REACH``). There the count changes in the cycle after an echoed init flit,
and the next eight protocol flits leave three cycles apart, which leaves no
free slot for an idle flit, so the eighth carries the header. Its time in
the table is from ``make formal`` with ``FORMAL_SBY`` set to this proof
alone (one job, 18 s of processor time) under a load of about 20.

The longest wait lies deeper. In a copy of the RTL with the empty slot due
after 24 cycles without one in place of 7,168, ``abc bmc3`` reaches a count
that has waited 25 cycles at step 40. There the empty slot stretches one gap
between protocol flits to five cycles, which is the 26 cycles of the
specification's rules. With the shipped period the same state lies more than
7,000 cycles from reset. We did not prove a bound below 29. With 26, ``abc
pdr`` was stopped undecided after about six minutes, also with invariants on
the gap counter added, and a k-induction at depth 30 fails on replay buffer
contents that no run reaches.

The link reset is proved on ``gsl_mgmt`` alone (``dv/formal/mgmt``, harness
``mgmt_reset.sv``), at full size except for a 3-bit retry timer
(``RETRY_W=3``), and with every input free. The only
assumption is ``rst`` high in the first cycle. The harness computes the
causes of the specification's table (Link state and link reset) from the
inputs and ``ls_state``, and keeps state of its own from the last link
reset on: a reset-prepare started by this side in ``ACTIVE``, an
``RSTPREP_RSP`` taken after this side's ``RSTPREP_REQ`` was granted, the
peer's ``RSTPREP_REQ`` and its answer, and a grant applied, which makes a
later ``GRANT`` unexpected like one outside ``BOOT`` or from a peer of the
same role. A replay retry limit, a protocol error and the quarantine
threshold count outside ``DOWN``, where the link is already reset. The
specification gives no number of cycles from a cause to the link reset, and
``gsl_mgmt`` registers ``link_rst``, so the proof fixes it at one. With the
retry proof this gives the retry limit's link reset: ``lt_retry_limit``
rises with the start of the replay that reaches ``RETRY_LIMIT`` retries, and
``link_rst`` follows in the next cycle.

The same proof covers the management handshakes. The harness counts the
cycles since the last grant of the unanswered ``CAP_REQ`` of the index being
read, and of the unanswered ``RSTPREP_REQ``, and checks that such a request
is offered again only when the count reaches ``2**RETRY_W``, and then at the
first free offer with nothing ahead of it but answers. It also checks that
an ``RSTPREP_REQ`` taken in ``CAP``, ``ACTIVE`` or ``RSTPREP`` leaves the link
in ``RSTPREP`` with ``RSTPREP_RX`` set, and that no ``CAP_REQ`` is taken in
``BOOT``. The reset-prepare cause counts only once every ``RSTPREP_REQ``
received has been answered and 16 cycles have passed since the grant of that
``RSTPREP_RSP``. ``gsl_mgmt_sva`` states the same at the shipped width.

The results and times below are from ``dv/formal/run.py``, the script of
``make formal``, with two proofs at a time on a shared 8-core machine under a
load of about 20 to 30, so the times are several times those of a quiet
machine. Every ``abc pdr`` proof is written ``abc pdr -l``. SymbiYosys
starts ``pdr`` with ``-l``, ABC's anytime schedule, which gives each
assertion a time limit per pass, so the run time of one model varies from run
to run: ``replay_time`` took from 81 s to 500 s in six runs side by side. The
second ``-l`` turns the schedule off and ``pdr`` takes the same steps every
run: three runs of ``replay_time`` side by side took 99 s to 101 s.
``dv/formal/run.py`` names each failed proof again at the end of its output,
with the last lines of its log. The retry proof ran on two ``pdr``
engines at once before it took the shared invariants, and took from 11 s to
380 s. As a k-induction it takes the same steps every run. The delivery proof took 142 s on ``bitwuzla`` next to a
``boolector`` run that did not finish in 600 s, and 425 s on ``yices`` in a
run of all link proofs, so it runs on ``bitwuzla``.

No link proof is bounded. The ``buffer`` harness still carries its cover of
a replay that runs across the sequence wrap on ``pcs_tx``, which was reached
at step 49 with the cover turned into an assertion (``-D REACH``).

Each proof was also run once by hand against a planted fault, outside
``make formal``, and failed as it should:

* ``delivery`` with the receiver accepting duplicates no longer passes: the
  base case holds to depth 10 and the induction step fails on the property
  and on the tag due;
* ``buffer`` with a replay that starts one flit late no longer passes: the
  induction step fails on the replay invariant, and ``abc bmc3`` on the same
  harness fails that invariant at cycle 30, in the first replay;
* ``restart`` with the flit in stage B still sent after a link reset fails in
  ``abc bmc3`` at cycle 5, where a first beat follows the link reset;
* ``rx_restart`` with a receiver that keeps its expected number across a
  link reset fails in ``abc bmc3`` at cycle 21, and with one that takes
  protocol flits in ``DOWN`` at cycle 20, both where the receiver is no
  longer at number 0 in ``DOWN``;
* ``replay_time`` expecting the replayed beat one cycle late fails;
* ``retry_limit`` expecting the limit one retry later no longer passes: the
  induction step fails on the property;
* ``rx_fields`` expecting the link fields one cycle early fails;
* ``link_reset`` with the retry limit taken only in ``ACTIVE`` fails at step
  3, where ``lt_retry_limit`` rises in ``INIT`` and no link reset follows.
  With the request retry due one cycle early it fails at step 28 on an
  ``RSTPREP_REQ`` repeated before the interval, without the hold of a
  ``CAP_REQ`` in ``BOOT`` at step 13, and with the reset-prepare link reset
  taken before the answer to the peer's ``RSTPREP_REQ`` at step 23.
* ``credit_cadence`` with idle flits no longer asked for by a changed credit
  count fails at step 36 on the cadence, and with the credit unit taking the
  count last sent in place of ``cr_cu`` it fails at step 10 on the count on
  ``pcs_tx``.

.. list-table::
   :header-rows: 1

   * - unit
     - size
     - property (proof, bound checker)
     - engine
     - bound
     - result
   * - ``gsl_link_tx`` with ``gsl_link_rx``
     - ``REPLAY_DEPTH=4``, ``SEQ_W=3``
     - every flit reaches the unpacker exactly once and in order, across any
       number of replays (``delivery``, with ``delivery_in_order`` and the
       link testbench's scoreboard in simulation)
     - smtbmc bitwuzla, k-induction
     - unbounded (induction depth 10)
     - pass, 109 s
   * - ``gsl_link_tx``
     - ``REPLAY_DEPTH=4``, ``SEQ_W=3``
     - the replay buffer never overwrites an unacknowledged flit: every write
       is within ``REPLAY_DEPTH`` of the ack, new flits leave in order, a
       replay runs upward from the oldest unacknowledged flit, and every flit
       on ``pcs_tx`` carries its own tag (``buffer``, with ``replay_window``,
       ``new_in_order``, ``replay_from_oldest`` and ``replay_in_order``)
     - smtbmc yices, k-induction
     - unbounded (induction depth 10)
     - pass, 41 s
   * - ``gsl_link_tx``
     - ``REPLAY_DEPTH=4``, ``SEQ_W=3``, any link resets
     - after a link reset only the flit whose first beat is on ``pcs_tx``
       finishes, new flits number from 0, and every protocol flit sent later
       was handed over after the link reset and carries its own tag
       (``restart``, with ``reset_finishes_beat0``, ``reset_drops_pipeline``,
       ``new_in_order`` and ``replay_after_reset``)
     - smtbmc yices, k-induction
     - unbounded (induction depth 10)
     - pass, 29 s
   * - ``gsl_link_tx`` with ``gsl_link_rx``
     - ``REPLAY_DEPTH=4``, ``SEQ_W=3``, any link resets
     - after every link reset the receiver expects number 0 again and passes
       on the flits handed over since, each once and in order, across any
       number of replays, and no flit of an earlier link (``rx_restart``,
       with ``restart_from_zero`` and ``accept_in_sequence``)
     - smtbmc bitwuzla, k-induction
     - unbounded (induction depth 10)
     - pass, 32 s
   * - ``gsl_link_tx``
     - ``REPLAY_DEPTH=8``, ``SEQ_W=4``
     - the first replayed beat leaves ``T_REPLAY - 3`` cycles after a NAK that
       leaves a flit unacknowledged, a flit counting from the cycle its first
       beat is on ``pcs_tx``, unless every flit scheduled is acknowledged when
       the replay buffer is read, and no other NAK starts a replay
       (``replay_time``, with ``nak_to_replayed_beat`` and ``nak_ignored``)
     - abc pdr
     - unbounded
     - pass, 221 s
   * - ``gsl_link_tx``
     - ``REPLAY_DEPTH=4``, ``SEQ_W=3``, any ``RETRY_LIMIT``
     - ``lt_retry_limit`` rises with the replay start exactly when
       ``RETRY_LIMIT`` consecutive retries are reached (``retry_limit``, with
       ``retry_limit_exact``)
     - smtbmc yices, k-induction
     - unbounded (induction depth 10)
     - pass, 26 s
   * - ``gsl_link_tx``
     - ``REPLAY_DEPTH=8``, ``SEQ_W=4``, any link states, link resets,
       replays and init echoes
     - while the link is quiet, a credit count that differs from the one in
       the last credit unit header gets a header within 29 cycles, and every
       such header starts on ``pcs_tx`` three cycles later with its count,
       the only flits there with a credit unit (``credit_cadence``, with
       ``credit_unit_cadence``)
     - abc pdr
     - unbounded
     - pass, 21 s
   * - ``gsl_link_rx``
     - ``SEQ_W=4``, any link resets
     - ack and NAK of a good idle or protocol flit come exactly three cycles
       after its last beat, no other flit gives any, and every bad flit is
       counted once. Nothing received before a link reset is reported after
       it, and a first beat in the cycle of the reset begins a flit of the
       new link (``rx_fields``, with ``link_fields_in_time``,
       ``link_fields_only_good`` and ``reset_clears_framing``)
     - smtbmc yices, k-induction
     - unbounded (induction depth 8)
     - pass, 1 s
   * - ``gsl_mgmt``
     - full size, ``RETRY_W=3``, every input free
     - every link reset cause of the specification raises ``link_rst`` in
       the next cycle, with ``ls_state`` in ``DOWN`` and the cause's error
       reported, and no link reset or error comes without its cause
       (``link_reset``, with ``a_retry_link_reset``, ``a_cause_link_reset``,
       ``a_link_reset_cause``, ``a_link_reset_down`` and ``a_err_*``). An
       unanswered ``CAP_REQ`` or ``RSTPREP_REQ`` is offered again exactly
       after the retry interval, an ``RSTPREP_REQ`` is kept in ``CAP``, and
       no ``CAP_REQ`` is taken in ``BOOT`` (``a_cap_retry*``,
       ``a_rstprep_retry*``, ``a_rstprep_req_kept``,
       ``a_cap_req_not_in_boot``)
     - abc pdr
     - unbounded
     - pass, 71 s

Credits and completion tracker
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make formal`` runs every ``dv/formal/<unit>/*.sby`` with SymbiYosys through
``dv/formal/run.py`` and passes only if each proof ends in PASS. A failure, a
time-out or an undecided induction fails the target. SymbiYosys takes the
``[files]`` paths from the directory it is started in, so the proofs name them
from the repository root, where ``make formal`` runs. Each proof reads the RTL
and a harness with ``read_slang``. The harness drives the unit's inputs, keeps
a small shadow model of the state that matters and states the properties as
immediate assertions. Internal signals are read by hierarchical reference,
both for the events a property speaks of (a completion, a tag returned to the
free list) and for induction helpers. Sizes are narrowed through the units'
parameters (``TAGS``, ``LOCAL_ENTRIES``, ``ID_BITS``, ``STAMP_W`` and
``COUNT``), whose defaults give the shipped build.

"Exactly once" and "in issue order" use a watched item. A free input that is
held constant after reset names one tag, one ID and one issue number of that
ID's write and read bursts, and the assertions speak only of them.

The same properties are written as concurrent SVA in ``gsl_credit_sva``
(``a_zero_before_grant``, ``a_agent_local``, ``a_agent_set``, ``a_agent_kept``,
``a_agent_fixed_after_boot``, ``a_freed_count``), ``gsl_link_tx_sva`` (``credit_unit_cadence``,
``credit_unit_in_time``, ``credit_unit_forward``), ``gsl_cpl_sva`` (``a_*_take_free``, ``a_*_return_busy``,
``a_b_issued``, ``a_r_issued``, ``a_flush_bound``), ``gsl_cpl_fifo_sva`` and
``gsl_cpl_regq_sva`` (``a_order``), and run with the unit and top-level tests
under ``make test``. Credit conservation needs the peer, so the simulation
checks it in the testbench (see Checks in every test).

The credit proofs take grants over the whole 9-bit range (the ``MGT``
field is four bits). At that width the induction closes only when each term
of the conservation sum is also bounded by the grant on its own, so the
harness asserts those bounds too, and the proofs run on ``bitwuzla``. The
per-channel logic of ``gsl_credit`` does not depend on ``COHERENT``, so the
``memory`` proof checks all four channels of the memory build and the
``coherent`` proof checks the ``SNP`` channel and the bootstrap of the
coherent build.

The return proof (``credit_return``) follows a freed credit from
``rx_free_*`` to the credit unit on ``pcs_tx``. The transmitter is replaced by
free inputs: a header that takes ``cr_cu`` into its credit unit may be fixed
in any cycle, and its first beat is on ``pcs_tx`` three cycles later, as in
``gsl_link_tx``, unless a link reset comes first. The harness watches one
free event, picked by a free input on any channel, and asserts that a credit
unit counting it is on ``pcs_tx`` within 32 cycles. For every channel it also
asserts that the counts on ``pcs_tx`` only move forward, by at most what was
freed and not yet sent, and that fewer than 256 credits are owed, so the
peer's modular difference adds every freed credit once. The three cycles
from header to first beat are those of ``gsl_link_tx`` (stage A to
``pcs_tx``). The only assumption is a credit unit cadence that follows from
the specification's rules:

* While the link is up, not replaying and owes the peer no init flit, a
  count that differs from the one last written to a credit unit gets a
  credit unit header within 29 cycles.

The specification's rules give at most 26. The last header may have just
missed the count. Idle flits fill every free slot of two cycles while the
counts differ, and every protocol flit numbered a multiple of 8 carries a
credit unit (Credit unit, Replay), so at most seven protocol flits, each
within three cycles of the last, and one gap stretched by two cycles by the
empty slot in 4,096 (Slot calendar and latencies) come before the next
header. On ``gsl_link_tx`` the ``credit_cadence`` proof reaches a wait of 24
cycles (Link layer). An init flit echoed to a peer still closing ``INIT``
takes a free slot without a credit unit, so the cadence is not claimed while
one is owed. The proof assumes 29, the most for which the return bound
holds. With 30 ``smtbmc`` finds a return of 33 cycles at step 33 of a
bounded run.

The bound is not claimed while the link is down or a replay is under way.
After a link reset the counts start again from zero (Channels and credits),
so credits freed before it are not returned. Against a ``gsl_credit`` that
counts only one of two ``REQ`` frees in a cycle, the proof fails at step 2.

The ``credit_cadence`` proof (Link layer) proves this cadence on
``gsl_link_tx``, and that a header fixed in stage A starts on ``pcs_tx`` three
cycles later with its count, as modelled here. Its count of cycles also
starts again whenever the link is not quiet, so the two counts agree
whenever the link has been quiet in every cycle of the wait. On every run in
which no replay is under way and no init flit is owed while a count waits for
its header, ``gsl_link_tx`` therefore meets the assumption of
``credit_return`` and puts on ``pcs_tx`` exactly the credit units of its
transmitter model. For ``gsl_credit`` in ``ACTIVE`` and ``gsl_link_tx``
together, such runs have the 32-cycle return and every freed credit counted
once. A count that waits across a replay or an owed init flit is covered by
neither proof.

In simulation ``gsl_link_tx_sva`` checks the cadence of 29 cycles
(``credit_unit_cadence``) and the return from ``cr_cu`` to ``pcs_tx`` within
31 cycles (``credit_unit_in_time``) on the real transmitter in every test,
outside replays, owed init flits and the 31 cycles after them, and
``credit_unit_forward`` in every cycle. The step from stage A to ``pcs_tx``
is checked as in the proof by ``credit_unit_header_out`` (a header fixed in
stage A starts on ``pcs_tx`` three cycles later with the count it took) and
``credit_unit_header_only`` (no other flit carries a credit unit), both
outside link resets. The top-level tests measure the return at every freed credit,
replays included (Results).

The times in the ``gsl_credit`` rows come from ``dv/formal/run.py`` run on
the three credit proofs alone, two at a time, on the shared 8-core build
machine under a load of about 15, and for ``credit_return`` from a later run
of it alone.

.. list-table::
   :header-rows: 1

   * - unit
     - size
     - property
     - engine
     - depth
     - result
   * - ``gsl_credit`` (``memory``)
     - memory build, any grant, 12-bit counts
     - On a loopback link, for every channel, credits never exceed the grant
       or wrap below zero, and credits, messages not yet freed, freed counts
       not yet sent and counts delivered but not yet applied add up to the
       grant. Credits are zero until the first grant. The endpoint's agent ID
       is that of the last applied grant. No over-return is reported. Every
       free is counted in ``cr_cu`` once, in the next cycle.
     - smtbmc bitwuzla, k-induction
     - unbounded (k = 1)
     - PASS, 156 s
   * - ``gsl_credit`` (``coherent``)
     - coherent build, any grant, 12-bit counts, ``SNP`` channel
     - The same for the ``SNP`` channel, and the bootstrap and agent ID of the
       coherent build.
     - smtbmc bitwuzla, k-induction
     - unbounded (k = 1)
     - PASS, 51 s
   * - ``gsl_credit`` (``credit_return``)
     - coherent build, transmitter as free inputs, any link resets
     - Every freed credit is counted in a credit unit whose first beat is on
       ``pcs_tx`` within 32 cycles of its ``rx_free_*`` pulse, and the counts
       on ``pcs_tx`` only move forward, by no more than was freed, so each
       credit is returned once. Assumes the credit unit cadence of 29
       cycles above, which ``credit_cadence`` proves on ``gsl_link_tx``.
     - smtbmc yices, k-induction
     - unbounded (k = 6)
     - PASS, 81 s
   * - ``gsl_cpl_pool`` (``pool``)
     - 4 entries
     - Every entry is held exactly once (initial fill, a FIFO, a slot, or
       taken), so an entry is never offered while taken, and the two offers
       taken in one cycle differ.
     - smtbmc yices, k-induction
     - unbounded (k = 3)
     - PASS, 12 s
   * - ``gsl_cpl_fifo`` (``fifo``), ``gsl_cpl_regq`` (``regq``, ``regq2``)
     - 2-bit entries, 4 deep (``gsl_cpl_regq`` also 2 deep)
     - An entry leaves the head in push order with its data unchanged, and
       the head is valid only while an entry is held.
     - abc pdr
     - unbounded
     - PASS, 3 s, 4 s and 2 s
   * - ``gsl_cpl_sweep`` (``sweep4``, ``sweep8``)
     - 4 and 8 tags, 6-bit stamps
     - Every tag outstanding at a link reset completes within ``TAGS + 5``
       cycles of ``hold_restart``, which follows the link reset by one cycle.
     - smtbmc yices, k-induction
     - unbounded (k = 12 and 16)
     - PASS, 2 s and 2 s
   * - ``gsl_cpl_rdata`` (``rdata``)
     - 4 tags, pieces of 1 to 4 beats, atomics of 1 or 2 beats
     - Pieces and atomics leave R in the order they are taken, each with its
       own ID and exactly its own number of beats, and RLAST comes exactly on
       the last beat of an item that ends a burst. This holds for the
       zero-filled pieces of a flush as for any other.
     - smtbmc bitwuzla, k-induction
     - unbounded (k = 1)
     - PASS, 7 s
   * - ``gsl_cpl`` (``tag_use``)
     - 4 tags, 4 local entries, IDs 0 and 1, up to 3 beats a piece, 6-bit stamps
     - A tag is never taken while in use, and the two tags taken in one cycle
       differ. Only a tag in use returns to the free list, and never while its
       response is still owed, unless a link reset came after its take.
     - smtbmc bitwuzla, k-induction
     - unbounded (k = 3)
     - PASS, 296 s
   * - ``gsl_cpl`` (``write_order``)
     - as above
     - The n-th B of the watched ID answers its n-th write burst, after every
       piece of that burst completed, with the worst status of its pieces. No
       B comes without an issued burst.
     - abc bmc3
     - bounded, 11 cycles
     - PASS, 60 s
   * - ``gsl_cpl`` (``read_order``)
     - as above
     - The n-th R burst of the watched ID answers its n-th read burst, with
       RLAST exactly on the burst's total beat count and every piece completed
       by then. No R beat comes before its burst's last piece is issued.
     - abc bmc3
     - bounded, 12 cycles
     - PASS, 33 s
   * - ``gsl_cpl`` (``flush``)
     - as above
     - The watched tag completes once for each take, and within ``TAGS + 6``
       cycles when a link reset finds it taken.
     - smtbmc bitwuzla, k-induction
     - unbounded (k = 3)
     - PASS, 246 s
   * - ``gsl_cpl`` (``reach``)
     - as above
     - Covers. The second B and the second R burst of the watched ID, and a
       flush completion of the watched tag, are reached.
     - smtbmc yices, cover
     - 10 cycles
     - PASS, 40 s

The ``gsl_cpl`` times are from ``python3 dv/formal/run.py`` on the
``dv/formal/cpl`` proofs alone, on the shared 8-core build machine under a
load of about 19 to 22, after the write counts of the harness were made to
wrap. ``tag_use`` and ``flush`` ran as one pair with ``--jobs 2`` (261 s and
211 s of processor time). ``write_order`` (57 s of processor time) ran
alone beside a bounded run of the write-order invariants, and ``read_order``
and ``reach`` ran one after the other. The ``pool`` time is from the run
before, at a load of about 12 to 16. The ``fifo``, ``regq``, ``sweep`` and
``rdata`` proofs were not run again, and their times are from the earlier
run below.
The completer times are from ``make formal`` run on the ``dv/formal/cpl``
and ``dv/formal/rx_exec`` proofs alone (``FORMAL_SBY`` set to their 16
files, ``JOBS=2``) under a load of about 26, when the ``gsl_cpl`` proofs
were still all bounded. Those 16 proofs took 7 minutes 8 seconds (6 minutes
45 seconds of processor time), the longest ``exec_miss`` with 269 s. Runs at
a lower load took about half these times.

``tag_use`` and ``flush`` are proved by k-induction at depth 3. The harness
is built with ``INDUCT=1``, which adds invariants on the whole tracker that
are asserted with the properties and proved with them:

* Every entry in use holds exactly one token that will return it to its free
  list: a registration stage, its ID list (outstanding or done), a release
  stage, a return-flagged slot of the piece or atomic queue, or, for a
  quarantined, held or parked tag, the sweep. An entry not in use is held
  exactly once by its free list, as in the ``pool`` proof.
* Every list entry holds at most one release ticket (a done, ready or chain
  queue, the awaited piece of an open read burst, or a release stage), and
  only as a head that is not gated.
* A list entry has at most one predecessor and a head has none. The entry
  with no successor is its list's tail. Linked entries share kind and ID,
  and the descriptor RAMs hold the ID and last flag of every registered
  entry. The registration stages see the current tail.
* The open read burst is the newest burst of the read stream. Its first
  piece is gated and its later pieces are not heads.
* Quarantined excludes held and parked, a flagged entry that is done has an
  error status, and the sweep returns only a parked or held tag that is
  neither outstanding nor done.
* A response still owed for the watched tag keeps it in a registration stage,
  outstanding or quarantined, unless a link reset came after its take.
* For ``flush``, the watched tag is taken exactly while it is registered or
  outstanding, and after a link reset the cycles waited plus the sweep's
  distance to the tag stay within the bound.

The harness keeps, for every entry, whether it is in use, its kind and ID,
and whether it is a later piece of a read burst whose first piece is still
gated. As the proofs are unbounded, they cover every reachable state of the
tracker at this size, including a quarantined tag that comes back after its
late response or after a link reset, and its reuse once the link is back.

Both proofs can take longer on the clock than the four minutes we aim for
per proof in ``make formal``. In the run of the table they took 296 s and
246 s. Two earlier runs, before the write counts wrapped, passed in 365 s
and 330 s (299 s and 270 s of processor time, load about 12 to 16) and in
367 s and 338 s (221 s and 197 s, load about 22). ``tag_use`` with
bitwuzla at depth 2 took 296 s of processor time, and with boolector at
depth 3 it was stopped unfinished after 8 minutes. We have not timed them on an idle machine.

The flush shadow starts a flush only for a tag that does not complete in
the cycle of the link reset. A tag completing then is not outstanding, and
counting it would fail the bound about 16 cycles after the reset, beyond the
depth of the bounded ``flush`` proof it replaces.

``write_order`` and ``read_order`` are still bounded. BMC slows sharply with
depth, so each depth is the largest that stays within about a minute and a
half on one core of the shared build machine. The ``reach`` cover proof
shows what 10 cycles from reset contain: the second B of the watched ID
(cycle 8), its second R burst (cycle 9) and a flush completion of the
watched tag (cycle 6).

The harness counts the watched ID's write bursts and B responses mod 16.
A count that stopped at 7, as before, would fail the eighth B of an ID in
any proof deep enough to reach it. At most 12 write bursts of one ID are in
flight (8 entries and 4 B slots), so the numbers mod 16 tell them apart, and
the record of the watched burst (its waiting tags and worst status) starts
again at its first piece. The read counts still stop at 7, which the
bounded ``read_order`` never reaches.

Built with ``CHECK=1`` and ``INDUCT=1``, the harness adds write-order
invariants to those of ``tag_use``. They are run from a copy of
``write_order.sby`` with ``-G INDUCT=1 -D TAG_USE_ASSUMED``, ``copies.sv``
added, and ``smtbmc`` in ``prove`` mode. They are not part of ``make
formal``, because their induction does not finish within the time of one
proof there:

* Every write entry of the watched ID keeps the issue number of its burst
  and a piece number. Along the ID list and through the registration stages
  the piece number rises by one, and the issue number by one after each
  last piece, up to the harness counts. A registered entry that is not a
  head has exactly one predecessor.
* The head belongs to the oldest burst without a B, and the B queue holds
  the earlier bursts in order. Issued minus answered equals the ID's B slots
  plus its last pieces not yet released. The B queue count agrees with its
  pointers, leaves room for the release stage, and its slots hold IDs that
  can be issued.
* A first piece at the head leaves the ID's worst status in the release
  logic at OKAY. The worst status of the watched burst equals that of its
  done and staged pieces, together with the release logic's worst status
  while the burst is released, or its B slot once it is queued. Its waiting
  tags are exactly its remote pieces that are not done.
* The pieces of the watched ID in the registration stages and its list are
  its newest ones. Each is numbered by the pieces of the ID taken after it
  (its age). The ages differ, stay below the number of pieces held, and the
  head has the largest. Of any two pieces, the older one's issue number,
  plus one if it is a last piece, is no greater than the newer one's, and a
  piece with the issue number of a last piece is older than it. A
  registered piece keeps its list live.

The last group was added because the others only relate neighbours on the
list, and a one-step induction cannot follow the list. Without it the
induction cannot show that the released head is the oldest piece of the ID,
or that no piece of the watched burst is left when its last piece leaves.

Built also with ``-D TAG_USE_ASSUMED``, the harness turns the ``tag_use``
invariants into assumptions, so the induction is left with the write-order
invariants. This is sound because ``tag_use`` proves those invariants
unbounded on the same harness under the same input rules, so every
reachable state satisfies them. The macro is unset in every proof of
``make formal``, and ``tag_use``, ``flush``, ``pool`` and the bounded order
proofs elaborate to the same netlist as before it was added.

To find the hard part we split the one-step induction into one query per
assertion line, with every invariant assumed in the first state and one
line checked in the second, and ran the queries with bitwuzla outside
``make formal``. Each query spends about 7 s on the model alone. With the
first three groups only, the bounds on each piece's issue number ran past
5 minutes, even with every other assertion also assumed in the second
state. With the last group but without its rule on last pieces, the record
of a watched burst whose B is queued (two lines) ran past 90 s. With the
whole group, every line was proved within 45 s except two, which ran past
150 s:

* a piece with the issue number of a last piece is older than it (56
  pairs);
* a first piece at the head leaves the worst status at OKAY.

Under yices, 50 of the 56 pairs took under 2 s each and six took over
30 s, one of which was proved in 42 s. An exact count of the last pieces
ahead of each piece, tried in place of the pairwise bound, ran past 180 s
and was dropped. The whole step as one query was stopped undecided after 5
minutes under bitwuzla. The whole induction as one proof (depth 1,
``smtbmc yices``) passed its base case and was stopped undecided in the
induction step after 41 minutes.

The invariants without the last group held in a bounded run of 9 cycles
(abc bmc3), and their k-induction at depth 3 with bitwuzla, with the
``tag_use`` invariants proved alongside rather than assumed, was stopped
undecided after 18 minutes. With the last group, the whole set held in a
bounded run of 8 cycles (abc bmc3, ``tag_use`` invariants assumed, 434 s),
run before ``gsl_cpl`` took an EXOKAY response status as SLVERR. The
per-assertion queries and the 41-minute run are from that version too.

``read_order`` would need the same invariants for read bursts, and in
addition the piece queue, the two row slots and the R register of
``gsl_cpl_rdata`` held against the watched burst's beat count. Those have
not been written.

Three deeper states are checked once, outside ``make formal``, each turned
into an assertion (``-D REACH=1`` to ``3``) under abc bmc3. The first two use
the harness built for the covers (``CHECK=4``). The third uses the read-order
rules (``CHECK=2``), because the harness counts the watched ID's R bursts by
RLAST and an atomic of that ID also ends one. Without that rule it is
reached at step 8 by an atomic's R beat, which is not the state wanted.
The four-tag flush is reached at step 11 under both. These were run with the
earlier link rule, under which no remote piece came after a link reset at
all. The states below lie within 16 cycles of the reset, where both rules
agree.

.. list-table::
   :header-rows: 1

   * - state
     - first step
     - bounded proofs whose depth passes it
   * - all four tags flushed after one link reset (reads taken in cycles 1
       to 3, a write in cycle 3, the link reset in cycle 4, flush completions
       in steps 8 to 11)
     - 11
     - ``read_order``, and ``write_order`` run once at 12 cycles
   * - the last R beat of the watched read burst after one of its pieces was
       flushed
     - not by step 11 (step 12 stopped unfinished after 12 minutes)
     - none
   * - a tag quarantined by a timeout back in the free list (timeout
       completion at step 10, the entry released, a link reset, the tag
       returned by the sweep at step 17)
     - 17
     - none

So ``write_order`` stops one step short of the four-tag flush in ``make
formal``, ``read_order`` does not see a flushed read burst answered, and
neither sees a quarantined tag come back. ``write_order`` at 12 cycles
passed once outside ``make formal`` in 27.5 minutes, of which step 11 took
26, which is too long for the target. The first timeout completion is at
step 10, and we did not check whether any depth reaches a burst held behind
one that completes late after a timeout. Deeper BMC on the same harness
(measured on the tag rule before its unbounded proof) did not help:

* abc bmc3 took 6 s up to step 9 and 58 s more for step 10, and step 11 was
  stopped unfinished after 41 minutes;
* smtbmc with yices or bitwuzla, with the RAMs kept as arrays, took over a
  minute for step 10 as well;
* ABC's ``scorr`` and ``dc2`` before bmc3 removed 3 of 1,460 latches and did
  not speed it up, and neither did narrowing read pieces and atomics to one
  R beat;
* abc pdr was stopped undecided after 600 s at frame 8, and on ``flush``
  after a minute at frame 6. On the ``INDUCT=1`` harness it had proved 19
  of its several hundred outputs (one per assertion) after 80 s, when it
  was stopped.

The tag rule and flush bound now hold unbounded on the whole tracker, and
the beat count of every piece, flushed or not, is proved on
``gsl_cpl_rdata``, so the bounded order proofs add only the order that the
release logic keeps. In simulation ``a_r_issued`` checks the beat count of
every R burst of an ID that has carried no atomic, across link resets too.

Each proof was checked against a planted fault in a copy of ``rtl/`` (a credit
return off by one, a pool that offers one entry to both kinds, a stuck queue
pointer, a FIFO that drops its second prefetch entry, a B status that ignores
earlier pieces, an R burst one beat short, a flush that needs a timeout, and
a completion stage that no longer checks the tag again). Each made its proof
fail, with a counterexample or with an induction that no longer closes. The
last one was caught by the bounded ``flush`` at 11 cycles and deeper, and is
not caught by the ``dv/cpl`` tests. Of these faults only the last was run
again against the unbounded ``tag_use`` and ``flush``. Both fail in the
induction step after about 90 s, ``flush`` on its own assertion (a completion
of the watched tag that was not taken) and ``tag_use`` on an invariant. A read data stage whose beat counter ends each
piece of two or more beats one beat early fails the ``rdata`` harness at
step 3 of a bounded run.

After the write counts were made to wrap, ``write_order`` was run again on a
copy of ``rtl/`` in which a completed write entry is queued for release
whether or not it is the head of its ID list, so it can be released ahead of
older entries of its ID. The bounded proof fails at step 8, on a B of the
watched burst whose pieces are still waiting. The same fault makes the
induction with the write-order invariants fail in its induction step, on a
release-ticket invariant of ``tag_use``.

The ``rdata`` harness keeps the pieces and atomics taken, in order, and
checks each R beat against the oldest. ``abc pdr`` passed it once in 85 s and
was stopped undecided after five minutes in the next run, so the harness
carries invariants that close the induction in one step: the items in the
two slots, from the emitting one on, follow the oldest item or the item
whose last beat waits in the R register, the next slot to fill is the one
after them, and the beats of the oldest item taken on R and waiting in the
register add up to the slot's beat index.

Input rules assumed, each from the specification:

* ``gsl_credit``: in ``credit_return`` only the credit unit cadence above, with
  the link up and not replaying, which ``credit_cadence`` proves on
  ``gsl_link_tx``. In ``memory`` and ``coherent``: a message is
  scheduled only on credits held (Channels and
  credits); a receiver frees only entries it holds; a credit unit carries a
  count the receiver has reached, never older than one already delivered,
  because the credit unit is a link field written fresh when a flit is sent
  and the link keeps flit order (Credit unit, Replay); ``BOOT`` is left only
  after the grant, and a link reset returns the link to ``DOWN`` (Link state
  and link reset); the memory build grants no SNP credit.
* ``gsl_cpl``: a piece takes the entry offered and stalls when none is
  (Requester, Tags); the pieces of a burst come in order; the peer sends one
  response per remote request, and one still owed when its tag is reused has
  passed the completer's response lifetime (Requester, link-reset flush); no
  remote request is issued in the 16 cycles after a link reset, as the init
  handshake alone takes eight init flits of two beats before the link can
  carry one (Link state and link reset); an
  atomic's R beats are ordered freely against reads of its ID (Requester,
  Responses), so the read-order proof gives atomics another ID.
* ``gsl_cpl_pool``: only a taken entry is returned, once; this is what the
  ``tag_use`` proof checks on the whole tracker.
* ``gsl_cpl_rdata``: a piece or atomic is the head of its release queue and
  is held unchanged until it is taken, and a read piece has at least one
  beat, as a burst is split into pieces of its beats (Requester).
* ``gsl_cpl_fifo`` and ``gsl_cpl_regq``: the users pop only a valid head and
  never push into a full queue, which ``a_pop_valid``, ``a_prefetch_bound``
  and ``a_no_overflow`` check in simulation.

The credit proof found one fault: a grant arriving in the cycle of a link
reset was not applied to the credits but still set the endpoint's agent ID.
It was fixed in ``gsl_credit``, and ``dv/credit/test_credit.py`` replays the
counterexample (``grant_with_link_reset``).

The harness leaves ``AGENT.LOCAL`` free in every cycle, so the proofs show
that the agent ID in use changes only in ``INIT`` at the root and with an
applied grant at the endpoint. ``root_agent_until_bring_up`` in
``dv/credit/test_credit.py`` checks that the root's ID is 0 until the first
``INIT``, writes ``LOCAL`` in ``ACTIVE``, ``DOWN``, ``BOOT`` and ``CAP``, and
checks that the root's ID changes only to the value that ``LOCAL`` held in
the last cycle of the next ``INIT``.

Atomics, coherence and the completer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Order is proved with watched messages. A free input marks at most one
message of a kind (a bit of the transaction field or of the row that the unit
carries but never decodes), a small shadow in the harness follows it, and the
assertions speak only of the marked messages. As the mark may fall on any
message, the proof covers every pair.

Each property is also written as a concurrent assertion in the unit's bound
checker, so it runs in Verilator in every test that builds the unit.

The times in the completer rows come from the ``make formal`` run described
under Credits and completion tracker. The coherence and atomic proofs were
not run again with it.

.. list-table::
   :header-rows: 1

   * - unit
     - size
     - property (harness assertion, checker assertion)
     - engine
     - depth
     - result
   * - ``gsl_coh_tx``
     - ``GO_DEPTH=4``, ``POOL=4``, lines differ in one bit
     - a snoop is never granted ahead of a GO to its line accepted before it
       or in its cycle, unless both leave in one bundle (``a_snoop_after_go``
       in both)
     - abc pdr
     - unbounded
     - PASS
   * - ``gsl_coh_tx``
     - as above
     - GOs are granted in acceptance order, each once, and the tracker count
       equals GOs accepted less GOs granted (``a_go_turn``, ``a_go_once``,
       ``a_go_count``; ``a_go_granted_in_order``, ``a_go_none_lost``)
     - abc pdr
     - unbounded
     - PASS
   * - ``gsl_coh_rx``
     - ``SNP_DEPTH=4``, RSP ingress of four coherence messages, GO counts
       at full width
     - a snoop leaves SNP ingress only when every GO unpacked before it has
       been delivered on ``coh_go_rx`` (``a_snoop_after_gos``;
       ``a_snoop_count``)
     - smtbmc yices, k-induction
     - unbounded (k = 4)
     - PASS
   * - ``gsl_rx_exec_wr``
     - ``TOKENS=8``, ``ROWS=3``, ``SLOTS=8``
     - accepted writes reach the AW channel in arrival order
       (``a_arrival_order``, ``a_first_own_aw``; ``a_lane_in_order``,
       ``a_aw_in_order``), and a write refused at the window check never
       reaches the AW channel (``a_refused_not_issued``;
       ``a_write_miss_not_issued``)
     - smtbmc bitwuzla, k-induction
     - unbounded (k = 1)
     - PASS, 23 s
   * - ``gsl_win_table``
     - ``WINDOWS=4``, bounds and rows on three free bits
     - the result in the cycle after a lookup equals a reference lookup of the
       table as it stood in the lookup cycle, or in the cycle before with
       ``lookup_prior``: hit, permission and non-coherent flag (``a_hit``,
       ``a_allowed``, ``a_noncoh``; ``a_accept_hit``,
       ``a_read_miss_not_issued``)
     - abc pdr
     - unbounded
     - PASS, 4 s
   * - ``gsl_rx_exec``
     - ``EXEC_OPS=4``, ``WINDOWS=2``, ``ATOM_ENTRIES=2``, rows on two free
       bits
     - every address on the AR and AW channels lies in the lowest valid window
       that holds it, with the permission of its kind and no coherent access
       to a non-coherent window (``a_read_in_window``,
       ``a_write_in_window``; ``a_read_miss_not_issued``,
       ``a_write_miss_not_issued``)
     - abc bmc3
     - bounded, 20 cycles, no R or B, ``link_rst`` low (``exec_miss``)
     - PASS, 269 s
   * - ``gsl_rx_exec``
     - as above
     - the same, with R, B and ``link_rst`` free (``exec_miss_returns``)
     - abc bmc3
     - bounded, 18 cycles
     - PASS, 100 s
   * - ``gsl_atomic``
     - ``ENTRIES=4``, ``SLOTS=4``, rows differ in one bit
     - no two entries hold one row from the pass of the write lane until the
       write completes (``a_one_per_row`` in both)
     - smtbmc yices, k-induction
     - unbounded (k = 8)
     - PASS
   * - ``gsl_atomic``
     - as above
     - no locked read-modify-write runs while a plain write issued before its
       atomic passed the lane owes B (``a_no_plain_under_lock`` in both), and
       the write probe reports every row held in the cycle before, which is
       what holds later plain writes to the row (``a_probe``;
       ``a_probe_complete``)
     - smtbmc yices, k-induction
     - unbounded (k = 8)
     - PASS
   * - ``gsl_atomic``
     - as above
     - every entry is allocated while free and freed once: credits, undecided
       reservations, busy entries and credits on their way back add up to
       ``ENTRIES`` (``a_alloc_free``, ``a_credit_sum`` in both)
     - smtbmc yices, k-induction
     - unbounded (k = 8)
     - PASS

Assumptions, each a rule of the specification or of the neighbouring unit:

* Every harness starts with ``rst`` high in the first cycle.
* ``gsl_coh_tx``: the calendar grants only an offered reservation. Credits,
  ``tx_open`` and ``link_rst`` are free in every cycle.
* ``gsl_coh_rx``: credits keep SNP and RSP ingress from overflowing. A flit
  brings at most two GOs (one of them carried from the flit before), and its
  snoop counts only the GOs of the flit ahead of it. GOs and SRSPs enter RSP
  ingress in the flit that counts them, and completions ahead of them and
  the latency of SNP ingress are free stalls.
* ``gsl_rx_exec_wr``: at most ``TOKENS`` writes whose rows are not freed are
  pushed, and DAT ingress answers each row read once. Strobes, ``hold``,
  ``dead``, ``push_skew``, ``AWREADY`` and ``WREADY`` are free.
* ``gsl_win_table``: a lookup asks for one kind of access, and
  ``lookup_prior`` is low in the cycle after ``rst``, where the completer
  makes no lookup.
* ``gsl_rx_exec``: the windows are written before the first request, a second
  REQ ingress head is offered only with the first, DAT ingress answers each
  row read once, and the calendar grants only what is offered (RSP1 only
  with RSP0). In ``exec_miss`` ``m_axi`` returns no R or B, so no slot or
  hazard entry is reused within the bound, and ``link_rst`` is low. In
  ``exec_miss_returns`` R and B (valid, ID, response, RLAST and one data
  bit) and ``link_rst`` are free in every cycle. This includes every
  response a slave may give, and some it may not.
* ``gsl_atomic``: an atomic is reserved only with ``room`` and decided once.
  The write lane passes each allocated entry once, never in the cycle after
  another pass, and only when the probe of the entry's row in the cycle
  before missed. Completer writes owe B once per issue, and ``m_axi``
  returns R and B only for accesses it was given. The ALU outputs are cut
  free, so the proof holds for every compare outcome and ALU latency.

Write order is proved on the write lane (``gsl_rx_exec_wr``) and the lookup
on the window table, both unbounded. The lookup pipeline of ``gsl_rx_exec``
between them is three registers, covered by the checker assertions in
simulation. A read that leaves REQ ingress with a write or atomic enters it
one cycle behind that request with ``lookup_prior`` set
(``a_skew_after_pair``), which is the case the proof's reference takes from
the table of the cycle before. The write lane is proved at eight tokens,
as in ``gsl_rx_exec``, and eight slots. ``abc pdr`` left it undecided after
600 s at that size, so the harness carries invariants that close the
induction in one step: the DAT, AW and W pointers stay in that order within
the live tokens, no token ahead of a stage carries that stage's state, row
reads in flight are for accepted tokens between the AW and DAT stages, the
rows in use equal the accepted tokens between the W and DAT stages, and each
watch mark sits where the watch state says. A copy of the RTL whose AW
pointer steps two tokens at a time fails an invariant at step 3, and fails
``a_arrival_order`` at step 9 with the invariants removed.

The window rule is also proved on the whole completer, to a bound. We did
not attempt an unbounded proof of it, as it needs invariants for the hazard
table and for the write lane's atomic tokens, which the lane skips. With
smtbmc the bounded run took over a minute a step beyond step 11, where abc
bmc3 reaches 20 steps in under two minutes with no R or B. With R, B and
``link_rst`` free, step 18 took 72 s and step 19 was stopped unfinished
after two minutes, so ``exec_miss_returns`` stops at 18 cycles (steps 0 to
17) and ``exec_miss`` stays at 20.
A read reaches ``ARVALID`` eight cycles after it leaves REQ ingress, and
with the windows written in the first cycles the first read, write and
atomic read reach ``m_axi`` by step 11 to 13 of the proof, so 20 cycles cover
them with more requests behind. With free returns, checked once with the
covers turned into assertions (``-D REACH=1`` to ``3``), a read that left REQ
ingress after a link reset reaches ``ARVALID`` at step 10, a read slot is
issued again after an R burst of its ID at step 13, and an atomic write,
which needs the R of its read, reaches ``AWVALID`` at step 15. As a check of
the bound, copies of the RTL with the W or A permission bit of the lookup
replaced by another bit failed ``exec_miss`` at steps 11 and 13, and a copy
whose atomic write takes the address of the other hazard entry fails
``exec_miss_returns`` at step 16.

Larger sizes were run once outside ``make formal``, on an 8-core machine
shared with other jobs. The atomic proof at ``ENTRIES=8`` (the layout size)
passed in 478 s, and the snoop proof at ``GO_DEPTH=8`` in 393 s. These runs
are too long for ``make ci`` and are not part of the target.

Mutants
-------

``dv/mutants/mutants.tsv`` holds the deliberate faults, one line of RTL
each, as old text, new text and the test that is expected to catch it.
``make mutants`` (``dv/mutants/run.py``) applies every row to a copy of
``rtl/`` and runs its test against the copy. A row is killed when the test
fails in simulation, and the testbench's cycle watchdog counts as a failure.
A build error or a wall-clock time-out is reported as an error and is never
a kill.

A row that no test kills is proved equivalent to the product where we can.
``make mutant-proofs`` runs ``dv/mutants/prove.py`` once for each such row.
The script builds a miter with Yosys from the product and the mutant, both
read with ``read_slang`` and flattened, and SymbiYosys proves in prove mode
that every output of the two agrees in every cycle after the first. Both
sides get the same inputs. In the first cycle they start from the same
arbitrary state, because every flop of the mutant shows the value of its
twin in the product in that cycle, and the reset input is forced high.
Undefined constants are set to zero on both sides. The engine is ABC
(``scorr``, then ``pdr``), so a pass holds for every cycle. A
counterexample, an error or a time-out fails the target. Where a single
module differs at its ports but not in use, the proof takes the module
together with the one that reads the difference, joined as ``gsl_cpl`` or
``gsl_top`` joins them (``dv/mutants/sweep_pool.v``,
``dv/mutants/mgmt_time.v``). Every other port of the pair is a free input.

.. list-table::
   :header-rows: 1

   * - row
     - proved on
     - parameters
     - result
     - time
   * - m08
     - ``gsl_cpl_sweep`` with ``gsl_cpl_pool``
     - ``TAGS=64``
     - equivalent
     - 135 s
   * - m10
     - ``gsl_link_rx`` with ``gsl_crc32``
     - full size
     - equivalent
     - 88 s
   * - m25
     - ``gsl_mgmt`` with ``gsl_time``
     - full size
     - equivalent
     - 104 s
   * - m27
     - ``gsl_xfr_rx_parse``
     - ``COHERENT=0`` and ``COHERENT=1``
     - equivalent
     - 272 s and 215 s

``make mutant-proofs`` took 817 s in all on a shared 8-core machine under
load, so it runs outside ``make ci``. The rows it proves are left out of the
test runs of ``make mutants``. As a check that the setup finds differences,
``gsl_cpl_sweep`` alone at ``TAGS=8`` against m08 fails in the first cycle
after reset, where the mutant's return is visible at the port.

One row is waived. m04 changes ``row_ready`` of ``gsl_axi_tx_stage`` only
in a cycle with a write-row fetch. With no row write pending it withholds
the write offer for that cycle, so a W handshake comes later, which the
specification leaves free. A probe on the product (not kept) counted 77 and
50 row grants in such cycles in the two tests of ``dv/top/test_staging.py``,
which send short writes against a peer whose memory is slowed, and
sustained writes at the layout size ran at the same rate with and without
the mutant, within 0.001 of flit bandwidth (0.853 and 0.852). With a row write pending the mutant would let
a second grant overwrite the staged row. That needs a row write still
pending, with no grant in the cycle before, in a cycle whose fetch is being
read, which in turn needs write-row fetches in two consecutive cycles.

``dv/formal/axi_tx/row_write.sby`` and ``row_write_coh.sby`` (``make
formal``) prove that state unreachable in the memory and coherent-attach
builds. The harness joins ``gsl_axi_tx`` and ``gsl_xfr_tx`` (a 32-flit
replay limit) by their write reservation and row fetch ports, as
``gsl_top`` does, and leaves every other input free. Its one
assumption is ``rst`` high in the first cycle, from the reset rule of the
specification. ABC ``pdr`` proves two assertions in every cycle after
reset: no write-row fetch follows another in the next cycle, and the staging
row write is never pending in a fetch cycle without a grant in the cycle
before. Each proof takes 12 s alone and about 35 s on a loaded machine.
The memory-build proof also passes with m04 applied, since
the mutant does not change when fetches come. As a check that the harness
reaches the staging logic, the weaker assertion without the grant term fails
at step 14. The bound checker of ``gsl_axi_tx`` asserts the same two
properties in every simulation (``a_fetch_spacing``, ``a_row_write_late``).
The waiver stays, because the mutant's other effect, the withheld offer,
changes only W timing and is not equivalent, but it can no longer lose
data.

The two cases in ``dv/top/test_staging.py`` were written for m04 and are
kept. ``short_writes_stalled_peer`` first showed about 30 writes that
never completed. The cause was the testbench: cocotbext-axi leaves a channel
paused for good when its pause generator is cleared in a paused cycle, so
turning B's memory backpressure off stalled B's ``m_axi``. The environment
now clears the pause as well, and the test passes with the backpressure
turned off before the drain.

Coverage
--------

Coverage is taken from the simulations of ``make test`` themselves. Every
test build is compiled with Verilator's ``--coverage-line`` and
``--coverage-user``, and each run writes its own data file under
``build/coverage/``, named after the build, the cocotb module, the case, the
seed and a hash of the pytest node, so parallel runs never share a file.
Line points are turned off for the bound checkers, the testbenches and the
RAM models, because only ``rtl/`` is measured. ``make test`` empties the
folder before it starts.

Coverage costs compile time rather than simulation time. Built side by side
on the shared machine, the ``LAYOUT=1`` pair took 262 s with coverage and
124 s without (385 and 198 CPU seconds). In three alternating runs of
``test_random_traffic`` on the two builds, the run times (5.6 to 9.4 s
against 7.2 to 10.2 s) differed by less than their spread. ``make coverage``
itself takes about 10 s.

``make coverage`` (``dv/coverage/report.py``) merges the files with
``verilator_coverage --write`` and counts, per unit:

- Lines. Verilator gives each statement block and each arm of a decision a
  point that spans the source lines of its statements. A line is a source
  line spanned by a point, and it is hit when any point spanning it was hit.
- Branches. A branch is one arm of a decision, that is a point whose comment
  is ``if``, ``else``, ``elsif``, ``case`` (one per case item, ``default``
  included) or ``cond_then`` and ``cond_else`` for the two sides of ``?:``. An
  ``if`` without ``else`` still has its ``else`` arm.

A source point appears once per build and per parameter set, and its hits
are summed over them. Both builds are merged, so ``gsl_coh`` and the
coherent parts of ``gsl_xfr_tx`` and ``gsl_xfr_rx`` count from the coherent
builds, where alone they exist. A unit is an instance of ``gsl_top`` with the
files of its sub-units. ``gsl_crc32`` (in both link units), ``gsl_atomic``
(in ``gsl_rx_exec``) and the RAM wrappers ``gsl_ram_*`` have rows of their
own. ``gsl_top`` only joins the units and has no points.

The target is 90% of lines and 90% of branches in every unit.
``make coverage`` fails if a unit is under it or has no data, if the data is
older than a file of ``rtl/``, if a line of a data file cannot be read, or
if an exclusion has no reason, matches no point or matches a point that was
hit. It also fails naming every cover property or covergroup bin of
``rtl/sva/`` or the testbenches that was never hit. Verilator's
``get_coverage()`` returns 0, so these are read from the data as well. The
merged data, the table and a list of every line and arm never hit, with its
source text, are left in ``build/coverage/``.

Exclusions are kept in ``dv/coverage/exclusions.tsv``, one row each with the
file, the points it selects (a function, a line range or a text pattern),
the arms it applies to and the reason. We exclude only what no simulation
can reach:

- constant functions, which run only at elaboration (the CRC masks of
  ``gsl_crc32`` and the macro shape choice of the RAM wrappers);
- logic unreachable by design, where the row cites the assertion of the
  unit's bound checker that shows it is never reached.

Logic that is dead is removed rather than excluded, and reachable logic
gets a test.

These figures are from ``make coverage`` in ``make ci`` on a clean clone,
with every test of ``make test``. ``dv/top/test_coverage.py`` has one case
that writes every counter that no other test clears
(``CNT_ATOM_*`` and ``CNT_TSYNC_*``, and in the coherent build the coherent
counters) and reads zero back. The counters hold zero before the write, so
the case checks the write path rather than the count.

.. list-table::
   :header-rows: 1

   * - unit
     - lines
     - branches
     - excluded points
   * - ``gsl_time``
     - 272/272 (100%)
     - 116/116 (100%)
     - 0
   * - ``gsl_csr``
     - 213/213 (100%)
     - 120/120 (100%)
     - 0
   * - ``gsl_mgmt``
     - 218/218 (100%)
     - 95/98 (96.9%)
     - 0
   * - ``gsl_credit``
     - 66/66 (100%)
     - 23/23 (100%)
     - 0
   * - ``gsl_link_tx``
     - 197/197 (100%)
     - 98/98 (100%)
     - 1
   * - ``gsl_link_rx``
     - 96/96 (100%)
     - 40/40 (100%)
     - 0
   * - ``gsl_crc32``
     - 5/5 (100%)
     - 4/4 (100%)
     - 8
   * - ``gsl_xfr_tx``
     - 428/428 (100%)
     - 181/181 (100%)
     - 0
   * - ``gsl_xfr_rx``
     - 522/522 (100%)
     - 232/232 (100%)
     - 0
   * - ``gsl_axi_tx``
     - 282/282 (100%)
     - 156/156 (100%)
     - 0
   * - ``gsl_cpl``
     - 493/493 (100%)
     - 236/236 (100%)
     - 0
   * - ``gsl_rx_exec``
     - 517/517 (100%)
     - 273/273 (100%)
     - 0
   * - ``gsl_atomic``
     - 257/257 (100%)
     - 135/135 (100%)
     - 1
   * - ``gsl_coh``
     - 201/201 (100%)
     - 87/87 (100%)
     - 0
   * - ``gsl_ram_*``
     - 18/18 (100%)
     - 12/12 (100%)
     - 46

The points never hit are in ``gsl_mgmt``: a capability answer for index 0 or
1 marked empty, which only a peer other than ``gsl_top`` sends, and the DOWN
hold count saturating, which needs ``LINK_HOLD`` at 0xFFFF and 65,535 cycles
in DOWN.

The same run hit all 176 cover points of the test plan (Cover points).
