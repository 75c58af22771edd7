Gongola-SUL interface specification
===================================

Gongola-SUL joins an accelerator's 1024-bit AXI NoC to one 409.6 Gb/s PCS
port. Loads, stores and atomics that the accelerator issues on ``s_axi`` to a
peer's address are carried in 256-byte flits, executed on the peer's local
memory through its ``m_axi`` master, and answered the same way. Every instance
is requester and completer at once. This document states what is seen at the
ports and registers of ``gsl_top``, for both builds, and is the reference for
verification. Where it and the RTL disagree, the RTL is wrong.

All figures in cycles are cycles of ``clk`` (400 MHz, 2.5 ns).

Builds and parameters
---------------------

``gsl_top`` has one build parameter, ``COHERENT``, and one size parameter set,
selected by ``LAYOUT``.

.. list-table::
   :header-rows: 1

   * - parameter
     - full size (``LAYOUT=0``)
     - layout size (``LAYOUT=1``)
   * - ``COHERENT``
     - 0 (memory build) or 1 (coherent-attach build)
     - 0 or 1
   * - outstanding tags (``TAGS``)
     - 512
     - 64
   * - replay buffer (``REPLAY_DEPTH``, flits)
     - 256
     - 32
   * - REQ, RSP ingress entries; DAT ingress rows
     - 256 each
     - 32 each
   * - MGT ingress entries
     - 4
     - 4
   * - SNP ingress entries (coherent build)
     - 64
     - 16
   * - completer reads and writes outstanding on ``m_axi`` (``EXEC_OPS`` each)
     - 128 and 128
     - 64 and 64
   * - local memory latency the completer slots cover at one request per flit
     - 200 cycles
     - any (as many slots as the peer has tags)
   * - window table entries (``WINDOWS``)
     - 64
     - 16
   * - atomic hazard table entries
     - 32
     - 8
   * - transmit GO tracker entries (coherent build)
     - 64
     - 16

The message formats, field widths and latencies below are the same in every
build and size. A tag field is always 9 bits wide; the layout size uses tags
0 to 63 only.

Ports
-----

``clk`` and ``rst`` (synchronous, active high) are the only clock and reset.

AXI slave (requester)
~~~~~~~~~~~~~~~~~~~~~

``s_axi`` is an AXI4 slave with the AXI5 ``AWATOP`` signal. It has no
``AxQOS`` or ``AxREGION`` ports, and ``AxCACHE`` and ``AxPROT`` are accepted and
ignored.

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - direction
   * - ``s_axi_awid``, ``s_axi_arid``, ``s_axi_bid``, ``s_axi_rid``
     - 8
     - in, in, out, out
   * - ``s_axi_awaddr``, ``s_axi_araddr``
     - 64
     - in
   * - ``s_axi_awlen``, ``s_axi_arlen``
     - 8
     - in
   * - ``s_axi_awsize``, ``s_axi_arsize``
     - 3
     - in
   * - ``s_axi_awburst``, ``s_axi_arburst``
     - 2
     - in
   * - ``s_axi_awlock``, ``s_axi_arlock``
     - 1
     - in
   * - ``s_axi_awcache``, ``s_axi_arcache``
     - 4
     - in
   * - ``s_axi_awprot``, ``s_axi_arprot``
     - 3
     - in
   * - ``s_axi_awuser``, ``s_axi_aruser``
     - 1 (coherent flag)
     - in
   * - ``s_axi_awatop``
     - 6
     - in
   * - ``s_axi_awvalid``, ``s_axi_awready``, ``s_axi_arvalid``, ``s_axi_arready``
     - 1
     - in, out, in, out
   * - ``s_axi_wdata``
     - 1024
     - in
   * - ``s_axi_wstrb``
     - 128
     - in
   * - ``s_axi_wlast``, ``s_axi_wvalid``, ``s_axi_wready``
     - 1
     - in, in, out
   * - ``s_axi_bresp``, ``s_axi_rresp``
     - 2
     - out
   * - ``s_axi_bvalid``, ``s_axi_bready``
     - 1
     - out, in
   * - ``s_axi_rdata``
     - 1024
     - out
   * - ``s_axi_rlast``, ``s_axi_rvalid``, ``s_axi_rready``
     - 1
     - out, out, in

AXI master (completer)
~~~~~~~~~~~~~~~~~~~~~~

``m_axi`` is an AXI4 master to local memory with 11-bit IDs, 64-bit addresses
and 1024-bit data. It issues only INCR bursts of two 128-byte beats
(``AxLEN=1``, ``AxSIZE=7``) on 256-byte aligned addresses, and, for atomics,
the single-beat accesses described below the ID list. ``AxCACHE`` is
``0011``, ``AxPROT`` is ``000``. ``m_axi_awuser`` and ``m_axi_aruser`` carry the
request's coherent flag.

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - direction
   * - ``m_axi_awid``, ``m_axi_arid``, ``m_axi_bid``, ``m_axi_rid``
     - 11
     - out, out, in, in
   * - ``m_axi_awaddr``, ``m_axi_araddr``
     - 64
     - out
   * - ``m_axi_awlen``, ``m_axi_arlen``
     - 8
     - out
   * - ``m_axi_awsize``, ``m_axi_arsize``
     - 3
     - out
   * - ``m_axi_awburst``, ``m_axi_arburst``
     - 2
     - out
   * - ``m_axi_awlock``, ``m_axi_arlock``
     - 1
     - out
   * - ``m_axi_awcache``, ``m_axi_arcache``
     - 4
     - out
   * - ``m_axi_awprot``, ``m_axi_arprot``
     - 3
     - out
   * - ``m_axi_awuser``, ``m_axi_aruser``
     - 1
     - out
   * - ``m_axi_awvalid``, ``m_axi_awready``, ``m_axi_arvalid``, ``m_axi_arready``
     - 1
     - out, in, out, in
   * - ``m_axi_wdata``, ``m_axi_wstrb``
     - 1024, 128
     - out
   * - ``m_axi_wlast``, ``m_axi_wvalid``, ``m_axi_wready``
     - 1
     - out, out, in
   * - ``m_axi_bresp``, ``m_axi_rresp``
     - 2
     - in
   * - ``m_axi_bvalid``, ``m_axi_bready``
     - 1
     - in, out
   * - ``m_axi_rdata``
     - 1024
     - in
   * - ``m_axi_rlast``, ``m_axi_rvalid``, ``m_axi_rready``
     - 1
     - in, in, out

``m_axi`` IDs:

* A write has ``AWID = {1'b0, source agent}``, so writes from one source stay
  in order in the memory system.
* A read has ``ARID = {1'b0, 3'b000, read slot}``, where the read slot (0 to
  127, or 0 to 63 at the layout size) is local to the completer.
* The read and write of an atomic use the same ID ``{1'b1, 5'b00000, hazard
  entry}``.

An atomic's accesses are single beats at the atomic's byte address
(``AxADDR = {10'b0, A}`` with ``A`` aligned to the operand), with
``AxLEN=0``, ``AxSIZE`` 2 for 32 bits or 3 for 64 bits, ``AxBURST`` INCR and
``AxUSER`` the request's coherent flag. The read always has ``ARLOCK=1``. The
write has ``AWLOCK=1`` when the read was answered EXOKAY and ``AWLOCK=0`` when
it was answered OKAY. Its one W beat has ``WLAST`` set, the new value in the
byte lanes of the address (``A`` modulo 128) and ``WSTRB`` set for exactly
those 4 or 8 bytes.

APB slave
~~~~~~~~~

``s_apb`` is an APB4 slave: ``s_apb_psel``, ``s_apb_penable``,
``s_apb_pwrite``, ``s_apb_paddr`` (12 bits), ``s_apb_pwdata`` (32),
``s_apb_pstrb`` (4), ``s_apb_pprot`` (3, ignored) in; ``s_apb_prdata`` (32),
``s_apb_pready``, ``s_apb_pslverr`` out. Every access takes one wait state
(``pready`` in the second access cycle). ``pstrb`` is honoured per byte.
An address with no register reads zero and returns ``pslverr``; a write to
it is ignored and returns ``pslverr``.

PCS
~~~

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - direction
     - meaning
   * - ``pcs_tx_valid``
     - 1
     - out
     - beat valid. The PCS takes every valid beat.
   * - ``pcs_tx_sof``
     - 1
     - out
     - first beat of a flit
   * - ``pcs_tx_data``
     - 1024
     - out
     - beat data
   * - ``pcs_rx_valid``
     - 1
     - in
     - beat valid
   * - ``pcs_rx_sof``
     - 1
     - in
     - first beat of a flit
   * - ``pcs_rx_data``
     - 1024
     - in
     - beat data
   * - ``pcs_rx_err``
     - 1
     - in
     - the FEC could not correct this beat
   * - ``pcs_link_up``
     - 1
     - in
     - the PCS has lane lock

The two beats of a transmitted flit are on consecutive cycles. The transmitter
leaves at least one flit slot (two consecutive cycles) without a valid beat in
every 4,096 flit slots, so a receiver whose clock is up to 200 ppm slower
can drain its elastic buffer. On ``pcs_rx`` a flit is a beat with ``sof``
followed by the next valid beat; cycles without ``pcs_rx_valid`` may come
between any two beats.

Coherence port
~~~~~~~~~~~~~~

The coherence port exists in both builds. In the memory build its outputs are
held at zero (``*_ready`` outputs too) and its inputs are ignored. In the
coherent-attach build the local agent hands snoops, snoop responses and GOs to
the port for the peer, and the port delivers the peer's. All channels are
valid/ready.

.. list-table::
   :header-rows: 1

   * - channel
     - direction
     - payload signals
   * - ``coh_snp_tx``
     - in (``valid``, payload), out (``ready``)
     - ``agent`` (10, destination), ``txn`` (12), ``type`` (3), ``line`` (48,
       address bits 53 to 6)
   * - ``coh_srsp_tx``
     - in, out
     - ``agent`` (10, destination), ``txn`` (12), ``type`` (3)
   * - ``coh_go_tx``
     - in, out
     - ``agent`` (10, destination), ``txn`` (12), ``type`` (3), ``line`` (48)
   * - ``coh_snp_rx``
     - out (``valid``, payload), in (``ready``)
     - ``agent`` (10, source), ``txn``, ``type``, ``line``
   * - ``coh_srsp_rx``
     - out, in
     - ``agent`` (10, source), ``txn``, ``type``
   * - ``coh_go_rx``
     - out, in
     - ``agent`` (10, source), ``txn``, ``type``, ``line``

The full signal names are ``coh_<channel>_valid``, ``coh_<channel>_ready``,
``coh_<channel>_agent`` and so on. The meaning of ``txn`` and ``type`` belongs
to the local agent and is carried unchanged.

Timebase and error outputs
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - ``tb_ns``
     - 64
     - timebase, whole nanoseconds
   * - ``tb_frac``
     - 32
     - timebase, fraction of a nanosecond
   * - ``tb_locked``
     - 1
     - the timebase is synchronized to the root's
   * - ``irq``
     - 1
     - level, an unmasked error status bit is set
   * - ``err_cor``
     - 1
     - one-cycle pulse when a correctable error is recorded and not masked
   * - ``err_uncor``
     - 1
     - one-cycle pulse when an uncorrectable error is recorded and not masked

Flits
-----

A flit is 256 bytes. It is sent as two 1024-bit beats: beat 0 holds bytes 0 to
127 and carries ``sof``, beat 1 holds bytes 128 to 255. Byte ``i`` of a beat is
``data[8*i+7:8*i]``. Multi-byte fields are little-endian throughout, so the
flit read as one 2048-bit vector ``F`` has byte ``i`` at ``F[8*i+7:8*i]``.

.. list-table::
   :header-rows: 1

   * - bytes
     - field
   * - 0 to 3
     - flit header, a 32-bit word ``H``
   * - 4 to 251
     - units 0 to 30, each 8 bytes; unit ``u`` is the 64-bit word at byte
       ``4+8*u``
   * - 252 to 255
     - CRC-32 of bytes 0 to 251

The CRC is the one zlib computes (``zlib.crc32(bytes[0:252])``: reflected
polynomial ``0xEDB88320``, initial value and final XOR ``0xFFFFFFFF``),
stored little-endian. Unit 15 spans the two beats.

Flit header
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - bits of ``H``
     - field
     - link field
   * - 1:0
     - type: 0 idle, 1 protocol, 2 init, 3 reserved
     - no
   * - 2
     - NAK
     - yes
   * - 3
     - replayed (this transmission is a replay)
     - yes
   * - 15:4
     - sequence number (protocol flits; zero in others)
     - no
   * - 27:16
     - ack, the sequence number of the last protocol flit the sender accepted
       in order
     - yes
   * - 31:28
     - zero
     - no

Link fields are written at every transmission and are not stored for replay.
The CRC is computed after the link fields are written, so a replayed flit
carries fresh values. Everything else in a protocol flit is written when the
flit is built and is replayed unchanged. A flit of reserved type, or one with
nonzero bits 31:28, is treated as a CRC error.

Credit unit
~~~~~~~~~~~

Every idle flit, and every protocol flit whose sequence number is a multiple
of 8, has a credit unit as unit 0. In other protocol flits unit 0 is an
ordinary unit. The credit unit is a link field. It holds, for each receive
channel, the count of credits freed since the last link reset, modulo 2^12:

.. list-table::
   :header-rows: 1

   * - bits
     - count
   * - 11:0
     - REQ entries freed
   * - 23:12
     - RSP entries freed
   * - 35:24
     - DAT rows freed
   * - 47:36
     - MGT entries freed
   * - 59:48
     - SNP entries freed (zero in the memory build)
   * - 63:60
     - zero

Init and idle flits
~~~~~~~~~~~~~~~~~~~

An init flit has sequence number and ack zero, NAK and replayed clear, and
unit 0 as below. Its other units are zero.

.. list-table::
   :header-rows: 1

   * - bits of unit 0
     - field
   * - 0
     - seen: the sender has received an init flit since its last link reset
   * - 1
     - root: the sender is configured as root
   * - 7:4
     - protocol version, 1
   * - 63:8
     - zero

An idle flit has the credit unit as unit 0 and NOP units (all zero) in units 1
to 30. Idle and init flits are not sequenced and not stored for replay.

Messages
--------

A message is one or more consecutive units in the unit stream of protocol
flits: its header (one or two units, set by its opcode), then its data units.
A message can continue from one protocol flit into the next protocol flit, in
sequence order, and skips the credit unit. Idle and init flits are not part of
the stream. A unit whose bits 3:0 are zero outside a message is a NOP and
carries nothing. Unused fields are sent as zero and ignored on receipt.

Header unit 0 of every message holds the opcode in bits 3:0.

.. list-table::
   :header-rows: 1

   * - opcode
     - message
     - channel
     - header units
     - data units
   * - 0
     - NOP
     - none
     - 1
     - 0
   * - 1
     - ``RD_S`` short read
     - REQ
     - 1
     - 0
   * - 2
     - ``WR_S`` short write
     - REQ and DAT
     - 1
     - 32
   * - 3
     - ``RD_L`` long read
     - REQ
     - 2
     - 0
   * - 4
     - ``WR_L`` long write
     - REQ and DAT
     - 2
     - 32, or 36 with byte enables
   * - 5
     - ``ATOM`` atomic
     - REQ and DAT
     - 2
     - 1, or 2 for a 64-bit compare
   * - 6
     - ``SNP`` snoop (coherent build)
     - SNP
     - 2
     - 0
   * - 7
     - ``CPL`` completion
     - RSP
     - 1
     - 0
   * - 8
     - ``CPL_D`` read completion with data
     - RSP
     - 1
     - 32
   * - 9
     - ``CPL_A`` atomic completion with data
     - RSP
     - 1
     - 1
   * - 10
     - ``SRSP`` snoop response (coherent build)
     - RSP
     - 1
     - 0
   * - 11
     - ``GO`` (coherent build)
     - RSP
     - 2
     - 0
   * - 12
     - ``MGT`` management
     - MGT
     - 1
     - 0 to 3, from the header
   * - 13
     - ``GRANT`` credit bootstrap
     - none
     - 2
     - 0
   * - 14, 15
     - reserved
     -
     -
     -

A reserved opcode in a protocol flit, a coherence opcode in the memory build,
or a ``GRANT`` outside the credit bootstrap is a protocol error.

Request headers
~~~~~~~~~~~~~~~

Every request names the requester's tag, the source agent (the requester) and
the destination agent (the completer). The remote address is 54 bits, taken
from ``s_axi`` address bits 53 to 0. Reads and writes always move one whole
256-byte aligned row of remote memory, so the header carries address bits 53
to 8 only.

Short form (``RD_S``, ``WR_S``), one unit:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 3:0
     - opcode
   * - 12:4
     - tag
   * - 22:13
     - source agent
   * - 32:23
     - destination agent
   * - 63:33
     - address bits 38 to 8

Long form (``RD_L``, ``WR_L``, ``ATOM``), two units. Unit 0:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 3:0
     - opcode
   * - 12:4
     - tag
   * - 22:13
     - source agent
   * - 32:23
     - destination agent
   * - 33
     - coherent
   * - 34
     - byte enables present (``WR_L`` only)
   * - 36:35
     - atomic kind (``ATOM`` only): 0 store, 1 load, 2 swap, 3 compare
   * - 39:37
     - atomic operation (``ATOM`` store and load only): ``AWATOP[2:0]``, 0 ADD,
       1 CLR, 2 EOR, 3 SET, 4 SMAX, 5 SMIN, 6 UMAX, 7 UMIN
   * - 40
     - atomic size (``ATOM`` only): 0 for 32 bits, 1 for 64 bits
   * - 41
     - atomic big-endian (``ATOM`` store and load only): ``AWATOP[3]``
   * - 63:42
     - zero

Unit 1 holds the byte address in bits 53:0. For ``RD_L`` and ``WR_L`` bits
7:0 are zero. For ``ATOM`` the address is aligned to the atomic size.

The short form is used for a read or write that is not coherent, has address
bits 53 to 39 zero and, for a write, has all 256 byte strobes set. Everything
else uses the long form.

Write data
~~~~~~~~~~

A write's data units follow its header. Byte enables are present exactly
when not every byte strobe of the row is set. With byte enables present, four
byte enable units come first: bit ``b`` of byte enable unit ``j`` enables byte
``64*j+b`` of the row. Then 32 data units follow: data unit ``k`` holds bytes
``8*k`` to ``8*k+7`` of the row. Without byte enables every byte is written.
A long write whose byte enables are all zero is sent and completes with OKAY
without a write to memory.

Atomic operands
~~~~~~~~~~~~~~~

An ``ATOM`` message carries the outbound data of an AXI5 atomic transaction.

.. list-table::
   :header-rows: 1

   * - kind and size
     - data units
   * - store, load, swap; 32 bits
     - one unit, operand in bits 31:0
   * - store, load, swap; 64 bits
     - one unit, operand in bits 63:0
   * - compare; 32 bits
     - one unit, compare value in bits 31:0, swap value in bits 63:32
   * - compare; 64 bits
     - unit 0 compare value, unit 1 swap value

The compare value is the half of the outbound data at the addressed bytes and
the swap value the other half, as AXI5 defines for AtomicCompare.

Completion headers
~~~~~~~~~~~~~~~~~~

``CPL``, ``CPL_D`` and ``CPL_A`` have one header unit:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 3:0
     - opcode
   * - 12:4
     - tag of the request
   * - 22:13
     - source agent (the completer)
   * - 32:23
     - destination agent (the requester)
   * - 34:33
     - status: 0 OKAY, 2 SLVERR, 3 DECERR (1 is not used)
   * - 63:35
     - zero

``CPL_D`` is followed by the 32 data units of the row, in the order of write
data. ``CPL_A`` is followed by one unit holding the original value at the
atomic's address, in bits 63:0 for 64 bits, or for 32 bits in bits 31:0 and
again in bits 63:32. A completion
with status other than OKAY is always a ``CPL``. A requester takes a
completion with the unused status 1 as SLVERR.

Completion of each request:

.. list-table::
   :header-rows: 1

   * - request
     - OKAY completion
     - error completion
   * - read
     - ``CPL_D``
     - ``CPL``
   * - write
     - ``CPL``
     - ``CPL``
   * - atomic store
     - ``CPL``
     - ``CPL``
   * - atomic load, swap, compare
     - ``CPL_A``
     - ``CPL``

Credit bootstrap grant
~~~~~~~~~~~~~~~~~~~~~~

``GRANT`` has two units and takes no credit. Unit 0:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 3:0
     - opcode 13
   * - 13:4
     - agent ID assigned to the endpoint (root's grant only; zero in the
       endpoint's)
   * - 14
     - sent by the root
   * - 63:15
     - zero

Unit 1 holds the sender's initial credits, which are its ingress sizes: REQ in
bits 8:0, RSP in 17:9, DAT in 26:18, MGT in 30:27 and SNP in 39:31 (zero in the
memory build). Bits 63:40 are zero.

Management messages
~~~~~~~~~~~~~~~~~~~

``MGT`` has one header unit followed by 0 to 3 payload units:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 3:0
     - opcode 12
   * - 11:4
     - management type
   * - 13:12
     - payload units
   * - 14
     - poisoned
   * - 23:16
     - index (capability messages) or exchange number (time sync)
   * - 24
     - last (capability response)
   * - 25
     - empty (capability response for an unsupported index)
   * - 63:26
     - zero

.. list-table::
   :header-rows: 1

   * - type
     - message
     - payload
   * - 0x01
     - ``CAP_REQ``, request capability vector ``index``
     - none
   * - 0x02
     - ``CAP_RSP``, capability vector ``index``
     - one unit, the vector; none when empty
   * - 0x03
     - ``RSTPREP_REQ``, reset-prepare request
     - none
   * - 0x04
     - ``RSTPREP_RSP``, reset-prepare response
     - none
   * - 0x10
     - ``TSYNC_REQ``, time-sync request from the endpoint
     - none
   * - 0x11
     - ``TSYNC_RSP``, time-sync response from the root
     - three units: ``t2`` ns, ``t3`` ns, then ``{t3 fraction, t2 fraction}``

Any other type is unknown.

Capability vectors:

.. list-table::
   :header-rows: 1

   * - index
     - bits
     - field
   * - 0
     - 7:0
     - protocol version, 1
   * - 0
     - 8
     - coherent-attach build
   * - 0
     - 12:9
     - log2 of tags
   * - 0
     - 16:13
     - log2 of replay buffer flits
   * - 0
     - 26:17
     - the sender's agent ID
   * - 1
     - 0
     - atomics supported
   * - 1
     - 1
     - time sync supported
   * - 1
     - 2
     - snoop channel present
   * - 1
     - 31:16
     - completer response lifetime (``RESP_LIFETIME`` register)

Index 1 is the last vector. A request for index 2 or more is answered with an
empty response that has the last flag set.

``CAP_REQ`` and ``RSTPREP_REQ`` are repeated until they are answered, so a
dropped request or answer (a poisoned one, for example) delays its handshake
but never stops it. A request with no answer received is ready for a grant
again ``T_MGT_RETRY + 1`` cycles after its last grant, and ``T_MGT_RETRY`` is
65,536 cycles. A ``CAP_REQ`` is repeated only in ``CAP`` and an
``RSTPREP_REQ`` only in ``RSTPREP``, and a link reset ends the wait. A
``CAP_RSP`` answers the ``CAP_REQ`` of the index being read once that request
has been granted, and an ``RSTPREP_RSP`` answers the side's ``RSTPREP_REQ``
once one has been granted. Any other ``CAP_RSP`` or ``RSTPREP_RSP`` is
ignored, so when the first answer comes after the repeat, the answer to the
repeat is ignored. A repeat already waiting for its grant when the answer
arrives is still sent. An answer that takes longer than ``T_MGT_RETRY`` (a
long path or a replay) only causes a repeat, which the peer answers again.

Coherence messages
~~~~~~~~~~~~~~~~~~

``SNP`` (two units), ``SRSP`` (one unit) and ``GO`` (two units). Unit 0:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 3:0
     - opcode
   * - 15:4
     - ``txn``
   * - 25:16
     - source agent
   * - 35:26
     - destination agent
   * - 38:36
     - ``type``
   * - 63:39
     - zero

Unit 1 of ``SNP`` and ``GO`` holds the line address (address bits 53 to 6) in
bits 53:6, with bits 5:0 and 63:54 zero.

Per-flit caps
~~~~~~~~~~~~~

Counting messages whose header unit 0 is in the flit, one protocol flit holds
at most 4 REQ headers, 4 RSP headers, 1 SNP header and 1 header of ``MGT``
or ``GRANT``. Counting messages whose last unit is in the flit, at most one
read request, one write or atomic request and one ``CPL_D`` or ``CPL_A``
end in one flit. A flit that breaks one of the caps on messages ending in it,
or carries more than one ``MGT`` or ``GRANT``, is a protocol error at the
receiver. A flit whose requests do not all fit in REQ ingress, or a write
that finds DAT ingress full, is a protocol error too, and none of that flit's
requests are taken. A ``SNP`` that continues into the next flit is a protocol
error.

Channels and credits
--------------------

Each direction has the credited channels REQ, RSP, DAT and MGT, and SNP in the
coherent build. One credit is:

.. list-table::
   :header-rows: 1

   * - channel
     - one credit
     - taken by
   * - REQ
     - one header entry
     - ``RD_S``, ``RD_L``, ``WR_S``, ``WR_L``, ``ATOM``
   * - DAT
     - one 256-byte row with strobes
     - ``WR_S``, ``WR_L``, ``ATOM``
   * - RSP
     - one header entry
     - ``CPL``, ``CPL_D``, ``CPL_A``, ``SRSP``, ``GO``
   * - MGT
     - one entry
     - ``MGT``
   * - SNP
     - one header entry
     - ``SNP``

Read-completion data takes no credit, because the requester holds a read
buffer row for every outstanding tag. A message is scheduled only when its
source holds every credit it needs, and the credits are taken when it is
scheduled. The receiver frees a credit when the entry leaves its ingress
buffer.

After a link reset both sides hold zero credits. Each side sends an idle
flit as soon as it has left ``INIT``. The root sends its ``GRANT`` once it has
received an idle or protocol flit from the endpoint, so the endpoint is past
``INIT`` and takes it. The root's first protocol flit has sequence number 0
and starts with its ``GRANT``. The endpoint sends
no protocol flit before it has accepted that grant in sequence, and then sends
its own ``GRANT`` as the first message of its first protocol flit. Each side
sends its ``GRANT`` only once its ingress buffers are empty and no ``m_axi``
write from before the link reset still needs their data. An atomic's write
takes its value from the atomic unit, so it does not hold back the
``GRANT``. From then on credits
come back only in credit units: a receiver adds the modular difference between
each count and the last count it saw, from every flit that passes CRC, in or
out of sequence, after the bootstrap stage has begun. Counts start at zero
after each link reset.

Conservation. For each channel and direction, at every moment after the
bootstrap: the sender's credits, plus the messages scheduled and not yet freed
at the receiver, plus the credits freed and not yet applied at the sender,
equal the initial credits of the grant. A message received without a credit
(its ingress buffer full) is a protocol error, and so is a credit unit that
returns more credits than were taken. Dropped ``MGT`` messages (poisoned or
unknown) free their entry like any other.

Link state and link reset
-------------------------

The link state is in ``STATUS.LINK_STATE``:

.. list-table::
   :header-rows: 1

   * - value
     - state
     - what is sent
   * - 0
     - ``DOWN``: link disabled or ``pcs_link_up`` low
     - nothing
   * - 1
     - ``INIT``: init handshake
     - init flits in every slot
   * - 2
     - ``BOOT``: credit bootstrap
     - ``GRANT``, idle flits
   * - 3
     - ``CAP``: capability exchange
     - ``MGT``, idle flits
   * - 4
     - ``ACTIVE``
     - all traffic
   * - 5
     - ``RSTPREP``: reset-prepare
     - responses to earlier requests, ``MGT``, idle flits

``DOWN`` is left for ``INIT`` when ``CTRL.LINK_EN`` is set and
``pcs_link_up`` is high. In ``INIT`` the ``seen`` bit of the init flits sent
is set once an init flit has been received. ``INIT`` is left for ``BOOT``
once an init flit with ``seen`` set has been received and eight init flits
with ``seen`` set have been sent after it, so the peer sees the handshake end
even when some init flits are lost. ``BOOT`` is left for ``CAP`` once both grants have been exchanged: the
root on accepting the endpoint's grant, the endpoint on sending its own. In
``CAP`` each side reads the peer's capability vectors from index 0 until the
last flag, one request at a time, and then enters ``ACTIVE``. Every
capability request is answered in ``CAP``, ``ACTIVE`` and ``RSTPREP``, a
repeated one too (see Management messages).

The link layer takes no sequence or ack fields before ``BOOT``. Protocol
flits received in ``INIT`` are dropped.

``DOWN`` is left only after the link has been enabled and up for
``LINK_HOLD`` cycles in a row. Nothing is sent in ``DOWN`` and everything
received is dropped, so init flits of an earlier handshake still on the wire
are not taken for new ones. An init flit is taken in the link state of the
cycle in which it is checked, three cycles after its last beat on
``pcs_rx``, so one that ends in the last three cycles of ``DOWN`` is taken in
``INIT``. ``LINK_HOLD`` must exceed the round trip of the
link plus the peer's eight closing init flits.

After a side has left ``INIT``, every init flit with ``seen`` set that arrives
before the first idle or protocol flit it receives from the peer after leaving
``INIT`` is answered with one more init flit with ``seen`` set, so a peer whose closing init flits were all lost still
leaves ``INIT``.

A link reset lasts one cycle and returns the link to ``DOWN``. Its causes:

.. list-table::
   :header-rows: 1

   * - cause
     - error recorded
   * - ``pcs_link_up`` low outside ``DOWN``
     - uncorrectable ``LINK_DOWN``
   * - ``CTRL.LINK_EN`` cleared outside ``DOWN``
     - none
   * - ``CTRL.LINK_RESET`` written with 1
     - none
   * - end of a reset-prepare handshake
     - none
   * - replay retry limit reached
     - uncorrectable ``RETRY_LIMIT``
   * - init flit with ``seen`` clear received after ``INIT`` was left (the
       peer was reset)
     - correctable ``PEER_RESET``
   * - protocol error: reserved opcode, message without credit, unexpected
       ``GRANT``
     - uncorrectable ``PROTOCOL``
   * - quarantined tags reach ``QUAR_THRESH``
     - uncorrectable ``QUARANTINE``

A link reset clears the link layer, sequence numbers, the replay buffer,
credits, credit counts, unissued ingress entries and the capability vectors.
It completes every outstanding tag with SLVERR (see the link-reset flush) and
marks every completer operation in flight on ``m_axi`` dead, so its response
is dropped. Operations already issued on ``m_axi`` run to completion there,
with their write data. So does an atomic that has passed the write lane, once
its wait for earlier writes' B ends, and their responses are dropped. Other
requests that have left REQ ingress never reach ``m_axi``. CSRs, the window table and the timebase keep their
state.

Reset-prepare
~~~~~~~~~~~~~

Either side starts it by writing ``CTRL.RSTPREP`` in ``ACTIVE``. That side
enters ``RSTPREP`` and sends ``RSTPREP_REQ``. The peer enters ``RSTPREP`` on
receiving it in ``CAP``, ``ACTIVE`` or ``RSTPREP`` and sets
``STATUS.RSTPREP_RX``, so a peer still reading capability vectors leaves
``CAP`` for ``RSTPREP`` and reads no more of them. In ``RSTPREP`` new
requests from ``s_axi`` complete locally with SLVERR, outstanding requests
complete or time out, and requests from the peer are still executed. A side that has received ``RSTPREP_REQ`` sends
``RSTPREP_RSP`` once it has no outstanding tag. A repeated ``RSTPREP_REQ``
is answered again, but requests that arrive while an answer waits for tags
share that answer. The starting side repeats its ``RSTPREP_REQ`` until it is
answered (see Management messages), and takes a link reset once it has no
outstanding tag and has received ``RSTPREP_RSP``. When both sides have
started, each also answers the peer's request first, and its link reset
comes no earlier than three cycles after the first beat on ``pcs_tx`` of the
flit that carries its ``RSTPREP_RSP``. The peer then sees init flits with
``seen`` clear and takes its own link reset.

Replay
------

Protocol flits carry 12-bit sequence numbers, starting at 0 after each link
reset and wrapping at 4,096. The ack field returns the sequence number of the
last protocol flit accepted in order; it is 4,095 until one has been
accepted. The sender frees every replay entry up to the acknowledged number.

Receiver:

* A flit that fails CRC, has ``pcs_rx_err`` on either beat, breaks framing
  (a beat without ``sof`` where ``sof`` is expected, or ``sof`` where beat 1 is
  expected) or has a reserved type is bad and is dropped. Its fields are not
  used.
* A good protocol flit with the expected number is accepted and passed on.
* A good protocol flit with a number in the 2,048 below the expected one is a
  duplicate. It is dropped and counted, and an ack is sent again.
* A bad flit, or a good protocol flit with any other number (a gap), starts
  discard. Exactly one NAK is sent (the NAK bit in the next flit sent, with the
  ack field), and protocol flits are discarded until the expected number
  arrives. If discard lasts ``NAK_TIMER`` cycles, the NAK is sent again and the
  timer restarts. Bad flits during discard send no further NAK.
* The ack, NAK and credit unit of every good flit are used, accepted or not,
  once the bootstrap stage has begun.

Ack coalescing: the ack is in every flit sent. When no flit is sent for
other reasons, an idle flit is sent once ``ACK_CFG.N`` protocol flits have
been accepted since the last ack sent, or ``ACK_CFG.T`` cycles have passed since
the first accepted flit not yet acknowledged.

Sender:

* A protocol flit is stored in the replay buffer when it is sent. It counts
  against the buffer from the cycle it is scheduled, so a flit is scheduled
  only while unacknowledged plus scheduled flits stay within ``REPLAY_DEPTH``.
* On a NAK (the NAK bit of a good flit, with its ack), no new protocol flit
  is scheduled. Flits already scheduled leave at their times. The
  continuation flits of a row message are scheduled with its header. The
  replay sends every unacknowledged flit, oldest first, with the replayed bit
  set, and its
  first beat is on ``pcs_tx`` exactly ``T_REPLAY`` cycles after the last beat of
  the NAK-carrying flit on ``pcs_rx``. Replayed flits follow each other back
  to back, except for the empty flit slot of every 4,096. Flits acknowledged
  during the replay are still sent. New flits are scheduled again after the replay.
* A NAK during a replay stops the replay after the flit in progress, and the
  replay restarts from the oldest unacknowledged flit ``T_REPLAY`` cycles after
  that NAK.
* Replay timer: when the oldest unacknowledged flit has been waiting
  ``REPLAY_TIMER`` cycles since it was last sent, a replay starts as for a
  NAK, ``T_REPLAY - 3`` cycles after the timer expires.
* Retry limit: a replay that starts with the same oldest unacknowledged
  sequence number as the previous replay counts as a retry. ``RETRY_LIMIT``
  consecutive retries raise a link reset and the uncorrectable error
  ``RETRY_LIMIT``.

``T_REPLAY`` is 24 cycles. It covers three cycles to check the NAK-carrying
flit, the 14 cycles of flits already scheduled and the reading of the replay
buffer.

Further link-layer rules:

* Ack, NAK and credit unit are taken from good idle and protocol flits only,
  never from init flits.
* A NAK is ignored when, after its own ack is applied, no flit is
  unacknowledged. A flit is unacknowledged from the cycle its first beat is
  on ``pcs_tx``, and the NAK is checked three cycles after the last beat of
  the NAK-carrying flit on ``pcs_rx``. A flit that is scheduled but not yet
  begun at that check is therefore not replayed for an ignored NAK. It leaves
  once, at its time, and the receiver accepts it, because it carries the
  sequence number the receiver expects.
* The flits to replay are fixed when the first of them is read from the replay
  buffer, 17 cycles after the NAK is checked: from the oldest unacknowledged
  flit to the newest flit scheduled. If none is left then, nothing is sent and
  no replay is counted.
* Every NAK's replay starts exactly ``T_REPLAY`` cycles after it and sends at
  least its first flit, even when NAKs come closer than that.
* The replay timer counts from the first beat of the oldest unacknowledged
  flit's last transmission. It does not expire during a replay or in the 8
  cycles after it.
* The first replay with a given oldest flit is not a retry. Any ack progress
  clears the retry count.
* An idle flit is sent in every free slot while the credit counts differ from
  those last sent, an ack is due, or a NAK is pending, and after 255 cycles
  in which no flit was sent, so a credit unit lost on a quiet link is sent
  again.
* ``REPLAY_TIMER`` must exceed the round trip plus ``ACK_CFG.T``, and
  ``NAK_TIMER`` the round trip.
* ``ACK_CFG.N`` of 0 acknowledges every accepted flit. ``ACK_CFG.T`` counts
  from the cycle after the first accepted flit not yet acknowledged. During
  discard the NAK is repeated every ``NAK_TIMER`` cycles.
* On ``pcs_rx`` a beat with ``sof`` where beat 1 is expected makes the pending
  flit bad and starts a new flit. Each beat without ``sof`` where beat 0 is
  expected counts as one bad flit. Nothing is counted in ``DOWN``.
* A flit whose beat 0 is on ``pcs_rx`` in the cycle of a link reset or later
  belongs to the new link. One whose beat 0 came earlier is dropped with the
  old link and never counted.
* At a link reset a flit whose beat 0 is on ``pcs_tx`` is finished; other flits
  still in the transmit pipeline are not sent.
* After a replay of ``k`` flits with new flits waiting, the first beat of the
  first new flit follows the first beat of the last replayed flit by
  ``max(2, 13 - 2k)`` cycles. A replay of six flits or more is followed
  without a gap. A shorter one leaves ``11 - 2k`` cycles without a protocol
  flit on ``pcs_tx`` (9 for a single flit), because no new protocol flit is
  scheduled until 18 cycles after the NAK is checked and a new flit reaches ``pcs_tx`` 14 cycles after
  it is scheduled.

Slot calendar and latencies
---------------------------

Flits are scheduled in a calendar of the next 14 cycles of ``pcs_tx``. A flit
may start in any cycle that the previous flit does not occupy; under load
flits are back to back. A request of ``gsl_axi_tx`` is granted in cycle
``t`` only by placing its header in the flit whose first beat is on ``pcs_tx``
at ``t+14``, and its data in the units that follow, continuing into the next
protocol flits. Responses, management and coherence messages are placed by the
same calendar, also 14 cycles after their grant. A ``GO`` or ``SRSP`` is
taken on its port in cycle ``t`` only if the calendar can start a flit at
``t+17`` with room for it, and a snoop only if it can start one at ``t+18``.
The calendar then keeps that flit start and its room, holding back other
messages if it must. When
several sources want the same flit the sources take turns, round robin. A
source is considered only while it holds the credits its message needs, and
only if the flit is within the replay buffer limit and the per-flit caps.

Every message is placed in the flit that starts exactly 14 cycles after its
grant. Within a flit the units come in this order: the continuation of the
previous flit's data-carrying message, then messages without row data in the
order ``MGT`` or ``GRANT``, coherence messages (``GO``, ``SNP``, then
``SRSP``), completions without row data
(``CPL`` and ``CPL_A``), reads, atomics, and last at most one message with 32 data units (``WR_S``,
``WR_L`` or ``CPL_D``). A message without row data lies wholly in one flit.
The header of a row message lies in its first flit, and only its byte enable
and data units continue, into the next one or two protocol flits, which follow
back to back. When two sources want the last room in a flit they take turns.
The exception is a read request, which is never displaced by a completion with
row data. While a read waits on ``s_axi`` and a REQ credit is held, a
``CPL_D`` is placed in a flit only if the read's header units still fit after
the ``CPL_D`` header. Otherwise the ``CPL_D`` starts in the next flit. Under reads both ways each direction
carries one side's reads beside the other side's ``CPL_D`` rows, and this rule
keeps the two shares even, so neither side's reads wait on its peer's
completions.

With 256-byte remote reads both ways, or 256-byte remote writes both ways,
each completer issues at least 0.90 requests per flit time, with a local
memory latency of 200 cycles (``m_axi`` address handshake to the first R beat
or the B). A request that ``s_axi`` completes locally, such as a
coherent-flagged request in the memory build, still takes the ``s_axi`` slot of
one flit, so that flit leaves without a remote request.

Idle flits are placed only in calendar positions with no reservation: for an
ack (coalescing above), a NAK, or a credit count not yet sent. In every 4,096
flit slots one is left empty. On a NAK no new protocol flit is scheduled.

Measured figures:

.. list-table::
   :header-rows: 1

   * - figure
     - from
     - to
     - cycles
   * - write latency
     - the later of the AW handshake and the handshake of the last W beat of a
       256-byte piece on ``s_axi`` (or the AR handshake of a read), with
       credits available and no replay
     - ``pcs_tx_valid`` with ``pcs_tx_sof`` of the flit holding its header
     - exactly 14
   * - issue latency
     - the last beat on ``pcs_rx`` of the flit that holds the last unit of a
       request
     - ``m_axi_awvalid`` or ``m_axi_arvalid`` of that request, with ``m_axi``
       ready, no earlier request waiting to issue (earlier in arrival order,
       which includes an earlier request ending in the same flit), a free
       completer slot of its kind, and no hazard or atomic in progress
     - exactly 16
   * - replay latency
     - the last beat on ``pcs_rx`` of a NAK-carrying flit
     - the first beat of the first replayed flit on ``pcs_tx``
     - exactly ``T_REPLAY`` = 24
   * - credit return
     - the cycle an ingress entry is freed (``u_credit.rx_free_*`` pulse)
     - the first beat on ``pcs_tx`` of a flit whose credit unit counts it
     - at most 32
   * - GO and SRSP send latency (coherent build)
     - the handshake on ``coh_go_tx`` or ``coh_srsp_tx``, with credits, no
       replay and nothing held ahead of it in the coherence transmit path
     - ``pcs_tx_valid`` with ``pcs_tx_sof`` of the flit holding the message
     - exactly 17
   * - snoop send latency (coherent build)
     - the handshake on ``coh_snp_tx``, as above, with no GO to its line in
       the tracker
     - as above
     - exactly 18
   * - coherence delivery latency (coherent build)
     - the last beat on ``pcs_rx`` of the flit holding a ``SNP``, ``GO`` or
       ``SRSP``, with the port's earlier messages taken, nothing ahead of a
       ``GO`` or ``SRSP`` in RSP ingress, and for a snoop every GO unpacked
       before it delivered
     - ``coh_snp_rx_valid``, ``coh_go_rx_valid`` or ``coh_srsp_rx_valid``
     - exactly 10

Requester
---------

Address. Address bits 63 to 54 of an ``s_axi`` request are the destination
agent. Bits 53 to 0 are the remote address.

Accepted bursts. INCR and WRAP bursts of any legal AXI4 length and size,
narrow beats, unaligned starts and sparse strobes are carried. A burst is
split at 256-byte boundaries of the remote address into pieces, in beat
order; a WRAP burst that covers more than one row yields pieces in wrap
order. A WRAP read whose wrap boundary lies inside one row is split at the
wrap point into two pieces of that row, so each piece's beats have rising
addresses. Each piece takes one tag and travels as one request.

Local completions. These requests complete on ``s_axi`` without a message:

.. list-table::
   :header-rows: 1

   * - request
     - response
   * - ``AxBURST`` FIXED or reserved
     - SLVERR
   * - ``AWATOP`` nonzero with size other than 32 or 64 bits, ``AWLEN``
       above 0, a burst other than INCR, or an unaligned address
     - SLVERR
   * - ``AWATOP`` with a reserved encoding
     - SLVERR
   * - ``AxUSER`` coherent in the memory build
     - SLVERR
   * - link not ``ACTIVE`` (and not in link reset)
     - SLVERR
   * - ``RSTPREP`` state
     - SLVERR

A locally completed read returns zero data with its full beat count. A
locally completed write whose ``AWATOP`` is in the ``0b10xxxx`` or
``0b11xxxx`` group also returns R beats of zero data with SLVERR, ``RID =
AWID`` and ``RLAST`` on the last, as many as AXI5 gives for the inbound data:
``AWLEN+1`` beats, except an AtomicCompare, which returns ``(AWLEN+2)/2``
beats (rounded down), because its inbound data is half its outbound data.
A locally completed write has its W beats taken and discarded. A WRAP burst whose length
is not 2, 4, 8 or 16 beats completes locally with SLVERR. The beat count of a
write comes from ``AWLEN``; ``WLAST`` is not used to end a burst. Strobes
outside a beat's byte lanes are ignored, and row bytes a piece does not write
are sent as zero with their byte enables clear. A read piece whose status is
not OKAY returns zero data. Exclusive accesses
(``AxLOCK``) are carried as normal accesses and answered OKAY, never EXOKAY,
which AXI defines as exclusive failure.

Atomics. ``AWATOP`` selects AtomicStore (``0b01xxxx``), AtomicLoad
(``0b10xxxx``), AtomicSwap (``0b110000``) or AtomicCompare (``0b110001``).
AtomicStore and AtomicLoad carry all eight operations and the endianness bit.
An AtomicStore completes on B only. AtomicLoad, AtomicSwap and AtomicCompare
return one R beat with ``RID = AWID`` and ``RLAST`` set, holding the original
value in the lanes of the address, and also a B. Sizes are 4 or 8 bytes
(``AWSIZE`` 2 or 3), and for AtomicCompare 8 or 16 bytes of outbound data
(``AWSIZE`` 3 or 4). Only the single-beat form is executed. An atomic with
``AWLEN`` above 0 (a narrow multi-beat form, such as a 16-byte AtomicCompare
sent as two beats of 8 bytes) is completed locally with SLVERR and the R beat
count above. We chose this because every atomic that AXI5 allows as one beat
on a 1024-bit bus is carried, and the multi-beat forms would need the operand
gathered across beats for no gain in function.

Timing. ``s_axi`` takes one handshake per cycle on AW and W, and one AR
every two cycles, since at most one read request ends in a flit. An AR is
registered before it is offered to the calendar, so ``s_axi_arready`` is
asserted at the earliest in the cycle after ``s_axi_arvalid`` rises on an
idle AR channel. An AW is
taken into a queue when there is room. W beats are taken only for an AW
already taken, so the last W beat of a piece is always the later handshake.
That handshake, and the AR handshake of a burst's first piece, completes only
in the cycle the piece's reservation is granted, which makes the 14-cycle
figure exact. Later pieces of a multi-piece read are reserved after the AR
handshake, one per flit at most.

Tags. Each piece takes a tag from a free list and stalls at the handshake
when none is free. A tag returns to the free list when its completion has been
applied, unless it is quarantined.

Responses. R beats are rebuilt for the original burst, with the beat data in
the lanes the AXI address gives and ``RLAST`` on the burst's last beat. A
write burst gets one B with the worst status of its pieces (DECERR above
SLVERR above OKAY). A read burst's beats carry each piece's own status.
R bursts return in AR order per ``ARID`` and B in AW order per ``AWID``;
different IDs complete in any order. The R beats of one burst are not
interleaved with other bursts. An atomic's R beat and B may come in either
order.

Timeout and quarantine. A sweep visits one tag per cycle. A tag outstanding
for more than ``TAG_TIMEOUT`` cycles completes with SLVERR and is counted. The
timeout is detected between ``TAG_TIMEOUT + 1`` and ``TAG_TIMEOUT + TAGS + 5``
cycles after the piece's handshake on ``s_axi``.
It is quarantined: it stays out of the free list until its late response
arrives (dropped and counted as late) or a link reset. When
``QUAR_THRESH`` tags are quarantined, a link reset is raised.

Link-reset flush. Every outstanding tag completes with SLVERR in per-ID order,
a read with its full beat count of zero data, a write with one B per burst.
A write's B waits until its WLAST has been taken. W beats of AWs already taken
are taken and discarded, during and after the link reset. While the link
reset is being applied ``s_axi`` takes no new AW or AR.

After a link reset, every tag that was outstanding or quarantined at that
moment stays out of use for ``RESET_QUAR`` x 256 cycles, and a late response
for such a tag is dropped and recorded as ``UNEXP_CPL``. Completers drop any response older than their own
response lifetime (``RESP_LIFETIME``), so no response to a request from
before the link reset can complete a later request with the same tag, even
when only this side's link was reset. ``RESET_QUAR`` must exceed the peer's
``RESP_LIFETIME`` plus one (the completer's sweep window) plus the transit
time of the switch.

A response for a tag that is neither outstanding nor quarantined is dropped
and recorded as the uncorrectable error ``UNEXP_CPL``.

Completer
---------

Requests are taken from REQ ingress in arrival order, the order of their last
units in the unit stream. Each request is looked up in the window table:

* Window ``i`` matches when it is valid and ``BASE_i <= A <= LIMIT_i``, where
  ``A`` is the request's address with bits 7:0 cleared and both bounds are
  compared on bits 53:8. Where several windows match, the lowest index wins.
* No match: DECERR completion.
* A read without R permission, a write without W permission, an atomic
  without A permission, or a coherent request to a window with the
  non-coherent flag: SLVERR completion.

Write data of a refused write or atomic is discarded. An accepted read or write
is issued on ``m_axi`` as described under the AXI master, with ``AxADDR =
{10'b0, A}``, and its completion carries ``m_axi``'s response. Reads complete
with ``CPL_D`` once both R beats are in; writes with ``CPL`` after ``BRESP``.
A completer slot (``EXEC_OPS`` for reads, ``EXEC_OPS`` for writes) is held from
the cycle the request leaves REQ ingress until its completion is granted in
the calendar, or for a ``CPL_D`` until its row has been fetched, and a slot
released in cycle ``t`` can be taken again from cycle ``t+2``. A request
waits at the head of REQ ingress while no slot of its kind is free. Each read
slot has its own 256-byte response-data row, which holds the two R beats until
the packer fetches them.

Slot sizing. We size the slots for one request per flit (two cycles) in each
direction with a local memory latency of 200 cycles, measured from the
``m_axi`` address handshake to the first R beat or the B. A slot is held for
that latency plus about 20 cycles when its completion does not wait (222
cycles for a read and 219 for a write at 200 cycles of latency, measured by
``make perf`` in ``test_read_rate`` and ``test_write_rate``). At one request
every two cycles, 128 slots cover a hold of 256 cycles, so the full size
covers about 230 cycles of latency at the full request rate. The layout size has 64 slots of each kind, as many as a peer of
the same size has tags, so a request never waits there for a slot.

Note that when the outbound flits are full, completions wait for the
calendar, the slots are held longer, and a request can wait at the head of
REQ ingress for a slot. The rate is then set by the flit format, not by the
slots.

Responses to requests received before a link reset are dropped, and so is any
response older than the completer's response lifetime; both are counted as
dropped responses. A completion already granted in the calendar before the
link reset is lost with the replay buffer and is not counted. The age of a
response is counted in cycles from the cycle its request leaves REQ ingress
to the cycle its completion is offered. A request that issues at the 16-cycle
figure leaves REQ ingress 8 cycles before its ``ARVALID``, and a completion
that has no other completion ahead of it is offered 2 cycles after the last R
beat is taken. A sweep compares one slot per cycle against the lifetime, so
the bound is a window of ``EXEC_OPS`` cycles. With ``RESP_LIFETIME`` of 1 or
more:

* a response whose age is at most ``RESP_LIFETIME`` x 256 cycles is never
  dropped for age;
* a response whose age is ``RESP_LIFETIME`` x 256 + ``EXEC_OPS`` cycles or
  more is always dropped.

A read's status is the worse of its two R beats, and EXOKAY
counts as OKAY.

Atomics. An ``ATOM`` request with A permission and an address aligned to its
size is executed. It takes a write slot and an entry of the hazard table (32
entries, 8 in the layout size) when it leaves REQ ingress. When every entry is
taken, the atomic waits at the head of REQ ingress, so no atomic is dropped.
It runs as a locked read-modify-write on ``m_axi``: an exclusive single-beat
read and an exclusive single-beat write with the same ID.

* A write answered OKAY is an exclusive failure and restarts from the read.
* A slave that answers the exclusive read with OKAY has no exclusive support,
  and the write is then issued unlocked. In that case atomicity holds only
  among link requests.
* An AtomicCompare whose compare value differs from memory issues no write
  and completes OKAY with the original value.
* A read or write answered SLVERR or DECERR ends the atomic with SLVERR. A
  failed read is never followed by a write, so memory is not changed.

Completions: AtomicStore gets ``CPL``, the others ``CPL_A`` with the original
value. A window miss gives DECERR, also for a misaligned address. No A
permission, a misaligned address or
an ``m_axi`` error gives SLVERR as a ``CPL``.

Hazards. The hazard table holds the 256-byte row of every atomic from its
arrival until its write has completed (or it has ended without one).

* Reads, writes and atomics that arrive later and whose row is held wait at
  issue until the row is released. Requests to other rows are not held by
  the table, but writes and atomics issue in arrival order and reads issue in
  arrival order, so a request behind a waiting one waits too. An atomic
  issues when it passes the write lane into the atomic unit. It waits there
  for the B of earlier writes while later writes, and atomics to other rows,
  may reach ``m_axi`` first.
* An atomic starts its read only when every write that arrived before it has
  returned B.
* Two atomics to one row are never in flight together. The later one waits
  until the earlier one's write has completed.

The issue-latency figure does not apply while a request waits, nor to the
first request after an atomic has passed the write lane.

Ordering
--------

.. list-table::
   :header-rows: 1

   * - requests that meet
     - outcome
   * - two writes from one source to one address
     - performed in arrival order (same ``AWID`` on ``m_axi``)
   * - writes from different sources to one address
     - order free; the memory system decides
   * - a read and a write to one address, any sources
     - order free
   * - a write and a later atomic to one row
     - the atomic waits for the write's B, so it sees the write
   * - an atomic and a later request to its row, any source
     - the request waits until the atomic's write has completed, so it sees
       the atomic's result
   * - an atomic and an earlier read of its row
     - order free
   * - two atomics (for example compare-and-swaps) to one address from two
       agents
     - executed one after the other in arrival order; the second sees the
       first's result
   * - two requests with the same ``s_axi`` ID
     - responses return in request order; remote execution order is free
       unless one of the rows above applies
   * - a snoop and an earlier GO to the same line, one direction
     - the snoop is never packed before the GO, and is delivered only after it
   * - a GO and a snoop to the same line presented in the same cycle
     - the GO is taken first, since a GO and a snoop are never taken in one
       cycle
   * - two GOs, or two SRSPs, one direction
     - delivered in acceptance order
   * - two snoops to the same line, one direction
     - delivered in acceptance order
   * - two snoops to different lines, one direction
     - order free; a snoop waiting for a GO does not hold back the other
   * - a GO or SRSP and a completion, one direction
     - delivered in arrival order through RSP ingress

Resets
------

``rst`` clears everything: CSRs to their reset values, the window table
(every entry invalid), the timebase, all state. From the second cycle of
``rst`` on, and until it falls, every ready and valid output is low, ``pcs_tx_valid`` is low and ``irq``,
``err_cor`` and ``err_uncor`` are low. In the first cycle after ``rst`` falls,
``s_axi`` may take an AW or AR, which completes with SLVERR because the link
is ``DOWN``, and APB accesses work. ``rst`` must be asserted together with
the resets of the ``s_axi`` master and the ``m_axi`` slave, as the AXI4
interface reset requires.

A link reset is described above. In its cycle ``s_axi_awready`` and
``s_axi_arready`` are low. An access presented in the first cycle after it is
taken, the AW in that cycle and the AR in the next (Requester, Timing), and
completes with SLVERR because the link is not ``ACTIVE``. ``m_axi`` carries on
with operations already issued. ``pcs_tx`` finishes a flit in progress and then sends
init flits when the link is enabled and up.

A reset of one instance alone is, for its peer, a link reset caused by an init
flit with ``seen`` clear.

Errors
------

.. list-table::
   :header-rows: 1

   * - error
     - class, status bit
     - action
     - counter
   * - flit fails CRC, ``pcs_rx_err`` or framing
     - correctable ``BAD_FLIT`` (bit 0)
     - dropped, NAK
     - ``CNT_CRC_ERR``
   * - replay started (NAK or timer)
     - correctable ``REPLAY`` (bit 1)
     - replay
     - ``CNT_REPLAY``
   * - duplicate flit
     - none
     - dropped, ack
     - ``CNT_DUP``
   * - poisoned ``MGT`` received
     - correctable ``MGT_POISON`` (bit 2), advisory non-fatal
     - dropped
     - ``CNT_MGT_POISON``
   * - unknown ``MGT`` type received
     - none
     - dropped
     - ``CNT_MGT_UNKNOWN``
   * - tag timeout
     - correctable ``TIMEOUT`` (bit 3)
     - SLVERR to requester, quarantine
     - ``CNT_TIMEOUT``
   * - late response
     - correctable ``LATE_RSP`` (bit 4)
     - dropped, tag released
     - ``CNT_LATE_RSP``
   * - peer reset seen
     - correctable ``PEER_RESET`` (bit 5)
     - link reset
     - ``CNT_LINK_RESET``
   * - retry limit
     - uncorrectable ``RETRY_LIMIT`` (bit 0)
     - link reset
     - ``CNT_LINK_RESET``
   * - protocol error
     - uncorrectable ``PROTOCOL`` (bit 1)
     - link reset
     - ``CNT_LINK_RESET``
   * - unexpected completion
     - uncorrectable ``UNEXP_CPL`` (bit 2)
     - dropped
     -
   * - quarantine threshold
     - uncorrectable ``QUARANTINE`` (bit 3)
     - link reset
     - ``CNT_LINK_RESET``
   * - ``pcs_link_up`` lost
     - uncorrectable ``LINK_DOWN`` (bit 4)
     - link reset
     - ``CNT_LINK_RESET``
   * - completer response dropped (dead or too old)
     - none
     - dropped
     - ``CNT_RSP_DROP``
   * - window miss, permission refusal or misaligned atomic
     - none at this side
     - DECERR or SLVERR completion
     - ``CNT_REFUSED``
   * - coherent request to a non-coherent window (coherent build)
     - none at this side
     - SLVERR completion, ``COH_REFUSE_LOG``
     - ``CNT_REFUSED`` and ``CNT_COH_REFUSED``
   * - coherence message dropped (coherent build)
     - none
     - dropped
     - ``CNT_COH_DROP``

The first error recorded after both status registers were clear is kept in
``FIRST_ERR`` until both are clear again. Of errors recorded in the same
cycle, the uncorrectable one with the lowest bit number is kept, else the
correctable one with the lowest bit number. Status bits record every error,
masked or not; a mask affects only ``irq`` and the pulses.

Registers
---------

All registers are 32 bits at word addresses. Access types: RO read only, RW
read-write, W1C write 1 to clear, W1P write 1 for a one-cycle pulse (reads 0),
WC any write clears, whatever ``pstrb``. Unlisted bits read zero. Writes to read-only registers
and bits are ignored and complete without ``pslverr``.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ``ID``
     - RO
     - 0x47534C01
     -
   * - 0x004
     - ``BUILD``
     - RO
     - by parameters
     - [0] ``COHERENT``, [7:4] log2 ``TAGS``, [11:8] log2 ``REPLAY_DEPTH``,
       [15:12] log2 ingress depth, [23:16] ``WINDOWS``
   * - 0x008
     - ``CTRL``
     - RW, W1P
     - 0
     - [0] ``LINK_EN`` RW, [1] ``ROOT`` RW, [2] ``LINK_RESET`` W1P,
       [3] ``RSTPREP`` W1P
   * - 0x00C
     - ``AGENT``
     - RW
     - 0
     - [9:0] ``LOCAL``, this side's agent ID when root; [25:16] ``PEER``, the
       ID the root assigns to the endpoint. The root's ID in use is the value
       of ``LOCAL`` in the last cycle of ``INIT`` (0 until the first
       ``INIT``), and ``PEER`` is read when the root builds its ``GRANT`` in
       ``BOOT``. A value written later takes effect at the next bring-up.
   * - 0x010
     - ``STATUS``
     - RO
     - 0
     - [2:0] ``LINK_STATE``, [3] ``RSTPREP_RX`` (peer asked), [13:4]
       ``AGENT_ID`` in use, [14] ``TB_LOCKED``, [25:16] ``QUARANTINED`` count
   * - 0x014, 0x018
     - ``PEER_CAP0_LO``, ``_HI``
     - RO
     - 0
     - peer capability vector 0
   * - 0x01C, 0x020
     - ``PEER_CAP1_LO``, ``_HI``
     - RO
     - 0
     - peer capability vector 1
   * - 0x040
     - ``TAG_TIMEOUT``
     - RW
     - 0x00100000
     - cycles
   * - 0x044
     - ``QUAR_THRESH``
     - RW
     - 64
     - [9:0] tags
   * - 0x048
     - ``REPLAY_TIMER``
     - RW
     - 2048
     - [15:0] cycles
   * - 0x04C
     - ``RETRY_LIMIT``
     - RW
     - 4
     - [3:0] retries
   * - 0x050
     - ``NAK_TIMER``
     - RW
     - 1024
     - [15:0] cycles
   * - 0x054
     - ``ACK_CFG``
     - RW
     - 0x00002008
     - [7:0] ``N`` flits, [23:8] ``T`` cycles
   * - 0x058
     - ``RESP_LIFETIME``
     - RW
     - 1024
     - [15:0] units of 256 cycles
   * - 0x05C
     - ``RESET_QUAR``
     - RW
     - 2048
     - [15:0] units of 256 cycles
   * - 0x060
     - ``TB_INCR_NS``
     - RW
     - 2
     - [7:0] nanoseconds added per cycle
   * - 0x064
     - ``TB_INCR_FRAC``
     - RW
     - 0x80000000
     - fraction added per cycle
   * - 0x068
     - ``TSYNC_CFG``
     - RW
     - 0x0000006E
     - [4:0] ``K`` (exchange every 2^K cycles), [9:5] ``J`` (rate baseline
       2^J exchanges), [10] ``EN``
   * - 0x06C
     - ``LINK_HOLD``
     - RW
     - 1024
     - [15:0] cycles in ``DOWN`` before ``INIT``
   * - 0x080
     - ``ERR_COR_STATUS``
     - W1C
     - 0
     - correctable errors, bits as in the error table
   * - 0x084
     - ``ERR_COR_MASK``
     - RW
     - 0
     - 1 masks ``irq`` and ``err_cor`` for the bit
   * - 0x088
     - ``ERR_UNCOR_STATUS``
     - W1C
     - 0
     - uncorrectable errors
   * - 0x08C
     - ``ERR_UNCOR_MASK``
     - RW
     - 0
     - 1 masks ``irq`` and ``err_uncor`` for the bit
   * - 0x090
     - ``FIRST_ERR``
     - RO
     - 0
     - [31] valid, [8] uncorrectable, [4:0] bit number
   * - 0x0A0
     - ``ATOM_STATUS``
     - RO
     - by parameters
     - [5:0] hazard table entries in use, [8] table full, [21:16] table size
   * - 0x0A4
     - ``ATOM_PEAK``
     - WC
     - 0
     - [5:0] highest count of entries in use since reset or the last write
   * - 0x0B0
     - ``TB_FRAC``
     - RO
     - 0
     - timebase fraction. A read also copies the nanoseconds into
       ``TB_NS_LO`` and ``TB_NS_HI``, so reading the three in this order
       gives one time.
   * - 0x0B4, 0x0B8
     - ``TB_NS_LO``, ``_HI``
     - RO
     - 0
     - nanoseconds copied by the last read of ``TB_FRAC``
   * - 0x0BC
     - ``TSYNC_INCR_NS``
     - RO
     - 2
     - [7:0] nanoseconds of the increment in use
   * - 0x0C0
     - ``TSYNC_INCR_FRAC``
     - RO
     - 0x80000000
     - fraction of the increment in use
   * - 0x0C4
     - ``TSYNC_OFFSET``
     - RO
     - 0
     - offset of the last completed exchange in units of 2^-16 ns, signed,
       saturated
   * - 0x0C8
     - ``TSYNC_STATUS``
     - RO
     - 0
     - [7:0] exchange number of the last request (at the root, of the last
       request answered), [8] exchange open, [9] locked, [11:10] rate updates
       since the start (0 to 2)
   * - 0x0D0
     - ``COH_STATUS``
     - RO
     - 0
     - coherent build: [6:0] GOs in the transmit tracker, [11:8] snoops in
       the transmit pool, [22:16] snoops in SNP ingress
   * - 0x0D4
     - ``COH_SNP_CREDIT``
     - RO
     - 0
     - coherent build: [8:0] SNP credits held for sending, [24:16] GOs
       unpacked and not yet delivered on ``coh_go_rx``
   * - 0x0D8
     - ``COH_REFUSE_LOG``
     - WC
     - 0
     - coherent build: the first coherent request refused for a non-coherent
       window since the last write. [31] valid, [25:16] source agent. Any
       write clears it and ``COH_REFUSE_ADDR``.
   * - 0x0DC
     - ``COH_REFUSE_ADDR``
     - RO
     - 0
     - coherent build: address bits 39 to 8 of that request
   * - 0x100 to 0x134
     - counters
     - WC
     - 0
     - 32 bits, wrapping: 0x100 ``CNT_FLIT_TX``, 0x104 ``CNT_FLIT_RX``
       (accepted), 0x108 ``CNT_CRC_ERR``, 0x10C ``CNT_NAK_TX``, 0x110
       ``CNT_REPLAY``, 0x114 ``CNT_DUP``, 0x118 ``CNT_TIMEOUT``, 0x11C
       ``CNT_LATE_RSP``, 0x120 ``CNT_MGT_POISON``, 0x124 ``CNT_MGT_UNKNOWN``,
       0x128 ``CNT_CREDIT_STALL``, 0x12C ``CNT_LINK_RESET`` (every link
       reset, whatever its cause), 0x130
       ``CNT_RSP_DROP``, 0x134 ``CNT_REFUSED``
   * - 0x140 to 0x14C
     - atomic counters
     - WC
     - 0
     - 32 bits, wrapping: 0x140 ``CNT_ATOM_DONE`` (completed OKAY), 0x144
       ``CNT_ATOM_RETRY`` (exclusive failures), 0x148 ``CNT_ATOM_ERR``
       (ended by an ``m_axi`` error), 0x14C ``CNT_ATOM_WAIT`` (cycles in which
       the head of the read or write issue queue waited on the hazard table)
   * - 0x150 to 0x15C
     - time-sync counters
     - WC
     - 0
     - 32 bits, wrapping: 0x150 ``CNT_TSYNC_DONE`` (endpoint: exchanges
       completed; root: responses granted), 0x154 ``CNT_TSYNC_LOST``, 0x158
       ``CNT_TSYNC_STALE``, 0x15C ``CNT_TSYNC_UNLOCK`` (``tb_locked`` cleared
       by an offset)
   * - 0x160 to 0x16C
     - coherence counters
     - WC
     - 0
     - coherent build, 32 bits, wrapping: 0x160 ``CNT_GO_TX`` (GOs granted in
       the calendar), 0x164 ``CNT_SNP_HELD`` (snoops that waited for an
       earlier GO to their line), 0x168 ``CNT_COH_DROP``, 0x16C
       ``CNT_COH_REFUSED``
   * - 0x200
     - ``WIN_INDEX``
     - RW
     - 0
     - [5:0] entry selected
   * - 0x204, 0x208
     - ``WIN_BASE_LO``, ``_HI``
     - RW
     - 0
     - base address bits 31:8 in [31:8] of ``_LO``; bits 53:32 in [21:0] of
       ``_HI``
   * - 0x20C, 0x210
     - ``WIN_LIMIT_LO``, ``_HI``
     - RW
     - 0
     - limit address, as the base
   * - 0x214
     - ``WIN_CTRL``
     - RW
     - 0
     - [0] valid, [1] R, [2] W, [3] A (atomics), [4] non-coherent. A write
       stores base, limit and this word into entry ``WIN_INDEX``. Requests
       that leave REQ ingress from the cycle after its ``pready`` see the new
       entry, and earlier ones the old.

Writes to ``WIN_BASE_*`` and ``WIN_LIMIT_*`` go to staging registers. A
write to ``WIN_CTRL`` stores the staged base and limit with the written
control bits into entry ``WIN_INDEX``. With ``WIN_INDEX`` beyond the table
it returns ``pslverr`` and stores nothing, and a write whose ``pstrb[0]`` is
clear stores nothing either. Reads of ``WIN_BASE_*``, ``WIN_LIMIT_*`` and
``WIN_CTRL`` return the stored entry ``WIN_INDEX``, not the staging
registers, and read zero when ``WIN_INDEX`` is beyond the table.

In the memory build 0x0D0 to 0x0DC and 0x160 to 0x16C have no register.
``CNT_CREDIT_STALL`` counts cycles in which a source waited only for a
credit. ``CNT_FLIT_TX`` counts every flit sent, replays included.

The C header ``include/gsl_regs.h`` gives these offsets and fields.

Timebase
--------

The timebase is 64 bits of nanoseconds and 32 bits of fraction, so a time is
a 96-bit count of 2^-32 ns. It is the value on ``tb_ns`` and ``tb_frac``, and
"the time at a beat" is that value in the cycle the beat is on the pins.
``rst`` clears it. The first three rising edges of ``clk`` with ``rst`` low
leave it at zero, because the adder is pipelined, and the fourth and every
later edge add the increment. The root's
increment is ``{TB_INCR_NS, TB_INCR_FRAC}`` (2.5 ns by default), and its
timebase runs free. The endpoint starts from the same increment and corrects
its offset and rate from time-sync exchanges. A link reset keeps the time and
the endpoint's corrected increment, which is reloaded only when
``TB_INCR_NS`` or ``TB_INCR_FRAC`` changes value.

Exchanges
~~~~~~~~~

The endpoint runs exchanges while ``TSYNC_CFG.EN`` is set, ``CTRL.ROOT`` is
clear and the link is ``ACTIVE``. We call the first cycle in which all three
hold a start. The endpoint offers a ``TSYNC_REQ`` in that cycle and then once
per interval of its own cycles. The interval is 2^(K+J) cycles until two rate
updates have been made since the start, and 2^K cycles after that. Each
request carries an exchange number in the ``index`` field, one more than the
previous request's (8 bits, wrapping). A link reset and ``rst`` set the
number to zero, so the first request after them is number 1. Four times are taken:

* ``t1``: the endpoint's time at the first beat of the request's flit on
  ``pcs_tx``.
* ``t2``: the root's time at the last beat of that flit on ``pcs_rx``.
* ``t3``: the root's time at the first beat of its ``TSYNC_RSP``'s flit on
  ``pcs_tx``, written into the message when the flit is built.
* ``t4``: the endpoint's time at the last beat of that flit on ``pcs_rx``.

The root answers every ``TSYNC_REQ`` with a ``TSYNC_RSP`` that has the same
exchange number and carries ``t2`` and ``t3``. A request that arrives while
the root is still answering the previous one is dropped. The root never
changes its own time, and its ``tb_locked`` stays low.

Correction
~~~~~~~~~~

When the response to the open exchange arrives, the endpoint computes, in
96-bit two's complement,

``offset = (t2 + t3 - t1 - t4) >>> 1``

(an arithmetic shift, so the result is rounded down). One cycle then adds
``increment + offset`` instead of the increment. The value on ``tb_ns`` and
``tb_frac`` 44 cycles after the last beat of the response is the first that
includes the offset, unless other management messages wait ahead of the
response in the receive queue. The increment used in that cycle is already the new one
when the exchange ends a rate window.

The rate is measured over windows. The first exchange completed after a
start opens a window, with a sum of zero and a tick count of zero. Every
interval tick adds one to the count. Every later completed exchange adds its
offset to the sum, and if the count then equals the window length (1 before
the second rate update, 2^J after it), the increment becomes
``increment + (sum >>> (K+J))`` and a new window opens at this exchange. A
window whose closing exchange, the one that would end it, is lost closes, and
the next completed exchange opens a new one. An exchange lost inside a window
only leaves its offset out of the sum. The two start-up windows and every later window each span
2^(K+J) cycles, so the rate is always a shift of the drift over that span.

``tb_locked`` is set after three completed exchanges in a row whose offset
lies strictly between minus and plus the increment. It is cleared by an
exchange outside that range, a link reset, ``rst`` or the end of the
conditions for running exchanges.

Lost and stale messages
~~~~~~~~~~~~~~~~~~~~~~~

* A time-sync message in a replayed flit is ignored, so its exchange is
  lost. Poisoned messages are dropped as any other management message.
* An exchange still open at the next interval tick is abandoned, counted in
  ``CNT_TSYNC_LOST``, and the tick sends a new request.
* A ``TSYNC_RSP`` whose number is not the open exchange's, or that arrives
  with no exchange open, is ignored and counted in ``CNT_TSYNC_STALE``. So is
  a ``TSYNC_REQ`` at the endpoint, a ``TSYNC_RSP`` at the root and a request
  dropped by a busy root.
* A link reset, ``rst`` or the end of the conditions above abandons an open
  exchange and closes the window. The next start runs the start-up intervals
  again.

K and J come from ``TSYNC_CFG``. Values of K above 24 act as 24 and values
of J above 7 act as 7. 2^K must exceed the round trip of an exchange (about
twice the one-way delay plus 100 cycles), or every exchange is lost.

Agreement
~~~~~~~~~

The timebases of the two ends agree within one cycle (2.5 ns at the default
increment) after three exchanges, with symmetric path delays of 100 to 5,000
cycles and clocks 100 ppm apart. Agreement is measured against simulation
time, interpolating each timebase linearly between its own clock edges.

We chose K = 14 and J = 3 with the numerical model of the loop (``make
test``, ``dv/model/test_timemodel.py``). It runs the exact arithmetic above
on both clocks and checks every instant after the third exchange. Its worst
disagreement is 0.60 cycle over one-way delays of 100, 300, 1,000, 2,500 and
5,000 cycles, clocks 100 ppm fast and slow and eight start phases. Most of it
is the half cycle by which each receive stamp can round. On the same grid
J = 2 gives 0.70 cycle, and J = 0 (rate over one interval) gives 1.59
cycles.

Coherent-attach build
---------------------

The local agent hands messages for the peer to the ``coh_*_tx`` channels, and
the port delivers the peer's on ``coh_*_rx``. Snoops ride the SNP channel
with their own credits and ingress queue, so a snoop never waits behind
requests that may themselves wait for snoops. GOs and snoop responses ride
RSP and share RSP ingress with completions. Every header carries this side's
agent ID as source and the port's ``agent`` as destination. On receipt
``agent`` is the message's source.

Sending:

* Every GO accepted on ``coh_go_tx`` is held in the transmit GO tracker until
  it is granted in the calendar. The tracker has 64 entries (16 at the layout
  size), and ``coh_go_tx_ready`` is low while it is full. GOs leave in
  acceptance order.
* A snoop accepted on ``coh_snp_tx`` is not offered to the calendar while the
  tracker holds a GO to the same line accepted before it or in the same
  cycle. Snoops wait in a pool of 8 (4 at the layout size), and
  ``coh_snp_tx_ready`` is low while it is full. The oldest snoop that no GO
  holds back goes first, so a snoop held by one line does not hold back
  snoops to other lines, and snoops to one line keep their order.
* Snoop responses wait in a queue of two and leave in acceptance order.
* While messages are sent, ``coh_go_tx_ready`` and ``coh_srsp_tx_ready`` are
  high only in a cycle ``t`` in which a flit can start at ``t+17``, and
  ``coh_snp_tx_ready`` only in one in which a flit can start at ``t+18``
  (Slot calendar and latencies). Under back-to-back flits this is every
  other cycle, the GO and SRSP ready in one and the snoop ready in the
  other. A ``GO`` or ``SRSP`` that waits on its port while the link is quiet
  is taken in the next cycle.
* A ``GO`` and a snoop are never taken in one cycle. ``coh_snp_tx_ready`` is
  low while ``coh_go_tx_valid`` is high with the snoop's line, so a GO
  presented no later than a snoop to its line is taken first.
* One flit carries at most one ``GO``, one ``SNP`` and one ``SRSP`` from the
  port, in that order. Each leaves as soon as its own credits allow, so no
  coherence message waits on another one's credits. Full rate is one of each
  kind per flit.

Receiving:

* Each snoop records the number of GOs unpacked before it in the unit stream
  (a GO earlier in the same flit included) and is delivered on
  ``coh_snp_rx`` only after that many GOs have been delivered on
  ``coh_go_rx``. Snoops are delivered in arrival order.
* GOs and SRSPs are delivered in arrival order, in the order of RSP ingress,
  where a GO or SRSP at the head holds back the completions behind it until
  the port takes it.
* Each ``coh_*_rx`` channel has an output stage of two messages. A message
  leaves its ingress queue, and its credit is freed, when it enters the
  stage, so up to two GOs, two SRSPs and two snoops per direction can wait on
  the port beyond what the credits cover. ``COH_SNP_CREDIT`` counts GOs in
  the stage as not yet delivered.
* The local agent must accept ``coh_go_rx`` and ``coh_srsp_rx`` without
  waiting on link traffic.

Link state and resets:

* ``coh_*_tx_ready`` is low while ``rst`` is asserted and in the cycle of a
  link reset, and ``coh_*_rx_valid`` is low from the second cycle of ``rst``
  and in the cycle of a link reset. A message presented in the first cycle
  after either reset is taken and, the link being ``DOWN``, dropped and
  counted.
* Messages are sent only in ``ACTIVE`` and ``RSTPREP`` and only when the
  peer's capability vector 1 has bit 2 (snoop channel) set. A message
  presented at any other time is accepted, dropped and counted in
  ``CNT_COH_DROP``, so the agent never hangs on a dead link.
* A link reset drops every coherence message this side holds: GOs in the
  tracker, snoops in the pool, SRSPs not yet granted, snoops in SNP ingress,
  and GOs and SRSPs in RSP ingress or waiting on ``coh_*_rx``. Their number
  is added to ``CNT_COH_DROP`` one cycle after the link reset. Messages
  already granted in the calendar or on the wire are lost with the replay
  buffer and are not counted. Nothing is replayed across a link reset, and
  the GO counts of the receiver start again at zero. The agent learns of the
  loss from ``STATUS.LINK_STATE`` and the counter.
* ``rst`` clears all of this, counters included.

In the memory build a request with ``AxUSER`` set completes with SLVERR, and
the coherence port is inactive. In both builds a coherent request to a window
marked non-coherent gets an SLVERR completion. The coherent build also logs
the first such request in ``COH_REFUSE_LOG`` and counts it in
``CNT_COH_REFUSED``.
