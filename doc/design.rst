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
     - ``xt_``, ``*_res_grant``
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
   * - ``gsl_time``
     - ``tm_``, ``tb_``, ``ev_tsync_``
     - timebase, time-sync exchange, offset and rate correction
   * - ``gsl_coh`` (coherent build)
     - ``co_``, ``cm_``
     - GO tracker, snoop pool, coherence bundles, snoop release, port stages
   * - ``gsl_ram_sp``, ``gsl_ram_1r1w``
     -
     - RAM wrappers

In the memory build ``gsl_coh`` is not instantiated, the ``cm`` port is tied
off and the coherence port is held inactive.

``gsl_top`` sets the size parameters of the units from ``LAYOUT``. Each
module below is in a file of its own name in ``rtl/``.

.. list-table::
   :header-rows: 1

   * - unit
     - modules inside it
     - parameters from ``gsl_top``, full size (layout size)
   * - ``gsl_axi_tx``
     - ``gsl_axi_tx_rd``, ``gsl_axi_tx_stage``
     - ``COHERENT``
   * - ``gsl_cpl``
     - ``gsl_cpl_pool`` (two), ``gsl_cpl_wrel``, ``gsl_cpl_rrel``,
       ``gsl_cpl_sweep``, ``gsl_cpl_rdata``, and inside them
       ``gsl_cpl_fifo`` and ``gsl_cpl_regq``
     - ``TAGS`` 512 (64)
   * - ``gsl_xfr_tx``
     - ``gsl_xfr_cal``, ``gsl_xfr_tx_place``, ``gsl_xfr_tx_row``,
       ``gsl_xfr_tx_coh`` (coherent build)
     - ``COHERENT``, ``REPLAY_DEPTH`` 256 (32)
   * - ``gsl_xfr_rx``
     - ``gsl_xfr_rx_parse``, ``gsl_xfr_rx_msg`` with ``gsl_xfr_rx_row``,
       ``gsl_xfr_rx_fifo`` (REQ, RSP and, in the coherent build, SNP
       ingress), ``gsl_xfr_rx_dat``
     - ``COHERENT``, ``ING_DEPTH`` 256 (32), ``MGT_DEPTH`` 4 (4),
       ``SNP_DEPTH`` 64 (16)
   * - ``gsl_link_tx``
     - ``gsl_crc32``
     - ``REPLAY_DEPTH`` 256 (32)
   * - ``gsl_link_rx``
     - ``gsl_crc32``
     -
   * - ``gsl_credit``
     -
     - ``COHERENT``, ``ING_DEPTH``, ``MGT_DEPTH``, ``SNP_DEPTH``
   * - ``gsl_mgmt``
     -
     - ``COHERENT``, ``TAGS``, ``REPLAY_DEPTH``
   * - ``gsl_rx_exec``
     - ``gsl_win_table``, ``gsl_rx_exec_slot`` (read and write),
       ``gsl_rx_exec_wr``, ``gsl_rx_exec_bord``, ``gsl_rx_exec_rsp``,
       ``gsl_atomic`` with ``gsl_atomic_alu``, ``gsl_rx_exec_ffs``
     - ``EXEC_OPS`` 128 (64), ``WINDOWS`` 64 (16), ``ATOM_ENTRIES`` 32 (8)
   * - ``gsl_csr``
     -
     - ``COHERENT``, ``TAGS``, ``REPLAY_DEPTH``, ``ING_DEPTH``, ``WINDOWS``,
       ``ATOM_ENTRIES``
   * - ``gsl_time``
     - ``gsl_time_acc``
     -
   * - ``gsl_coh``
     - ``gsl_coh_tx``, ``gsl_coh_rx``
     - ``GO_DEPTH`` 64 (16), ``POOL`` 8 (4), ``SNP_DEPTH`` 64 (16)

The memory build's file list is ``rtl/gsl_mem.f``. ``rtl/gsl_coh.f`` adds
``gsl_xfr_tx_coh``, ``gsl_coh``, ``gsl_coh_tx`` and ``gsl_coh_rx``.

Link reset and link state
-------------------------

``link_rst`` from ``gsl_mgmt`` is high for exactly one cycle, the cycle
after its cause is seen at ``gsl_mgmt``. Every unit clears its link-scoped
state on it, as a synchronous reset. The retry limit, protocol errors and the
quarantine threshold are taken only outside ``DOWN``, so a cause that arrives
while the link is already down records no error and raises no second reset. ``ls_state`` is
the link state of the specification. Units use it as follows:

* ``gsl_link_tx`` sends nothing in ``DOWN``, init flits in ``INIT``, and
  protocol and idle flits from ``BOOT`` on.
* ``gsl_link_rx`` takes sequence, ack and credit fields from ``BOOT`` on.
* ``gsl_axi_tx`` sends requests only in ``ACTIVE``. In any other state an
  accepted request completes locally with SLVERR.
* ``gsl_xfr_tx`` serves only the MGT port in ``BOOT``, so the root's
  ``GRANT`` is the first message of its first protocol flit.

``gsl_mgmt`` has one 16-bit retry timer (``GSL_MGT_RETRY_W``) for the
capability wait and the reset-prepare wait, which never overlap. It counts
while a ``CAP_REQ`` or ``RSTPREP_REQ`` is unanswered, restarts each time the
request is granted, and holds at its last count until the repeat is granted.
A repeat whose answer arrives while it is offered is still sent, because an
offer stays fixed until it is granted, but it starts no new wait. The unit
parameter ``RETRY_W`` narrows the timer for the formal proof.

A side that started reset-prepare and has received the peer's
``RSTPREP_REQ`` as well holds its link reset until 17 cycles after the grant
of its ``RSTPREP_RSP`` (``rp_rsp_age_reg``). The answer's flit begins on
``pcs_tx`` 14 cycles after the grant, and a link reset finishes only a flit
that has begun.

A ``CAP_REQ`` is held at the head of MGT ingress while the answer to the
previous one is pending, and in ``BOOT``. The root enters ``CAP`` three cycles
after ``xr_grant_valid`` of the endpoint's ``GRANT``, which is also the first
cycle in which a request from the next flit can be taken. The hold in
``BOOT`` keeps that request from depending on a margin of zero cycles.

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
is granted, with three exceptions: ``wr`` and ``rd`` follow the ``s_axi``
inputs, when ``rsp0`` alone is granted the ``rsp1`` offer moves up to
``rsp0``, and ``cm`` may withdraw an offer whose credits have run short by
dropping ``cm_res_valid`` for a cycle with its contents unchanged. The
calendar never picks an offer its credits do not cover, so no grant falls in
that cycle.

Offer limits. Header and inline units together are at most 4 on ``wr`` and
``mgt``, at most 5 on ``cm`` and at most 2 on ``rd``, ``rsp0`` and ``rsp1``.
``cm_res_rsp2`` marks a ``cm`` offer that takes two RSP credits (a ``GO`` and
an ``SRSP``), so ``xt_take_rsp`` counts up to four. The placer writes the
first two units of a ``cm`` offer, and ``gsl_xfr_tx_coh`` (coherent build)
keeps the other three per flit image and merges them in at the merge stage. Only ``wr``,
``rsp0`` and ``rsp1`` carry rows. ``gsl_xfr_tx`` decides the placement of
``rsp0``, ``rsp1``, ``mgt`` and ``cm`` one cycle before their grant from
their offers, and grants ``wr`` and ``rd`` against that decision in the cycle
of the handshake. ``tm_tx_time`` is ``{ns, fraction}`` for the beat 0 of the
flit handed over in the same cycle.

Row arbitration. One row message starts in a flit, after every short message.
``wr`` and the response rows take turns for that position. A response row is
decided in the P stage, one cycle before the grant of the read that may share
its flit, so it keeps room for that read. When ``rd_res_valid`` is high in the
P cycle or was high in the cycle before, and a REQ credit is held, the row is
placed only if the read's header and inline units still fit after the row's
header. ``gsl_axi_tx`` registers an AR before offering it, so after a grant
the next read is offered two cycles later, in the grant cycle of the next
flit. In the P cycle between them the offer of the cycle before stands in for
it. A wrong guess leaves at most two units empty, and the row starts in
the next flit.

We added this rule because, with reads both ways, a direction carries one
side's ``RD_S`` beside the other side's ``CPL_D`` rows. When the rows won the
last unit of a flit, the side whose completions filled its flits also held
back its own reads, its peer then sent fewer completions, and the two sides
settled about 4% apart, one of them below the target. With the read kept, the
shares stay even and both sides reach the limit of the flit format.

Row fetch. ``gsl_xfr_tx`` reads each row once, with ``xt_wrow_req`` (staging
rows of ``gsl_axi_tx``) or ``xt_rrow_req`` (response rows of
``gsl_rx_exec``) and the row index. The owner returns the row with
``*_valid`` one or two cycles later, in request order, and may reuse the row
once it has returned it. ``at_wrow_strb`` gives the 256 byte strobes, from
which the byte-enable units are built.

Flit build. The placer writes the head units of each flit into a flit image
one cycle after the grant. Four images are in flight, because a flit's head
units wait eight cycles for its rows and a flit can start every two cycles.
They are kept in a four-entry ``gsl_ram_1r1w`` and read one cycle before
the merge.

Row merge. The row merge treats a row and its four byte-enable units as a ring of 36
units, byte enables last. On arrival the ring is rotated up by the flit
position of row unit 0, so the byte enables land just ahead of the row and
the first flit takes ring units from its byte-enable position to unit 30.
The rotation is done in two one-hot steps (1 and 6 units), because AND-OR
terms map to fewer cells than a binary mux tree. A second or third flit
takes the rest of the ring rotated up by m+4 or m+8 units, with m the unit
offset the calendar keeps. The newest row waits in one register for its
first flit and moves to the continuation register when that flit is merged.
This relies on the next row arriving no earlier than that merge, which
holds because the next fetch is at least two cycles later and a row returns
one or two cycles after its fetch.

Credits. ``xt_take_*`` counts the credits taken by the messages granted in
the cycle. ``cr_*`` are registered and already reflect the takes of the
previous cycle. A message is offered to the arbiter only when the counts cover
it. The takes settle late in the cycle, so ``gsl_credit`` forms the next count
of each channel for every possible take from its registers, and the take only
selects one of them.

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
which is 21 cycles after ``lr_peer_nak``. The NAK is compared with
``wire_newest_reg``, which is loaded in the cycle before a new flit's first
beat, so it names the newest new flit whose first beat is on ``pcs_tx`` in
the cycle of ``lr_peer_nak`` or before it. A flit launched but not yet begun
does not make the NAK count, and when it does count the replay still runs to
the newest flit launched. ``lt_stop`` rises in the cycle of
``lr_peer_nak`` or of the replay timer expiring, and falls 18 cycles later.
After a replay of six flits or more it falls later, in the cycle whose grant
puts the first new flit directly behind the last replayed flit. The calendar
decides a slot one cycle before its grant but applies ``lt_stop`` in the grant
cycle only, so its first grant comes in the first cycle that ``lt_stop`` is
low. On a rising edge of ``lt_gap_req``, ``gsl_xfr_tx`` stops granting
and leaves its next free flit slot empty, both cycles of it, after any
continuation flits already owed and any slot claimed by the coherence port. ``lt_gap_req`` stays high until that hole
shows in ``xt_busy_ahead``. ``lt_acked_seq`` is the
last acknowledged sequence number. ``gsl_xfr_tx`` numbers protocol flits
itself and grants a new flit only while the flits after ``lt_acked_seq``, up
to and including the new one and every flit the new reservation continues
into, fit in ``REPLAY_DEPTH``.

Replay buffer. ``gsl_link_tx`` stores each new protocol flit without its CRC
(2,016 bits) in a ``gsl_ram_sp`` of ``REPLAY_DEPTH`` rows, addressed by the
low bits of its sequence number, and rewrites the link fields and the CRC
whenever the flit is sent. A second array keeps a 16-bit cycle stamp of each
flit's latest first beat. The oldest entry is read every cycle and its age
is compared one cycle ahead, so the replay timer expires in the exact cycle.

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

Link checks. ``gsl_link_rx`` checks a flit in two stages. The first holds
the flit for two cycles, because the next flit can end two cycles later at
the earliest, finishes the CRC partial sums and compares the sequence
number against the flit before, which has been decided by then. The second
decides, and both outcomes of ack coalescing are prepared ahead of it so
that the decision only selects one. A beat with ``sof`` while beat 1 is
expected ends the pending flit as bad and starts a new one, so a lost beat
costs one flit. ``link_rst`` clears both check stages and a first beat
pending from an earlier cycle, so nothing received before a link reset is
counted or passed on after it. A first beat in the cycle of ``link_rst``
begins a flit of the new link, and any other beat in that cycle is dropped,
so no flit is split by the reset.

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
grant as a protocol error. The agent ID in use (``cr_agent_id``) is a
register in ``gsl_credit``. The root loads ``AGENT.LOCAL`` into it in every
``INIT`` cycle and the endpoint loads the ID of its applied grant, so it
stays fixed from ``BOOT`` until the next bring-up and every header, capability
vector 0 and ``STATUS.AGENT_ID`` carry the same ID.

Coherence messages (coherent build). ``GO`` and ``SRSP`` entries enter RSP
ingress with the completions, in stream order. The head goes to ``gsl_cpl``
(``xr_rsp_valid``) or to ``gsl_coh`` (``xr_crsp_valid``) by its opcode, and
either pops it. Snoops enter SNP ingress, a ``gsl_xfr_rx_fifo`` of
``SNP_DEPTH`` entries, at ``r+8``. In that cycle ``xr_go_count`` and
``xr_srsp_count`` give the GOs and SRSPs of the flit, and ``xr_snp_gos`` the
GOs ahead of the flit's snoop (one carried in from the previous flit
included). The credit unit is placed by ``lr_flit_cu`` from the link layer,
the only source of that fact.

Credit frees. ``xr_free_*`` pulses when an ingress entry leaves its buffer:
REQ on ``ex_req_pop``, RSP on ``cp_rsp_pop`` or ``co_rsp_pop``, DAT on
``ex_dat_free``, MGT on ``mg_mgt_pop``, SNP on ``co_snp_pop``. ``gsl_credit`` adds them to the freed counts that
``cr_cu`` carries. These are the ``rx_free_*`` inputs of ``gsl_credit``, where
the 32-cycle credit figure is measured from.

Message stage. ``gsl_xfr_rx_msg`` sees each flit for two cycles, because
accepted flits are at least two cycles apart. Its unit selects are shared
between the two cycles. Requests, the header of a message that continues into
the next flit and a contained ``CPL_A`` are taken in the first cycle.
Management messages, snoops and the ranked responses are taken in the second.
Each select is built from the top bit of the start position down, so every
level is only as wide as the units still reachable below it.

* A long message ends in its 32 data units, with the byte enables of a
  ``WR_L`` just ahead of them. Its row is therefore selected from the stream
  by the count of units still to come, which is known one flit ahead.
  ``gsl_xfr_rx_row`` keeps the last 36 units of the stream for this.
* The row of a write or of a ``CPL_D`` stays in the registers of
  ``gsl_xfr_rx_row`` until the DAT port writes it or the read buffer takes
  it. The port writes it
  within two cycles of the push because ``ex_dat_req`` is never asserted in
  two cycles running, and the bound checker asserts that no row register is
  loaded again while a push waits. Atomic operands and the data unit of a
  ``CPL_A`` have small registers of their own, since a flit can carry one of
  them next to a long row.
* REQ and RSP ingress store only the entry bits below ``GSL_RQ_KEPT`` and
  ``GSL_RS_KEPT``, because the bits above them are always zero.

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

Proof sizes. ``LOCAL_ENTRIES``, ``ID_BITS`` (IDs with list state) and
``STAMP_W`` (timeout stamp bits) default to 64, 8 and 32. The formal proofs
set them smaller, and no build changes them.

Pieces. ``at_*pc_last`` marks the last piece of a burst; the B of a write
burst is sent when that piece's entry is released. ``at_rpc_addr`` is the
address of the piece's first beat within the row, ``at_rpc_size`` the beat
size and ``at_rpc_beats`` the beat count; beat ``i`` takes its data from the
row half selected by bit 7 of its address. ``at_wpc_atomic_r`` marks an
atomic that also returns R beats, with ``RID`` equal to the write ID, taken
from the row half selected by ``at_wpc_addr[7]``. ``at_wpc_rextra`` is the
number of R beats after the first. It is nonzero only for a locally refused
atomic with ``AWLEN`` above 0, whose beats carry zero data.

Tracker structure. The entry flags of ``gsl_cpl`` are in flops, and its
lists are in register files (see RAMs for the shapes).

* Two ``gsl_cpl_pool`` free lists, one for tags and one for local entries,
  each offer a write entry and a read entry from three shared prefetch
  slots, so either kind can take any free entry.
* Pieces of one ID form a list. Registration takes two stages: the first
  reads the ID's tail, the second links the piece behind it and writes the
  new tail. A tail written in the cycle it is read is forwarded. The read
  tail word also holds the first entry of the ID's newest burst.
* ``gsl_cpl_wrel`` and ``gsl_cpl_rrel`` keep the descriptors and next
  links of write and read entries. Each releases list heads from a queue of
  completed remote heads, a queue of heads that were ready at registration,
  and a two-entry chain of successors found at release. The write side
  sends B and the atomic R requests. The read side releases one piece every
  other cycle at most and only the next piece of a burst once it has
  started, so bursts never interleave on R.
* ``gsl_cpl_sweep`` reads one tag per cycle from two stamp arrays (write
  and read registrations can fall in the same cycle) for the timeout and the
  link-reset flush.
* ``gsl_cpl_rdata`` holds the read buffer, one row per tag in a one-port
  RAM on which row writes from ``gsl_xfr_rx`` always win. It fills two row
  registers in turn, so one piece is read while the beats of the previous
  one go out.

Staging rows. A remote write piece is gathered in a hold register beat by
beat and written into one of 16 staging rows (a ``gsl_ram_sp``) in the cycle
after its grant. The row fetch of ``gsl_xfr_tx`` has the port first, so the
write waits while a fetch is being read. Row fetches are never in two cycles
running, because a row message starts at most once per flit and a flit takes
two cycles. A row write therefore waits at most one cycle, and the next grant,
which is held off for the cycle after a grant, never finds it still pending.
``dv/formal/axi_tx/row_write.sby`` (and ``row_write_coh.sby`` for the
coherent-attach build) proves both facts for ``gsl_axi_tx`` and
``gsl_xfr_tx`` together from reset, with every other input free, and the
bound checker asserts them in simulation (``a_fetch_spacing``,
``a_row_write_late``).

Row-full detection. Whether the last beat completes its row decides the
write form and the unit count that the calendar places in the same cycle, and
the port strobes arrive late in that cycle. When a beat is taken, the stage
therefore registers the held lanes of the next beat's half and whether the
rest of the row is already full (also gated by the short form of the burst).
The port strobes then meet a single OR per lane and an AND over the 128
lanes. The lanes are reduced in four kept groups of 32, because per-unit
synthesis sees no input delay and would otherwise chain the reduction for
area. ``a_row_full`` checks the result against the full merge in every
simulation.

Local completions and the flit rate. A locally completed write still moves
its W beats through the splitter, in W order between the remote pieces
around it. The last W beat of a remote piece is taken only in its grant
cycle, which fixes the 14-cycle write latency. Under load a write row
continues into the next flit and the next row can start only in that flit,
whose grant cycle is two cycles after the previous grant. A 256-byte local
write between two 256-byte remote pieces puts four W beats between their
grants, so the second piece misses that flit and the flit carries only the
end of the previous row. The loss is one flit per local write, except where
the flit could not have started a row anyway. It cannot be avoided in
``gsl_axi_tx`` while the latency is kept exact, because the local beats lie
between the two remote pieces on ``s_axi``, W takes one beat per cycle, and
a remote last beat cannot be taken ahead of its grant. Holding AW back to
the grant instead would not help, since the local AW waits behind the
remote one on its own channel. A local read costs one AR handshake plus the
cycle in which the next AR is registered, so it also takes the read slot of
one flit. Offering an AR in the cycle it arrives would avoid that, at the
cost of a path from the AR inputs through the calendar to ``s_axi_arready``,
which the AR look-ahead exists to avoid.

Completer
---------

Window table. Entries are written whole from ``gsl_csr`` (``cs_win_we``) and
read back combinationally for ``cs_win_idx``. Bounds are address bits 53:8.
``gsl_win_table`` keeps the entries in flops and looks a request up in two
stages: bounds and permissions of every entry in the first, the lowest
matching window in the second. Permissions are sampled with the bounds, so
a table write between the stages never mixes an old bound with a new
control word.

A request enters the first stage in the cycle after it leaves REQ ingress,
when the table holds every ``cs_win_we`` up to the cycle it left. A read and
a write or atomic that leave together enter it in two cycles, the write
first, so the read's lookup (``lookup_prior``) must not see a table write of
the write's lookup cycle. ``gsl_win_table`` keeps the entry that such a write
replaced for one cycle, with a one-hot register naming it
(``prior_entry_reg``), and the read is compared against that copy in place of
the entry. Both requests then see the table of the write's cycle, whatever
their arrival order. The select comes from registers, so the copy adds one
multiplexer behind each entry's comparison, one gate level of the first
stage in a generic-gate mapping at 16 and at 64 windows.

Response rows. ``gsl_rx_exec`` keeps read data in two ``EXEC_OPS`` x
1024-bit arrays (128 rows at full size, 64 at layout size), one per beat,
indexed by read slot. The ``rsp0``/``rsp1`` reservation for a
read completion names the slot in ``res_row``. The slot is reused once the
row fetch has returned it.

Write rows. The write lane holds up to three DAT rows between their fill
and their last W beat, in one ``gsl_ram_1r1w`` of three 2,304-bit rows (both
beats with their strobes). The array is read in every cycle at the row that
the send pointer will hold in the next cycle, so the W beats see no read
delay. A row is sent two cycles after its fill at the earliest (the fill sets
the token's data flag, and AW issues from it a cycle later), so the read
never returns a row older than its fill.

Slot allocation. Each ``gsl_rx_exec_slot`` (one for reads, one for writes)
keeps a busy bit per slot and offers its lowest free slot from registers
(``free_ok``, ``free_slot``), so a request leaving REQ ingress takes the slot
without a search. The next offer is searched in the busy bits and this
cycle's allocation only. The release map is left out of the search because
it follows the ``rsp0``/``rsp1`` grants of the calendar in ``gsl_xfr_tx``,
which settle late in the cycle, and with it the search failed timing at the
layout size (Synthesis and timing). A slot released in cycle ``t`` is
therefore clear in the busy bits from ``t+1`` but offered only from ``t+2``.

The later offer is seen only while every slot of the kind is in use, and
no specified cycle count depends on it. The issue latency of the
specification assumes a free completer slot, and a request that meets a
full table waits for its slot in any case. At the layout size a table has
as many slots as the peer has tags, and a tag returns to the peer only well
after its slot is released, so no request waits for a slot there.

Slot ageing. Each slot table keeps the allocation stamps (24 bits per slot)
in a ``gsl_ram_1r1w`` that the sweep reads one slot ahead. A slot allocated
in the cycle of that read gets the stamp of its previous use, so the sweep
skips it for one round. Its age is then one cycle, which is never past a
lifetime of one or more.

Write responses. ``gsl_rx_exec_bord`` keeps a list of issued writes for
every source (1,024 lists), so each B finds its slot at the head of its
source's list without a search. Eight lists share a row of the list table,
which gives the table a macro shape, and a row is always written whole. A
list is empty when its tail slot is unlinked or belongs to another source,
so the table needs no reset. One reset bit per row (128 flops) marks the
rows written since ``rst``, and a row read before its first write is taken
as zero. The first append of a source then finds a definite tail slot in a
four-state simulation from X as well, where an unwritten entry would make
the list head and the completed slot unknown. The links between slots need
no reset. A pop of the last slot of a list can copy an unwritten link into
the head, but the list is then empty, because its tail slot is no longer
linked.

Responses. ``gsl_rx_exec_rsp`` picks finished slots round robin over the
read and write slot tables. A second stage reads the slot's record and
drops the response when the slot is stale (older than the lifetime or from
before a link reset), which is what ``CNT_RSP_DROP`` counts. Up to four
offers are kept, the first on ``rsp0`` and the second on ``rsp1``. Granted offers leave from the front and the rest move up. A
granted ``CPL_D`` holds its slot until its row has been fetched.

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
     - the write is issued, then answered B. A failed exclusive write goes
       back to ``RD_REQ``.
   * - ``CPL``
     -
     - the completion mark is taken by the write slot
   * - ``GRANT``
     -
     - the write slot is released, after the ``CPL`` or ``CPL_A`` is granted

Exclusive pair. The read is issued with ``ARLOCK`` set. An ``EXOKAY`` read
response makes the write exclusive (``AWLOCK`` set), and an ``OKAY`` B to
that write means the pair failed, so the entry goes back to ``RD_REQ`` and
counts a retry. An ``OKAY`` read response comes from a slave without
exclusive support, and the write is then issued plain and ends the atomic.
An atomic whose slot is dead at the pass leaves ``PEND`` straight for a free
entry.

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

Timebase
--------

``gsl_time_acc`` holds the 96-bit time as three 32-bit limbs. Each limb adds
one cycle after the limb below it and takes that limb's carry from a
register, so no add is wider than 33 bits. The limbs are realigned at the
output, so ``tb_ns`` and ``tb_frac`` show the sum of the addends up to two
cycles earlier. The addend is a register that normally holds the increment
and, for one cycle per exchange, the increment plus the offset.

Stamp points:

* ``tm_tx_time`` leads the output by four cycles, the handover-to-``pcs_tx``
  latency of ``gsl_link_tx``. A second limb-skewed adder adds five times the
  increment to the accumulator of three cycles before, which gives the time
  of beat 0 of the flit handed over in the same cycle. ``gsl_xfr_tx`` writes
  it into the response (``t3``) and the endpoint keeps it at
  ``xt_stamp_sent`` (``t1``).
* ``xr_tsync_push`` marks a non-replayed time-sync message entering the MGT
  queue of ``gsl_xfr_rx``, eight cycles after the last beat of its flit. The
  time is taken there and moved back by eight increments (``t2`` at the
  root, ``t4`` at the endpoint). The stamp is taken at the queue input
  because a message can wait in the queue. Every stamp waits in a queue of
  ``MGT_DEPTH`` stamps beside its message. ``gsl_time`` drops the head one
  cycle after ``gsl_mgmt`` pops a non-replayed time-sync message
  (``mg_mgt_pop`` with the type and replayed bit of the MGT head), poisoned
  or not and in any link state. When the root or the endpoint accepts the
  message in that cycle, the head is copied for the ALU, so a later message
  on the path never changes a stamp in use.

The offset, the rate window sum and the new increment are worked out by a
32-bit ALU that does one limb per cycle, with operand multiplexers in front
of it. The endpoint sequence is ``t2 + t3``, minus ``t1``, minus the raw
``t4``, plus eight increments, the two range checks for the lock, the window
sum, the shift, the new increment and the step. It takes 30 cycles from the
response leaving the MGT queue, and the step reaches the output 44 cycles
after the last beat of the response. The root runs one operation (``t2``)
and then offers the response. The shift by K+J is a barrel shift of the
96-bit sum in one cycle.

Only one exchange is open at a time, and the step and the rate change are
made only after a response, so the increment is constant between a stamp
and the moment it is moved by the lead or lag. A write to ``TB_INCR_*``
within a few cycles of a stamp can spoil that stamp, which then shows up as
one poor exchange.

Coherence port
--------------

``gsl_coh`` exists in the coherent build only. ``gsl_coh_tx`` holds what
this side sends, ``gsl_coh_rx`` releases what the peer sent, and ``gsl_coh``
keeps the registers and counters that ``gsl_csr`` reads (``co_regs``,
``co_counts``, cleared by ``cs_coh_clear``).

GO tracker. The tracker is a ring of ``GO_DEPTH`` entries in flops, since GOs
leave in acceptance order. A GO is written at the tail in its handshake cycle
and leaves the head when its bundle is granted.

Snoop compare. A snoop is registered in its handshake cycle (``s1``). In the
next cycle its line is compared with the line of every tracker entry in
parallel, against the registered tracker, which holds exactly the GOs
accepted up to the snoop's own cycle. Entries granted in that cycle are
masked out. The result is the snoop's wait mask, written with the snoop into
a free pool entry at the end of that cycle. From then on every grant of a GO
clears its bit in all masks, and a snoop is ready when its mask is zero. The
compare is one 48-bit equality per entry and an AND, so it fits a cycle at
400 MHz without a search.

Snoop pool. ``POOL`` entries with an age matrix. The oldest ready snoop is
offered, so a snoop held by one line never holds back a ready snoop to
another, and snoops to one line (whose masks only grow with age) leave in
order. ``coh_snp_tx_ready`` is low while the pool and ``s1`` are full.

Bundles. The offer to the ``cm`` port is a register that holds up to one GO
(tracker head), one snoop (oldest ready) and one SRSP (queue head), in the
stream order GO, SNP, SRSP. A bundle is built only when the previous one was
granted or when no offer is valid, and a member is put in only when the
registered credit counts cover it. An offer whose credits have gone (taken by
the completer's responses, for example) is withdrawn for one cycle and
rebuilt, so no message waits on another's credits. A grant takes the GO and
the SRSP from their queues and frees the snoop's pool entry. The next bundle
is formed from registers both as if the offer were granted and as if not, so
the grant, which arrives late in the cycle, only selects between them.

Transmit timing, from the handshake in cycle ``a``:

.. list-table::
   :header-rows: 1

   * - cycle
     - GO or SRSP
     - snoop
   * - ``a``
     - handshake, written to the tracker or queue
     - handshake, registered in ``s1``
   * - ``a+1``
     - bundle built into the offer register
     - compare, written to the pool
   * - ``a+2``
     - offered, placed by the calendar's P stage
     - ready, bundle built
   * - ``a+3``
     - granted (14 cycles before beat 0)
     - offered
   * - ``a+4``
     -
     - granted
   * - first beat on ``pcs_tx``
     - ``a+17``
     - ``a+18``

Slot claims. The bundle pipeline above has a fixed length, so the exact send
latency holds only if a flit starts 14 cycles after the grant cycle. Under
back-to-back flits that is every other cycle, so the port takes a message
only in a cycle whose flit slot the calendar can keep, and the calendar then
keeps it. ``gsl_xfr_cal`` reports ``xt_cm_go_slot`` (a flit can start at
``a+17``) and ``xt_cm_snp_slot`` (at ``a+18``), and ``gsl_coh_tx`` gates the
ready of each port with them while the link is open. Every taken message is a
claim on slot ``c``, given to the calendar 17 cycles ahead of it
(``cm_claim_go`` in the handshake cycle, ``cm_claim_snp`` from ``s1``), and
shifted down to ``c-14``. For a claimed slot the calendar:

- opens no fresh flit at ``c-1``;
- places a row at ``c-2`` only if its continuation leaves room for five
  units and a credit unit in ``c``;
- places no row at ``c-3`` when the claim comes from a snoop, because its
  continuation would start at ``c-1``;
- lets ``mgt`` into ``c`` only if five units remain after it, and keeps a
  pending gap out of ``c``.

A response row held back this way also holds the ``rsp1`` short message
beside it, because ``rsp1`` is granted only with ``rsp0``. No claim is taken
while a gap is pending, so claims on every other slot cannot keep the gap
from its two free cycles.

A row at ``c-3`` for a GO or SRSP would be decided in the handshake cycle
itself. The port therefore takes a GO or SRSP only where no row can open at
``c-3`` (no free or continuation slot there), or where the message already
waited in the cycle before (``cm_go_pend``), in which case rows are held back
from ``c-3``. Under load the first case holds in every other cycle. On a quiet
link the message waits one cycle on its port. ``xt_cm_go_slot`` is also low
in a cycle after a claim, and ``xt_cm_snp_slot`` is low whenever
``xt_cm_go_slot`` is high, so claims are never on adjacent slots. Because a
GO and a snoop are then never taken in one cycle, a snoop is not taken while
a GO to its line is valid on ``coh_go_tx``, and the GO presented with it
stays ahead. ``coh_snp_tx_ready`` thus depends combinationally on
``coh_go_tx_valid`` and both 48-bit lines. At the slow corner this
port-to-port path takes 383 ps at full size and 395 ps at the layout size,
which leaves 2,117 ps and 2,105 ps of slack with zero port delays, and 1,085 ps at the layout size with 20% of the period
outside each port (``make synth LAYOUT=1``, and ``syn/synth.tcl`` for
``gsl_coh`` alone at full size, each path reported by OpenSTA). A row
continuing into a third flit leaves at most seven units there, so a claim on
that flit needs no further rule. All of these only hold back other sources
for a slot, and each of those keeps its own cycle count.

Snoop release. ``gsl_coh_rx`` counts GOs unpacked (``xr_go_count``) and GOs
delivered (handshakes on ``coh_go_rx``) in 12 bits. Each snoop's count, the
unpacked count plus ``xr_snp_gos``, is kept in a flops array in SNP ingress
order beside the queue. The delivered count moves by at most one a cycle, so
an equality compare per entry sets a sticky done bit in the cycle it reaches
the snoop's count, and no count can wrap past it. The snoop at the head of
SNP ingress is popped once its done bit is set.

Port stages. Each ``coh_*_rx`` channel has a two-entry stage in flops. An
ingress pop depends only on the registered stage count, never on the agent's
ready. Receive timing from the last beat ``r`` of the flit: ``r+8`` push into
ingress, ``r+9`` head valid and pop into the stage, ``r+10``
``coh_*_rx_valid``.

Link reset. All of the above is cleared on ``link_rst`` and ``rst``. In the
cycle of ``link_rst``, ``co_tx_held`` and ``co_rx_held`` give the messages
held on each side, and their sum is added to ``CNT_COH_DROP`` in the next
cycle.

Refusals. ``gsl_win_table`` reports a coherent lookup whose lowest matching
window is non-coherent (``result_noncoh``), and ``gsl_rx_exec`` passes it out
with the request's source and row at its decision stage (``ex_coh_refused``,
``ex_refused_src``, ``ex_refused_row``) for the log and counter.

Synthesis and timing
--------------------

``make synth`` synthesizes every unit of ``gsl_top`` on its own with Yosys
(``read_slang``, ABC mapping to the ASAP7 RVT cells of the slow corner), and
the glue logic of ``gsl_top`` with the units as boxes. OpenSTA then times the
whole design from the unit netlists against one 2.5 ns clock, so paths
between units are timed too. Both builds are run at full size and written to
``build/synth/report.txt``. ``make synth LAYOUT=1`` does the same at the
layout size into ``build/synth/layout``. ``SYN_BUILDS`` and ``SYN_JOBS``
choose the builds and the number of units synthesized at once. The target
fails when a unit, the timing run or a section of the report is missing.

Both builds meet 2.5 ns at both sizes in every unit. The least slack
is at the ``gsl_atomic`` state in ``gsl_rx_exec``, on a path that starts at
``s_axi_wstrb`` and passes through the row-full decision of ``gsl_axi_tx``
(Staging rows) and the calendar of ``gsl_xfr_tx``. The same path reaches the
credit counters of ``gsl_credit``, where the take count only selects among
next counts formed from registers.

.. list-table::
   :header-rows: 1

   * - size
     - build
     - least slack
     - least in ``gsl_rx_exec``
     - by
   * - full
     - memory
     - 113.1 ps
     - 113.1 ps
     - ``make synth``
   * - full
     - coherent
     - 40.0 ps
     - 40.0 ps
     - ``make synth``
   * - layout
     - memory
     - 230.8 ps
     - 230.8 ps
     - ``make synth LAYOUT=1``
   * - layout
     - coherent
     - 62.5 ps
     - 62.5 ps
     - ``make synth LAYOUT=1``

The calendar's ``rsp0``/``rsp1`` grants settle late in the cycle and reach
the slot tables of ``gsl_rx_exec`` as release maps. With the releases in the
free-slot search, the write slot table failed by 93.1 ps at the layout size
(memory build), so the search leaves them out (Completer, Slot allocation).
The packer's row-fetch requests leave from registers, because
``gsl_rx_exec`` fans them out widely and a gate driving them ate most of the
cycle. The timing is taken before placement, with no wire load:

* Every input and output of ``gsl_top`` has 20% of the period outside it.
  ``rst`` is timed as one of them, with no exception, through the buffers
  that ABC puts on it in each unit.
* The same run splits every net between the blocks of ``make pnr`` into the
  port budgets of both sides (Layout).
* ABC buffers register outputs and ports as well as its own logic, because
  no later step buffers high-fanout nets before placement.

RAMs
~~~~

``gsl_ram_sp`` and ``gsl_ram_1r1w`` hold their behavioural models in flops.
With ``GSL_RAM_MACROS`` defined (only the synthesis script defines it), an
array is tiled from one shape of ASAP7 macro instead: ``fakeram7_*`` for a
``gsl_ram_sp`` above 4,096 bits and ``fakeregfile_*`` for a ``gsl_ram_1r1w``
above 512 bits. The shape is the one with the least macro area, where every
macro is charged 500 square microns more for its halo and pin access, so that
wide arrays are not built from hundreds of small macros. The rows of a tiled
array share the address, and the row of the last read selects the read data.

* A one-port macro also reads on a write, so the read data of ``gsl_ram_sp``
  is valid only in the cycle after a read. Every user takes it in that cycle.
* A 12 x 1,024 array (width x depth) maps to eight ``fakeregfile_128x64``
  as ``gsl_ram_1r1w`` and to four ``fakeram7_256x32`` as ``gsl_ram_sp``.
* ``dv/ram`` runs the wrappers in their macro form against a model of each
  array, on eleven shapes, with simulation models of the macros. Three of
  them (40 x 32, 7 x 128 and 32 x 64) cover the three ``fakeregfile``
  shapes as single macros.

The arrays of the design are listed below (width x depth). A table row
with several arrays gives them in the order named.

.. list-table::
   :header-rows: 1

   * - unit
     - arrays
     - wrapper
     - full size
     - layout size
   * - ``gsl_axi_tx``
     - staging rows
     - ``gsl_ram_sp``
     - 2,304 x 16
     - 2,304 x 16
   * - ``gsl_cpl``
     - read buffer
     - ``gsl_ram_sp``
     - 2,048 x 512
     - 2,048 x 64
   * - ``gsl_cpl``
     - tag free lists (two)
     - ``gsl_ram_1r1w``
     - 9 x 512
     - 6 x 64
   * - ``gsl_cpl``
     - local entry free lists (two)
     - ``gsl_ram_1r1w``
     - 6 x 64
     - 6 x 64
   * - ``gsl_cpl``
     - write and read ID tails
     - ``gsl_ram_1r1w``
     - 10 x 256, 20 x 256
     - 7 x 256, 14 x 256
   * - ``gsl_cpl``
     - registration stamps for writes and for reads
     - ``gsl_ram_1r1w``
     - 32 x 512
     - 32 x 64
   * - ``gsl_cpl``
     - write release: completed heads, heads ready at registration,
       descriptors, links
     - ``gsl_ram_1r1w``
     - 9 x 512, 10 x 64, 19 x 576, 10 x 576
     - 6 x 64, 7 x 64, 19 x 128, 7 x 128
   * - ``gsl_cpl``
     - read release: completed heads, heads ready at registration,
       descriptors, links
     - ``gsl_ram_1r1w``
     - 9 x 512, 10 x 576, 29 x 576, 10 x 576
     - 6 x 64, 7 x 128, 29 x 128, 7 x 128
   * - ``gsl_xfr_tx``
     - flit images
     - ``gsl_ram_1r1w``
     - 1,984 x 4
     - 1,984 x 4
   * - ``gsl_xfr_rx``
     - REQ ingress (four banks)
     - ``gsl_ram_1r1w``
     - 105 x 64
     - 105 x 8
   * - ``gsl_xfr_rx``
     - RSP ingress (four banks)
     - ``gsl_ram_1r1w``
     - 89 x 64
     - 89 x 8
   * - ``gsl_xfr_rx``
     - SNP ingress (four banks, coherent build)
     - ``gsl_ram_1r1w``
     - 73 x 16
     - 73 x 4
   * - ``gsl_xfr_rx``
     - DAT ingress, row and strobes
     - ``gsl_ram_sp``
     - 2,304 x 256
     - 2,304 x 32
   * - ``gsl_link_tx``
     - replay buffer, flits without CRC
     - ``gsl_ram_sp``
     - 2,016 x 256
     - 2,016 x 32
   * - ``gsl_link_tx``
     - first-beat stamps for the replay timer
     - ``gsl_ram_1r1w``
     - 16 x 256
     - 16 x 32
   * - ``gsl_rx_exec``
     - response rows (one per beat)
     - ``gsl_ram_1r1w``
     - 1,024 x 128
     - 1,024 x 64
   * - ``gsl_rx_exec``
     - slot stamps (read and write tables)
     - ``gsl_ram_1r1w``
     - 24 x 128
     - 24 x 64
   * - ``gsl_rx_exec``
     - write lane rows
     - ``gsl_ram_1r1w``
     - 2,304 x 3
     - 2,304 x 3
   * - ``gsl_rx_exec``
     - per-source B lists
     - ``gsl_ram_1r1w``
     - 112 x 128
     - 96 x 128
   * - ``gsl_atomic``
     - operands
     - ``gsl_ram_1r1w``
     - 128 x 32
     - 128 x 8

The register-file threshold was set from a synthesis of ``gsl_ram_1r1w``
alone with the cells and mapping of ``make synth``. In flops an array costs
about five cells and 0.7 square microns per bit with its write enables and
read multiplexer, while a macro is one cell.

.. list-table::
   :header-rows: 1

   * - array (width x depth)
     - cells in flops
     - area in flops (um2)
     - macros
     - area as macros (um2)
   * - 7 x 128
     - 4,174
     - 636
     - one ``fakeregfile_128x64``
     - 275
   * - 16 x 64
     - 4,668
     - 721
     - one ``fakeregfile_64x64``
     - 229
   * - 32 x 64
     - 9,203
     - 1,434
     - one ``fakeregfile_64x64``
     - 229
   * - 14 x 256
     - 16,307
     - 2,522
     - two ``fakeregfile_128x64``
     - 554
   * - 29 x 128
     - 16,691
     - 2,583
     - one ``fakeregfile_128x64``
     - 275

With the 500 square microns of halo added, a macro is larger than the flops
it replaces below about 1,100 bits. We map register files from 513 bits all
the same, because a unit has to stay below about 60,000 cells to be laid out
as one block, and arrays of 513 to 4,096 bits were most of the cells of
``gsl_cpl``. The threshold applies to every unit and to both sizes. Note
that a macro's read data arrives about 218 ps after the clock in the slow
corner, against about 100 ps from a flop, so a path that starts at a register
file now has less of the cycle.

Area
~~~~

A unit has to stay below about 60,000 cells to be laid out on these
machines. The table gives the cells of each unit at the layout size in the
memory build, measured with ``make synth LAYOUT=1`` before and after the
changes below. Macros count as one cell each, and the last column gives the
macros after.

.. list-table::
   :header-rows: 1

   * - unit
     - cells before
     - cells after
     - macros after
   * - ``gsl_axi_tx``
     - 33,427
     - 33,427
     - 9
   * - ``gsl_cpl``
     - 150,688
     - 59,089
     - 19
   * - ``gsl_credit``
     - 1,492
     - 1,492
     - 0
   * - ``gsl_csr``
     - 6,235
     - 6,235
     - 0
   * - ``gsl_link_rx``
     - 29,781
     - 29,781
     - 0
   * - ``gsl_link_tx``
     - 40,509
     - 40,509
     - 8
   * - ``gsl_mgmt``
     - 3,020
     - 3,020
     - 0
   * - ``gsl_rx_exec``
     - 119,457
     - 71,279
     - 74
   * - ``gsl_time``
     - 8,370
     - 8,370
     - 0
   * - ``gsl_xfr_rx``
     - 197,739
     - 119,466
     - 25
   * - ``gsl_xfr_tx``
     - 137,293
     - 77,474
     - 31
   * - total
     - 728,011
     - 450,142
     - 166

Changes:

* Register files above 512 bits are ``fakeregfile`` macros (see RAMs). This
  takes the per-ID tails, descriptors, links and timestamps of ``gsl_cpl``,
  the entry banks of REQ and RSP ingress and the slot stamps of
  ``gsl_rx_exec`` out of flops.
* The packer keeps its four flit images in a register file instead of
  flops. The array is 4 x 1,984 bits, and with no shallow wide shape it
  takes 31 ``fakeregfile_64x64``, of which 4 words each are used.
* The row merge rotates a row together with its byte-enable units in one
  36-unit ring with one-hot AND-OR selects (6 x 6), and the new and the
  continued row sit in registers with fixed roles.
* The message stage of ``gsl_xfr_rx`` shares three unit selects, built from
  the top bit down, between the two cycles of a flit instead of one select
  per message kind. It selects a long row by the units still to come and
  holds one row for both DAT ingress and the read buffer. REQ and RSP
  ingress keep only the bits that can be set (105 and 89 of 112).
* The three DAT rows of the write lane of ``gsl_rx_exec`` sit in one
  ``gsl_ram_1r1w`` read a cycle ahead of the send pointer, so W sees no
  added delay.

The latest ``make synth LAYOUT=1``, which keeps the children that
``make pnr`` cuts out as modules of their own, gives 464,021 cells in all:
``gsl_axi_tx`` 34,975, ``gsl_cpl`` 59,115, ``gsl_credit`` 2,298,
``gsl_csr`` 6,182, ``gsl_link_rx`` 29,790, ``gsl_link_tx`` 40,447,
``gsl_mgmt`` 3,097, ``gsl_rx_exec`` 73,442, ``gsl_time`` 10,086,
``gsl_xfr_rx`` 122,262 and ``gsl_xfr_tx`` 82,326.

Three units stay above 60,000 cells, so ``make pnr`` lays each of them out
unit by unit as three or four blocks. A block is named by its instance path
in ``gsl_top``, and "without" names the children that are cut out of it and
laid out as blocks of their own (Layout describes the cut). The cells are
those of the block's module in the same synthesis, which is the netlist that
``make pnr`` lays out. Macros count as one cell each.

.. list-table::
   :header-rows: 1

   * - block
     - module
     - cells
     - macros
   * - ``u_xfr_tx.u_row0``, ``u_xfr_tx.u_row1``
     - ``gsl_xfr_tx_row``
     - 24,714 and 24,668
     - 0
   * - ``u_xfr_tx`` without ``u_row0``, ``u_row1``
     - ``gsl_xfr_tx``
     - 32,946
     - 31
   * - ``u_xfr_rx.u_msg.u_row0``, ``u_xfr_rx.u_msg.u_row1``
     - ``gsl_xfr_rx_row``
     - 25,878 each
     - 0
   * - ``u_xfr_rx.u_msg`` without ``u_row0``, ``u_row1``
     - ``gsl_xfr_rx_msg``
     - 28,116
     - 0
   * - ``u_xfr_rx`` without ``u_msg``
     - ``gsl_xfr_rx``
     - 42,391
     - 25
   * - ``u_rx_exec.u_atomic``
     - ``gsl_atomic``
     - 19,310
     - 2
   * - ``u_rx_exec.u_win``
     - ``gsl_win_table``
     - 11,095
     - 0
   * - ``u_rx_exec`` without ``u_atomic``, ``u_win``
     - ``gsl_rx_exec``
     - 43,039
     - 72

Where the blocks were drawn:

* The row datapaths of both transfer units move whole 64-bit units. The
  ring rotation, continuation and merge of ``gsl_xfr_tx_row`` and the stream
  tail, unit select and held rows of ``gsl_xfr_rx_row`` never mix bit b of
  one unit with another bit position, so each datapath is two instances
  (``u_row0`` and ``u_row1``) that carry 32 of the 64 lanes of every unit
  and repeat the small control. As one module each was about 48,000 cells.
  The short-row strobes are the one part of the receive row that differs by
  lane, and they are formed in ``gsl_xfr_rx_msg``.
* ``u_xfr_tx`` keeps the placer ``u_place`` (the 31 macros of the image
  file), the calendar ``u_cal``, the record pipeline and the output
  register. With the placer cut out as well, both 1,984-bit image buses and
  the merged units would cross the rest.
* The message stage ``u_xfr_rx.u_msg`` has its two row instances cut out.
  The row data and read buffer data go from the rows to the outputs of the
  message stage through wires alone, so they leave the block with the rows.
* ``u_xfr_rx`` keeps the parser, DAT ingress, the MGT queue, the two flit
  registers, and REQ and RSP ingress. Cutting the ingress FIFOs out would
  only add ports.
* ``u_rx_exec`` without ``gsl_atomic`` was still near 60,000 cells with 72
  macros, so the window table ``u_win`` is cut out as well, as it has few
  ports for its size. The rest keeps the two slot tables, the write lane
  ``u_wr`` (36 macros), the B order table ``u_bord``, the response path
  ``u_rsp`` and the response rows (32 macros).

Layout
------

``make pnr`` lays out the blocks of ``gsl_top`` separately with the stock
OpenROAD flow on ASAP7, outside CI. A block is a unit, one module instance
of ``gsl_top`` at the layout size (``LAYOUT=1``: 64 tags, a 32-flit replay
buffer) in the memory build, or for the three units above 60,000 cells one
of the blocks listed under Area. ``u_coh`` comes from the coherent build.
Every block uses the same config (``syn/pnr/config.mk``) and SDC
(``syn/pnr/constraint.sdc``), and ``syn/pnr/pnr.sh`` runs the flow for each
and checks the result. Results go to ``build/pnr``, with one line per block
in ``build/pnr/summary.txt``. The flow is found through ``FLOW_HOME``.

* ``make pnr`` depends on the output of ``make synth LAYOUT=1`` in
  ``build/synth/layout`` (``PNR_SYNTH``) and runs that synthesis first when
  it is missing or older than the RTL or the synthesis scripts. The
  synthesis writes the list of blocks (``design.blocks``), the netlist and
  module of each (``design.modules``) and its port budgets
  (``budget/<block>.sdc``).
* With ``PNR_UNITS`` empty, every block of both builds is laid out, the
  largest first (``build/pnr/blocks.txt`` gives their cells). Up to
  ``PNR_JOBS`` blocks (4) run side by side, each on its share of the cores
  (``PNR_CORES``). A block reserves 1 GB and 0.3 GB for every 1,000 cells,
  from the detailed routing of ``gsl_atomic`` (7.7 GB for 24,300 cells on
  four threads), and starts when that fits beside the running blocks, or
  alone.
* Each block is laid out from the netlist of ``make synth LAYOUT=1``, whose
  whole-design timing set its budgets. We first let the flow synthesize
  every block again, with no port delays, and ABC mapped late port logic for
  area. In ``gsl_atomic`` the input path from ``slot_release`` to the atomic
  state became a chain of ten gates and missed its budget by 68 ps after the
  clock tree.
* ``gsl_cut_<block>`` in the config lists the children cut out of a block.
  After the netlist is read, ``syn/pnr/cut.tcl`` replaces each of them by
  ports of the block named after the child's ports (``u_row0_merge_units``
  for ``merge_units`` of ``u_row0``). A net that runs straight between the
  child and a port of the block is left out, because the level above wires
  it to the child directly. These are the child's inputs taken from a block
  input (``clk`` among them), the block outputs that the child drives whole,
  and block outputs that only pass block inputs on through wires (the lane
  gather and scatter of the row instances). Block ports left unused are
  removed.
* The module and cut children of each block are read from ``gsl_top``
  itself. ``syn/pnr/units.py`` elaborates it with slang at ``LAYOUT=1`` and
  writes ``build/pnr/units.mk``, which the config includes.
* Block ports are not buffered (``DONT_BUFFER_PORTS``). A port is a
  boundary inside the chip, and the SDC models the neighbour's driver and
  load. With a buffer on each side of every crossing, ``gsl_atomic`` lost
  42 ps on its path from ``slot_release``.
* The floorplan is sized for 40% utilization at an aspect ratio of 1, with a
  placement density of 0.6. ``u_link_rx`` and ``u_link_tx`` get 25% and
  0.45, because the XOR trees of their CRC-32 span the whole flit and kept
  the placer of ``u_link_rx`` in its routability passes at 40%. ``u_axi_tx``
  has a fixed die instead (Floorplan of ``u_axi_tx``). Pins go on every
  track of M4 and M5, because the small units have more ports than two-track
  spacing fits around a die of that size. ``clk`` is placed before the other
  pins with 0.5 um free on either side (``syn/pnr/clk_pin.tcl``), because
  the router left M5 spacing violations between ``clk`` and the pin on the
  next track.
* The clock tree of ``u_link_tx`` has every clock wire above 40 um buffered
  as soon as it is built (``syn/pnr/cts_wire.tcl``, sourced before the clock
  tree step, wraps ``clock_tree_synthesis``). TritonCTS gives the eight
  ``fakeram7_64x256`` macros of the replay buffer two leaf nets of four, each
  over about 75 by 75 um, and balances the macro tree against the registers
  without the resistance of those nets, which put the macro clock pins up
  to 180 ps behind the registers.
* Timing is closed at the slow corner (WC) and checked at both WC and the
  fast corner (BC).

Floorplan of ``u_axi_tx``
~~~~~~~~~~~~~~~~~~~~~~~~~

At the layout size the staging rows of ``gsl_axi_tx`` are 16 words of 2,304
bits (a row and its byte strobes), built from nine ``fakeram7_64x256``
macros side by side. Each macro is 33.25 um wide and 46.8 um high, blocks M1
to M4 over its whole area, and has its 256 write data and 256 read data pins
on one side, on every M4 track. The unit has 4,481 ports, of which 2,304 are
the row words read by the packer (``at_wrow_data``, ``at_wrow_strb``) and
1,152 the AXI write data and strobes.

In the first run the macro placer put the macros in columns along the east
and west edges, facing the core, and the pin placer then put 1,624 ports on
the east edge behind the east column, because the cells that drive them sit
at the macro pins. Over a macro only M6 runs horizontally, and M4 is left only
in the 3 um between the column and the die edge. Global routing ended with
an overflow of 1,038, and 1,020 of it lay over the east column between
y = 49 and 126 um, while the rest of the die was used to 23.9% on average.

``u_axi_tx`` therefore has settings of its own in the config:

* The die is fixed at 230 by 230 um, 36% utilization with the macros,
  instead of being sized for 40%, so that the pin exclusions below always
  match the macro columns.
* ``syn/pnr/axi_tx_macros.tcl`` places the macros in three columns of three,
  centred vertically. The west column faces east, the east column faces
  west, and the middle column faces the wider channel on its west, which
  serves six macros. The macro placer then finds every macro placed and
  skips its search.
* No pin is placed on the side edges between y = 38 and 192 um, beside the
  columns. That leaves 12,632 slots on M4 and M5 for the 4,481 ports, so
  most of them go on the top and bottom edges.
* Hold repair aims 20 ps above zero (``HOLD_SLACK_MARGIN``). The macros'
  write data inputs need 50 ps of hold and get their clock about 70 ps after
  the registers that drive them at BC, so most of them get a chain of hold
  buffers that repair would otherwise leave at zero slack, and detailed
  routing is not followed by another repair.

Constraints
~~~~~~~~~~~

``clk`` has a period of 2.5 ns. The delays below apply to every port except
``clk``, the ports of a cut child included. The maximum delay of a port is
its block's share of the cycle from the whole-design timing of
``make synth LAYOUT=1`` (port budgets, below), so the two sides of every
boundary add up to one period. The minimum delays of outputs and inputs
mirror each other, so two neighbouring units agree on a hold margin of 20 ps
at their boundary.

Every port delay is taken from the clock at one register of the unit
(``-reference_pin``), not from the ideal edge. The unit on the far side
launches from its own clock tree, and this credits it with an insertion
delay equal to the unit's own, at each corner. A fixed minimum delay cannot
do that for both corners, because the tree of ``u_credit`` gives 101 to
111 ps at WC but 54 to 58 ps at BC. Taken from the ideal edge, a 20 ps
minimum delay leaves every register loaded from a port short by the whole
insertion delay, and ``u_mgmt`` failed hold repair with 751 such endpoints.
Before clock tree synthesis the clock is ideal and the delays count from
the edge. The budget assumes that the chip's clock tree balances the units'
insertion delays to within the 20 ps hold margin.

.. list-table::
   :header-rows: 1

   * - ports
     - maximum delay
     - minimum delay
     - other
   * - inputs
     - the block's budget, 500 ps where it has none
     - 20 ps
     - driven by ``BUFx2_ASAP7_75t_R``
   * - outputs
     - the block's budget, 500 ps where it has none
     - -20 ps
     - load of 3.898 fF

``rst`` is synchronous and is timed like any other input, with no exception,
because every register must leave reset in the same cycle. Its budget
gives the unit the 80% of the cycle that is left after 20% outside
``gsl_top``, and the flow buffers its net before timing repair.

The port budgets come from the whole-design timing of
``make synth LAYOUT=1`` (``syn/budget.tcl``), which writes one SDC fragment
per block. A net between blocks with latest arrival ``AT`` at its driver and
earliest required time ``RT`` at its loads in other blocks is split at

``t = AT + S * (AT + A) / (AT + T - RT + 2 * A)``

with ``T`` the period, ``S = RT - AT`` its slack and ``A`` an allowance of
8% of the period (200 ps). The driver gets an output delay of ``T - t`` and
every receiver an input delay of ``t``. Each side so keeps a share of the
slack in proportion to its delay plus the allowance. Split by delay alone,
a side with little logic got almost none of a boundary's slack. The write
enable of the operand macro of ``gsl_atomic``, fed straight from a port, was
left about 60 ps at WC, too little for the hold buffers that the macro's
50 ps hold time needs at BC, and hold repair stopped at -16.6 ps. Wires,
clock skew and hold buffers cost a side about as much whether it has logic
or not. A net from an input of ``gsl_top`` is split at 20% of the period,
and a block driving an output of ``gsl_top`` gets at most 80%. Ports on no
timed path, or passed straight through a block, keep 20% and are listed in
the fragment.

Checks
~~~~~~

A unit passes when every step of the flow ends without an error and:

* the router reports no DRC violation (``detailedroute__route__drc_errors``
  in the route metrics);
* ``design_is_routed`` finds every net routed in the final database;
* the worst setup and hold slacks at WC and at BC, taken after extraction in
  the final report step, are not negative.

A missing report or metric fails the block, as does less than 6 GB of free
memory after the block has waited two hours to start (``PNR_MIN_FREE_GB``,
``PNR_WAIT_MIN``). The target runs every block listed and then fails if any
of them failed.

Results
~~~~~~~

The table gives the blocks that passed in one run of ``make pnr`` on eight
cores with ``PNR_JOBS=4`` and two cores each, the blocks listed in
``PNR_UNITS`` smallest first, at the RTL and flow of commit 73d0967 with the
netlists and budgets of a ``make synth LAYOUT=1`` of the same RTL. Cells are
the instances of the final database without fillers (tap cells, buffers and
tie cells included), and the area is theirs. Slacks are the worst after
extraction in the final report step. The run time covers the whole flow,
and the peak memory is that of the largest step.

.. list-table::
   :header-rows: 1

   * - block
     - cells
     - area (um2)
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - router DRC
     - every net routed
     - run time (min)
     - peak memory (GB)
   * - ``u_credit``
     - 2,548
     - 325
     - 28.1
     - 16.8
     - 177.8
     - 17.3
     - 0
     - yes
     - 8
     - 1.6
   * - ``u_mgmt``
     - 2,857
     - 481
     - 67.5
     - 10.3
     - 167.9
     - 15.4
     - 0
     - yes
     - 17
     - 2.9
   * - ``u_csr``
     - 6,411
     - 950
     - 324.8
     - 15.3
     - 393.0
     - 19.2
     - 0
     - yes
     - 30
     - 2.8
   * - ``u_time``
     - 10,460
     - 1,605
     - 293.5
     - 7.0
     - 465.7
     - 14.6
     - 0
     - yes
     - 45
     - 4.0
   * - ``u_rx_exec.u_win``
     - 11,117
     - 1,656
     - 244.6
     - 44.7
     - 522.4
     - 30.0
     - 0
     - yes
     - 46
     - 4.2
   * - ``u_coh``
     - 15,142
     - 2,215
     - 69.9
     - 13.7
     - 174.7
     - 6.6
     - 0
     - yes
     - 55
     - 5.4

The same run did not pass three more blocks, and ten were not run:

* ``u_rx_exec.u_atomic`` failed. After the clock tree, three endpoints of
  the atomic state missed setup by up to 18.4 ps at WC on the path from
  ``slot_release``, and hold was met with 5.6 ps to spare. Global routing
  then ended with congestion (GRT-0116). That path is the tail of the
  longest path of the design, which starts at ``s_axi_wstrb`` and crosses
  ``gsl_axi_tx``, ``gsl_xfr_tx`` and ``gsl_rx_exec``.
* ``u_xfr_tx.u_row0`` and ``u_xfr_rx.u_msg.u_row0`` met setup and hold
  after global routing and its repair (4.7 ps and 0.2 ps of setup slack at
  WC), with no overflow. Their detailed routing left 18,124 and 10,660
  violations after the first pass and was stopped for time in the second,
  74 minutes in, at about 10 GB each.
* ``u_xfr_tx.u_row1``, ``u_xfr_rx.u_msg.u_row1``, ``u_xfr_rx.u_msg``,
  ``u_xfr_rx``, ``u_xfr_tx``, ``u_link_rx``, ``u_link_tx``, ``u_axi_tx``,
  ``u_rx_exec`` and ``u_cpl`` were not run with the current RTL, netlists
  and budgets. ``u_cpl`` has never been run.

Detailed routing dominates. Its first pass took 11 minutes for
``gsl_atomic`` (24,300 cells) on four threads and peaked at 7.7 GB, so the
blocks above 25,000 cells need the machine alone or most of it, and a whole
``make pnr`` needs several hours on eight cores.

Gate level
~~~~~~~~~~

``make gates`` runs outside CI, in Icarus, at ``LAYOUT=1``. It first
synthesizes both builds with ``make synth``'s script, unless ``GATES_SYNTH``
names finished output, and then runs two kinds of check. Netlist modules are
renamed ``gates_*`` so that a netlist and the RTL of the same unit can share
one simulation. The standard cells are the flow's ``verilog/stdcell`` models,
whose flip-flops start at X, and the macros are the RAM models of
``dv/ram``, which also start at X.

* Reset from X (``dv/gates/cocotb_reset.py``). The whole memory-build
  netlist of ``gsl_top`` starts unknown, every input but ``clk`` is held at
  0, and ``rst`` is held for 16 cycles and then released. Each of the 24
  control outputs (every valid and ready, ``pcs_tx_valid``, ``pcs_tx_sof``,
  the APB outputs, ``irq``, ``err_cor`` and ``err_uncor``) must be known at
  every edge of the next 32 cycles.
* Unit rows (``dv/gates/run.py rows``, ``dv/gates/cocotb_pair.py``). Each
  row builds the pair with a copy of ``gsl_top`` as instance A in which the
  one unit instance is its netlist. That is the unit's routed ``6_final.v``
  when a folder of ``GATES_LAYOUT`` has one for the whole unit, and
  otherwise the synthesis netlist. The netlist takes the instance's
  parameters as unused ones. Rows run in their own processes, three at a
  time (``GATES_JOBS``), with a wall-clock limit of an hour each, and
  ``build/gates/summary.md`` gets one line per unit from its latest run.
  A unit that has no netlist, does not build or does not finish gets a
  failing line with its reason.
* Top row (row ``top``). Instance A is the whole memory-build netlist of
  ``gsl_top``, the eleven unit netlists with the glue of the top, and B
  stays RTL. The unit monitor watches the control outputs of every unit
  inside the netlist as well as those of ``gsl_top``, so the first unknown
  output names its unit. ``GATES_ROWS`` picks rows by instance name.

In a row, both instances are clocked for four cycles with ``rst`` held
before the environment starts, then the unknown registers and memory words
of the RTL are set at random, as Verilator does. The netlist keeps its X
start. Two monitors run from the first edge after ``rst`` falls. The pair's
own monitor fails the test at any unknown control output of either instance
or any unknown field of a transfer whose valid is high. The unit monitor
watches the unit's control outputs, which are:

* every output named valid, ready, err or irq, and ``link_rst``;
* the one-bit handshake strobes (grant, pop, push, take, write enables);
* the outputs that ``gsl_top`` wires into the CSR error events, whatever
  their name (``cp_timeout``, ``lr_bad_flit``, ``lt_replay_start``).

An output that is the payload of its own valid (``xr_grant`` beside
``xr_grant_valid``) is left out. At the first unknown control output the
monitor lists the unit's flip-flops and macros whose outputs are unknown,
and the row reports those in the fan-in cone of that output, with the
unknown unit inputs in it. Known failures are strict: such a row that
passes fails ``make gates``.

The coherence agent model reads its port flags as one vector. A netlist may
leave the payload fields of the coherence port unknown while no valid is
high, so the model takes that one flag as zero in the coherent build and
still requires the others to be known.

The reset check passed on the netlist of the RTL before the row datapaths
of ``gsl_xfr_tx`` and ``gsl_xfr_rx`` were split into lane halves, and has
not been run since: all 24 control outputs known for 32 cycles after reset,
in 2.8 minutes with its Icarus compile, which peaks at 4.5 GB. After reset the data outputs of the AXI
ports (IDs, addresses, user bits, data, strobes, responses and
``s_axi_rlast``) and ``pcs_tx_data`` are still unknown. None of them is
sampled while its valid is low. The unit rows are in the README (Gate
level).

The ``u_coh`` row also passed with the synthesis netlist of ``gsl_coh`` in
place of the routed one (14,793 cells, from ``make synth``'s script for
``GSL_UNIT=g_coh.u_coh`` in the coherent build), on RTL from before the row
datapaths were split: ``coh_traffic`` in 3,508 cycles, run with
``dv/gates/run.py rows <synthesis folder> <out> --unit u_coh`` and no layout
folder. It has not been run since.
