Gongola-SUL design notes
========================

These notes describe the units inside ``gsl_top`` and the contracts between
them. What is seen at the ports of ``gsl_top`` is in the interface
specification. The port lists in the RTL are the unit boundaries; this
document gives the timing and meaning that the port lists cannot.

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - prefix of its outputs
     - job
   * - ``gsl_axi_tx``
     - ``at_``, ``wr_res_``, ``rd_res_``
     - AXI slave, burst split, staging rows, reservations
   * - ``gsl_cpl``
     - ``cp_``
     - entries and tags, read buffer, per-ID order, B and R, timeout, flush
   * - ``gsl_xfr_tx``
     - ``xt_``
     - slot calendar, reservations, flit build
   * - ``gsl_xfr_rx``
     - ``xr_``
     - unit parse, REQ, RSP, DAT and MGT ingress
   * - ``gsl_link_tx``
     - ``lt_``
     - sequence numbers, replay buffer, link fields, CRC, idle and init flits
   * - ``gsl_link_rx``
     - ``lr_``
     - CRC, framing and sequence checks, acks and NAKs
   * - ``gsl_credit``
     - ``cr_``
     - transmit credits, freed counts, bootstrap, agent ID
   * - ``gsl_mgmt``
     - ``mg_``, ``mgt_res_``, ``link_rst``, ``ls_state``
     - link state machine, capability exchange, reset-prepare, MGT messages
   * - ``gsl_rx_exec``
     - ``ex_``, ``rsp0_res_``, ``rsp1_res_``
     - window table, ``m_axi`` issue, completer responses
   * - ``gsl_atomic`` (inside ``gsl_rx_exec``)
     - ``ex_atom_``
     - hazard table, locked read-modify-write, atomic arithmetic
   * - ``gsl_csr``
     - ``cfg_``, ``cs_``
     - APB registers, errors, counters
   * - ``gsl_ram_sp``, ``gsl_ram_1r1w``
     -
     - RAM wrappers

``gsl_time`` and ``gsl_coh`` are not built yet. Their inputs
to other units are tied off in ``gsl_top``. ``gsl_xfr_rx`` has no output
ports for snoops, snoop responses and GOs yet; they are added with
``gsl_coh``.

Link reset and link state
-------------------------

``link_rst`` from ``gsl_mgmt`` is high for exactly one cycle. Every unit
clears its link-scoped state on it, as a synchronous reset. ``ls_state`` is
the link state of the specification. Units use it as follows:

* ``gsl_link_tx`` sends nothing in ``DOWN``, init flits in ``INIT``, and
  protocol and idle flits from ``BOOT`` on.
* ``gsl_link_rx`` takes sequence, ack and credit fields from ``BOOT`` on.
* ``gsl_axi_tx`` sends requests only in ``ACTIVE``. In any other state an
  accepted request completes locally with SLVERR.
* ``gsl_xfr_tx`` serves only the MGT port in ``BOOT``, so the root's
  ``GRANT`` is the first message of its first protocol flit.

Transmit pipeline
-----------------

Cycle numbers below are relative to ``c``, the cycle of beat 0 of a flit on
``pcs_tx``.

.. list-table::
   :header-rows: 1

   * - cycle
     - event
   * - ``c-14``
     - the flit's first reservation is granted (``*_res_grant``); for
       ``wr`` and ``rd`` this is the ``s_axi`` handshake
   * - ``c-13`` to ``c-5``
     - ``gsl_xfr_tx`` fetches rows and assembles the 31 units
   * - ``c-4``
     - ``xt_flit_valid`` with sequence number, credit-unit flag and units
   * - ``c-4`` to ``c-1``
     - ``gsl_link_tx`` stores the flit, writes the link fields and the CRC
   * - ``c``, ``c+1``
     - beats 0 and 1 on ``pcs_tx``

Reservation ports. Each source (``wr``, ``rd``, ``rsp0``, ``rsp1``, ``mgt``,
``cm``) offers one message per cycle on its ``*_res_*`` signals. The message's
units are, in order: ``hdr_units`` header units from ``res_hdr`` (unit 0 in
bits 63:0), ``inl_units`` inline units from ``res_inl``, four byte-enable units
when ``row_be`` is set, and 32 row units when ``row_en`` is set, fetched from
row ``res_row`` of the source's buffer. ``res_chan`` names the credits the
message takes (one each) and ``res_class`` its class for the per-flit caps.
``res_grant`` is combinational in the cycle of the offer; the message is
placed when ``res_valid`` and ``res_grant`` are both high. ``wr`` and ``rd``
are granted only for the flit starting exactly 14 cycles later. ``rsp1`` is
granted only together with ``rsp0``. A source keeps its offer stable until it
is granted, with two exceptions: ``wr`` and ``rd`` follow the ``s_axi``
inputs, and when ``rsp0`` alone is granted the ``rsp1`` offer moves up to
``rsp0``.

Offer limits. Header and inline units together are at most 4 on ``wr`` and
``mgt`` and at most 2 on ``rd``, ``rsp0``, ``rsp1`` and ``cm``. Only ``wr``,
``rsp0`` and ``rsp1`` carry rows. ``gsl_xfr_tx`` decides the placement of
``rsp0``, ``rsp1``, ``mgt`` and ``cm`` one cycle before their grant from
their offers, and grants ``wr`` and ``rd`` against that decision in the cycle
of the handshake. ``tm_tx_time`` is ``{ns, fraction}`` for the beat 0 of the
flit handed over in the same cycle.

Row fetch. ``gsl_xfr_tx`` reads each row once, with ``xt_wrow_req`` (staging
rows of ``gsl_axi_tx``) or ``xt_rrow_req`` (response rows of
``gsl_rx_exec``) and the row index. The owner returns the row with
``*_valid`` one or two cycles later, in request order, and may reuse the row
once it has returned it. ``at_wrow_strb`` gives the 256 byte strobes, from
which the byte-enable units are built.

Credits. ``xt_take_*`` counts the credits taken by the messages granted in
the cycle. ``cr_*`` are registered and already reflect the takes of the
previous cycle. A message is offered to the arbiter only when the counts cover
it.

Link fields. ``gsl_link_tx`` writes the header ack from ``lr_ack_seq``, the
NAK bit from ``lr_nak_pend`` and the credit unit from ``cr_cu`` in the cycle
it fixes the header, and pulses ``lt_ack_sent`` in that cycle. ``gsl_link_rx``
clears its NAK request and its ack coalescing on that pulse.

Slots, replay and idle flits. ``xt_busy_ahead[j]`` is high when ``pcs_tx`` is
taken at cycle ``t+j`` by a flit already granted. It is final for ``j`` below
14. ``gsl_link_tx`` places idle flits (for ``lr_ack_due``, ``lr_nak_pend`` or
credit counts not yet sent) and init flits only where it is low. On a NAK (or
replay timer) ``gsl_link_tx`` raises ``lt_stop``. While it is high
``gsl_xfr_tx`` grants nothing. The replay starts on ``pcs_tx`` exactly
``T_REPLAY`` cycles after the NAK-carrying flit's last beat on ``pcs_rx``,
which is 21 cycles after ``lr_peer_nak``. ``lt_stop`` rises in the cycle of ``lr_peer_nak`` or of the replay timer
expiring, and falls so that the first new flit directly follows the last
replayed flit. On a rising edge of ``lt_gap_req``, ``gsl_xfr_tx`` stops granting
and leaves its next free flit slot empty, both cycles of it, after any
continuation flits already owed. ``lt_gap_req`` stays high until that hole
shows in ``xt_busy_ahead``. ``lt_acked_seq`` is the
last acknowledged sequence number. ``gsl_xfr_tx`` numbers protocol flits
itself and grants a new flit only while the flits after ``lt_acked_seq``, up
to and including the new one and every flit the new reservation continues
into, fit in ``REPLAY_DEPTH``.

Receive pipeline
----------------

Cycle numbers are relative to ``r``, the cycle of the last beat of a flit on
``pcs_rx``.

.. list-table::
   :header-rows: 1

   * - cycle
     - event
   * - ``r+3``
     - ``lr_flit_valid`` for an accepted flit; ``lr_peer_nak``,
       ``lr_peer_ack_valid`` and ``lr_cu_valid`` for any good flit
   * - ``r+8``
     - the request whose last unit is in the flit is on ``xr_req0``
       (``xr_req1`` for the second request of the flit) when REQ ingress
       holds nothing older
   * - ``r+16``
     - ``m_axi_awvalid`` or ``m_axi_arvalid``

REQ ingress. ``xr_req0`` is the oldest request and ``xr_req1`` the next.
``ex_req_pop`` removes 0, 1 or 2 of them in the cycle. A write or atomic is
pushed only when its data row is complete. The entry layout is ``GSL_RQ_*``
in ``gsl_defs.vh``. Its ``ROW`` field names the DAT row.

DAT ingress. Rows are filled and freed in arrival order. ``gsl_rx_exec`` reads
a row with ``ex_dat_req`` and ``ex_dat_row`` and gets ``xr_dat_valid`` with
data and strobes one or two cycles later, in request order. Requests are at
least two cycles apart, since the single RAM port needs the cycle between
them for a completed row. Atomic operands are in row units 0 and 1. The
entry's ``OPERAND_OK`` bit is clear only for a ``WR_L`` whose byte enables
are all zero. ``ex_dat_free``
frees the oldest row. A refused write frees its row without reading it.

RSP ingress and the read buffer. ``gsl_xfr_rx`` writes the 32 data units of a
``CPL_D`` as one whole row into the read buffer of ``gsl_cpl``
(``xr_rbuf_we``, row = tag). For ``CPL_A`` it writes the data unit repeated in
every unit of the row, so every lane of the address holds the value. The
completion entry (``GSL_RS_*``) enters RSP ingress only after the row write,
and only once the flit holding the last data unit has been accepted.
``gsl_cpl`` takes every row write in its cycle and pops one entry a cycle at
most.

MGT ingress and grants. MGT messages enter a four-entry queue read by
``gsl_mgmt``. Every ``GRANT`` in the stream pulses ``xr_grant_valid``.
``gsl_credit`` applies a grant only in ``BOOT``; ``gsl_mgmt`` treats any other
grant as a protocol error.

Credit frees. ``xr_free_*`` pulses when an ingress entry leaves its buffer:
REQ on ``ex_req_pop``, RSP on ``cp_rsp_pop``, DAT on ``ex_dat_free``, MGT on
``mg_mgt_pop``. ``gsl_credit`` adds them to the freed counts that
``cr_cu`` carries. These are the ``rx_free_*`` inputs of ``gsl_credit``, where
the 32-cycle credit figure is measured from.

Requester
---------

Entries. ``gsl_cpl`` keeps ``TAGS`` remote entries (entry number = tag) and 64
local entries (numbers ``TAGS`` and up) for requests completed without a
message. It offers one free entry of each kind for writes (``cp_wtag``,
``cp_wloc``) and for reads (``cp_rtag``, ``cp_rloc``). A piece registered on
``at_wpc_*`` or ``at_rpc_*`` takes the offered entry of its kind in that
cycle. A piece is registered in the cycle of its reservation grant, or for a
local piece in the cycle of its last W handshake (writes) or when it is split
off (reads).

Pieces. ``at_*pc_last`` marks the last piece of a burst; the B of a write
burst is sent when that piece's entry is released. ``at_rpc_addr`` is the
address of the piece's first beat within the row, ``at_rpc_size`` the beat
size and ``at_rpc_beats`` the beat count; beat ``i`` takes its data from the
row half selected by bit 7 of its address. ``at_wpc_atomic_r`` marks an
atomic that also returns R beats, with ``RID`` equal to the write ID, taken
from the row half selected by ``at_wpc_addr[7]``. ``at_wpc_rextra`` is the
number of R beats after the first. It is nonzero only for a locally refused
atomic with ``AWLEN`` above 0, whose beats carry zero data.

Completer
---------

Window table. Entries are written whole from ``gsl_csr`` (``cs_win_we``) and
read back combinationally for ``cs_win_idx``. Bounds are address bits 53:8.

Response rows. ``gsl_rx_exec`` keeps read data in two ``EXEC_OPS`` x
1024-bit arrays (128 rows at full size, 64 at layout size), one per beat,
indexed by read slot. The ``rsp0``/``rsp1`` reservation for a
read completion names the slot in ``res_row``. The slot is reused once the
row fetch has returned it.

B order. ``gsl_rx_exec_bord`` keeps a list of issued writes per source agent.
Its head and tail table has eight sources to a row (128 rows of 96 or 112
bits), so it maps to a 1R1W macro. Each append or B reads the row and writes
it back whole a cycle later, and the row written in the previous cycle is
bypassed to the next read of the same row.

Response age. Each slot records the 24-bit cycle count at which it was taken.
A sweep visits one slot per cycle and sets a sticky expired flag once the age
reaches ``RESP_LIFETIME`` x 256 cycles, which gives the window of ``EXEC_OPS``
cycles stated in the specification.

Drain. ``ex_drained`` is high when no ``m_axi`` write still needs a DAT row.
``gsl_mgmt`` sends the ``GRANT`` only when it and ``xr_empty`` are high.

gsl_atomic
----------

``gsl_atomic`` sits inside ``gsl_rx_exec`` and shares its write slots, DAT
rows, response path and ``m_axi``. Every atomic owns one entry of the hazard
table from its decision in the lookup pipeline until its completion has been
granted or dropped. The table has ``ATOM_ENTRIES`` entries (32, or 8 at
``LAYOUT=1``), each a small state machine, so atomics to different rows are in
flight together.

.. list-table::
   :header-rows: 1

   * - state
     - holds
     - leaves when
   * - ``PEND``
     - reads
     - the atomic passes the AW stage of the write lane
   * - ``WAIT_B``
     - reads, writes
     - every plain write issued before the pass has returned B
   * - ``RD_REQ``, ``RD_WAIT``
     - reads, writes
     - the exclusive read is granted, then answered
   * - ``ALU``
     - reads, writes
     - the new value leaves the ALU (four stages)
   * - ``WR_REQ``, ``WR_WAIT``
     - reads, writes
     - the write is issued, then answered B
   * - ``CPL``
     -
     - the completion mark is taken by the write slot
   * - ``GRANT``
     -
     - the write slot is released, after the ``CPL`` or ``CPL_A`` is granted

Entry credits. Popping an atomic from REQ ingress takes a credit, and a
refused atomic or a freed entry returns it. The lookup therefore always finds
a free entry, and a full table stops atomics at the head of REQ ingress.

Operand. The write lane reads the atomic's DAT row like a write row.
``gsl_rx_exec`` keeps the order of accepted writes and atomics in a small
queue with two pointers, one following the DAT reads and one following the AW
stage. A DAT row that belongs to an atomic is written into the operand array
(``gsl_ram_1r1w``, 128 bits per entry) and shown to the write lane with all
strobes clear, so the lane skips the atomic like an empty write. The skip
with a live slot is the pass. A skip of a dead slot completes the atomic with
SLVERR without executing it.

Earlier writes. ``gsl_atomic`` keeps a vector of plain write slots that owe a
B. At the pass the entry copies it, and bits clear as B responses return. The
read starts when the copy is empty. The lane issues writes in arrival order,
so every earlier write has issued its AW by the pass. This waits for earlier
writes to any row, which is more than the ordering rule asks.

Probes. The head of the read queue and the head of the write lane order queue
are compared against every entry row in parallel, and the result is
registered. A queue head is held for one cycle after it changes, so the
registered compare always belongs to it. The write lane is also held while
the engine wants or owns AW and W.

Arithmetic. ``gsl_atomic_alu`` takes the aligned 8-byte word of the R beat and
the operand. Stage one aligns, byte-swaps for the big-endian forms and extends
to 65 bits (sign or zero). Stage two adds and subtracts the low 32 bits, stage
three the high 33 bits with the carry and borrow, and stage four selects the
result and swaps it back. One subtractor gives the signed and unsigned compares
of both sizes. A compare that does not match asks for no write.

Write channels. The engine takes AW and W only when the plain lane has no AW
pending and owes no W beat, and holds the lane until both of its handshakes
are done. The value is repeated across the beat, so it lies in the lanes of
the aligned address, and the strobes select 4 or 8 bytes.

Completion. A finished entry marks its write slot on a fourth mark port of
the write slot table. The response path sees a write completion, and
``gsl_rx_exec`` turns it into a ``CPL_A`` with one data unit and the
data-completion class when the slot belongs to an entry with return data.

