Niverville-TOE interface
========================

The engine has one clock (``clk``, 320 MHz) and one active-low asynchronous
reset (``rst_n``). It has five ports: a receive stream from the MAC, a
transmit stream to the MAC, an AXI4-Lite register port, and one AXI4 master
to host memory. All multi-byte fields in host memory are little-endian. All
multi-byte fields on the wire are big-endian (network order).

``rst_n`` is asserted asynchronously. Its release must be synchronous to
``clk`` (the chip's reset synchronizer lies outside the engine) and reach the
port within the input delays of every port, 20 ps to 625 ps after the clock
edge at the driving register.

Streams
-------

Both streams are AXI4-Stream with 1,024-bit data (128 bytes a beat). A frame
starts at byte lane 0 of its first beat, byte *n* of a beat is
``tdata[8n+7:8n]``, and ``tkeep`` is all ones on every beat but the last,
where it is a contiguous run from lane 0. Frames carry no FCS and no preamble.

.. list-table:: Receive stream
   :header-rows: 1

   * - Signal
     - Dir
     - Meaning
   * - ``rx_tvalid``, ``rx_tready``
     - in, out
     - ``rx_tready`` is high except in reset and until ``STATUS.init_done``.
       The MAC is never back-pressured otherwise. A frame that does not fit
       is dropped whole and counted.
   * - ``rx_tdata[1023:0]``, ``rx_tkeep[127:0]``, ``rx_tlast``
     - in
     - frame data
   * - ``rx_tuser``
     - in
     - MAC bad-frame flag, sampled on the last beat only

.. list-table:: Transmit stream
   :header-rows: 1

   * - Signal
     - Dir
     - Meaning
   * - ``tx_tvalid``, ``tx_tready``
     - out, in
     - ``tx_tready`` may be low at any time. The MAC pads short frames and
       appends the FCS.
   * - ``tx_tdata``, ``tx_tkeep``, ``tx_tlast``
     - out
     - frame data

Wire format
-----------

Every frame is Ethernet II, then zero, one or two VLAN tags (TPID 0x8100 or
0x88A8, in any order), then IPv4, then UDP, then the transport header.

Received frames are accepted with:

- IPv4 version 4, IHL 5 to 15 (options are skipped, not checked), total
  length at least IHL × 4 + 8 + the transport header, and no more than the
  frame bytes after the Ethernet header and tags (padding after the IPv4
  datagram is ignored).
- A correct IPv4 header checksum over the IHL × 4 bytes.
- No fragment (MF clear and fragment offset zero) and protocol 17.
- UDP destination port equal to ``UDP_PORT`` and UDP length equal to the
  IPv4 total length minus IHL × 4. The UDP checksum is not checked.
- A known opcode, a transport header that fits the UDP payload, and for an
  ACK a UDP payload of exactly 24 bytes.

The MAC addresses, IPv4 addresses and UDP source port of a received frame
are not checked. Steering frames to this engine is the MAC's job.

Transmitted frames use destination MAC ``GW_MAC`` (the next hop), source MAC
``LOCAL_MAC``, no VLAN tag, EtherType 0x0800, IPv4 with IHL 5, DSCP/ECN 0,
identification 0, DF set, TTL 64, protocol 17, source ``LOCAL_IP``,
destination the QP's peer IP, and a correct header checksum. The UDP source
port is 0xC000 + QPN (path entropy per QP), the destination port is
``UDP_PORT`` and the UDP checksum is zero.

Transport header
~~~~~~~~~~~~~~~~

.. list-table:: Data header (16 bytes)
   :header-rows: 1

   * - Bytes
     - Field
     - Meaning
   * - 0
     - opcode
     - 0x01 FIRST, 0x02 MIDDLE, 0x03 LAST, 0x04 ONLY
   * - 1 to 3
     - dest QPN
     - 24 bits, QPN at the receiver
   * - 4
     - reserved
     - sent as zero, ignored
   * - 5 to 7
     - PSN
     - 24-bit packet sequence number
   * - 8 to 9
     - message number
     - 16-bit message sequence number of the QP, from 0 after open
   * - 10 to 11
     - reserved
     - sent as zero, ignored
   * - 12 to 15
     - offset
     - byte offset of the payload in the message

.. list-table:: ACK header (24 bytes)
   :header-rows: 1

   * - Bytes
     - Field
     - Meaning
   * - 0
     - opcode
     - 0x10 ACK
   * - 1 to 3
     - dest QPN
     - QPN at the data sender
   * - 4
     - reserved
     -
   * - 5 to 7
     - cumulative PSN
     - receiver's next expected PSN (every lower PSN has arrived)
   * - 8 to 9
     - confirmed count
     - number of messages, modulo 2^16, that reached their completion point
   * - 10 to 12
     - reserved
     -
   * - 13 to 15
     - highest PSN
     - highest PSN that has arrived, cumulative − 1 when none above it
   * - 16 to 23
     - SACK map
     - bit *i* (bit 0 is the least significant bit of byte 23) set means PSN
       cumulative + 1 + *i* has arrived

A message of *L* bytes on a QP with MTU *M* takes max(1, ceil(*L*/*M*))
packets with consecutive PSNs. Every packet but the last carries exactly *M*
bytes. A single-packet message is ONLY, otherwise FIRST, MIDDLE..., LAST. A
zero-length message is one ONLY packet with no payload. The data payload
follows the header and its length is the UDP length minus 8 minus 16.

Host memory
-----------

.. list-table:: Work entry (64 bytes, SQ and RQ)
   :header-rows: 1

   * - Bytes
     - Field
   * - 0 to 7
     - wr_id, returned in the completion
   * - 8 to 15
     - buffer address, any byte alignment
   * - 16 to 19
     - length in bytes
   * - 20 to 63
     - reserved, ignored

.. list-table:: Completion entry (32 bytes)
   :header-rows: 1

   * - Bytes
     - Field
   * - 0 to 7
     - wr_id
   * - 8 to 11
     - byte count: the posted length for a send, the received message length
       for a receive, zero for a FLUSHED receive
   * - 12 to 13
     - work-entry index (16-bit ring index)
   * - 14 to 15
     - QPN
   * - 16
     - status: 0 OK, 1 LENGTH_ERROR, 2 RETRY_EXCEEDED, 3 DMA_ERROR, 4 FLUSHED
   * - 17
     - bit 0 set for a receive completion
   * - 18 to 30
     - zero
   * - 31
     - bit 0 phase, other bits zero

A ring of 2^*n* entries lives at a base address aligned to its size in
bytes. Ring indices are 16-bit free-running counters, so entry *i* is at
base + (*i* mod 2^*n*) × entry size. A work queue holds at most 2^*n*
entries (producer − consumer ≤ 2^*n*), with *n* from 1 to 15.

The engine writes completion *k* of a CQ at slot *k* mod 2^*n* with phase
bit 1 on the first pass over the ring, 0 on the second, and so on. Software
clears the ring before ``CQ_CMD``, polls the phase bit of the next slot, and
returns slots by writing its consumer index to ``CQ_DOORBELL``. When the ring
is full (producer − consumer = 2^*n*) a new completion is dropped, the CQ's
overrun flag is set and ``HI_CQ_OVERRUN`` counts it.

A completion write that gets an error response is written again to the same
slot. While a rewrite is unanswered, the ring's later writes wait for its
response. When the rewrite fails too, the ring enters error: ``CQ_STAT`` bit 1
is set and ``CQ_ERR_INDEX`` holds the index of that slot. A later failure
leaves the index as it is. From then on the engine starts no write to the ring,
neither for new completions nor for rewrites still pending, and the producer
index in ``CQ_STAT`` stops. Every completion not written for this reason
counts once in ``HI_CQ_ERROR``. A completion whose write had started does not
count, whatever its response, and writes started before the error response
arrived may still complete. Software stops polling at ``CQ_ERR_INDEX``, resets
the QPs that complete on the ring and sets the ring up again with ``CQ_CMD``,
which clears the error flag, the index and the overrun flag. A ring error
changes no QP state.

The engine reads a work entry after its doorbell and keeps its wr_id and
length. A drain reads the wr_id again for the entries it completes, so
software must not change an entry until its completion has been polled.

AXI4 master
-----------

.. list-table::
   :header-rows: 1

   * - Item
     - Rule
   * - Data width
     - 1,024 bits, every burst has AxSIZE 7 (128 bytes) and AxBURST INCR
   * - Address
     - aligned to 128 bytes; partial first and last beats of a write use
       WSTRB, partial read beats are discarded
   * - Bursts
     - 1 to 32 beats, never across a 4 KB boundary
   * - ``m_axi_rready``, ``m_axi_bready``
     - low in reset and in the first cycle after it, high from then on, because
       every reader reserves room before it issues
   * - Ordering
     - reads and writes are not ordered against each other; writes on one
       ID complete in order, reads on different IDs may return in any order
   * - Responses
     - any response other than OKAY is an error (see QP lifecycle)

.. list-table:: AXI ID map
   :header-rows: 1

   * - IDs
     - Use
   * - reads 0x00 to 0x21
     - payload reads of the packet generator, one ID per outstanding read
       (0x00 to 0x1F new data, 0x20 and 0x21 retransmits). A read that
       crosses a 4 KB boundary of host memory is two bursts on its ID.
   * - read 0x30
     - work-entry fetch
   * - read 0x31
     - wr_id read-back for completions written by a drain
   * - write 0x00
     - receive payload writes
   * - write 0x30
     - completion writes, up to four entries of consecutive slots a beat

Register port
-------------

The AXI4-Lite port has 32-bit data and a 16-bit byte address. Only full
32-bit aligned accesses are defined; WSTRB is ignored. A read or write of an
unmapped address returns SLVERR and has no effect. A write to a read-only
register returns SLVERR. Writes and reads are served one at a time, each in
a few cycles. The values below are the reset values.

While ``rst_n`` is low, every ready of the engine is low (``s_axil_awready``,
``s_axil_wready``, ``s_axil_arready``, ``m_axi_rready``, ``m_axi_bready`` and
``rx_tready``), so an access offered in reset waits. The register port first
takes an access in the second cycle after reset, that is at the second rising
clock edge with ``rst_n`` high, and answers it while the units still clear
their tables.

The register table is given in ``sw/nv_regs.csv`` and generated into the C
header ``sw/nv_regs.h`` and the package ``rtl/nv_regs_pkg.sv``. A read of a
write-only register returns zero with OKAY.

.. list-table:: Global registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Meaning
   * - 0x000
     - ID
     - RO
     - 0x4E560100
     - block identifier and version
   * - 0x004
     - STATUS
     - RO
     - 0
     - bit 0 init_done: the per-QP tables are cleared
   * - 0x010, 0x014
     - LOCAL_MAC_LO, LOCAL_MAC_HI
     - RW
     - 0
     - source MAC, bits 31:0 and 47:32
   * - 0x018, 0x01C
     - GW_MAC_LO, GW_MAC_HI
     - RW
     - 0
     - destination MAC of every transmitted frame
   * - 0x020
     - LOCAL_IP
     - RW
     - 0
     - IPv4 source address
   * - 0x024
     - UDP_PORT
     - RW
     - 0x4E56
     - transport UDP port, bits 15:0
   * - 0x028
     - TIMER_DIV
     - RW
     - 320
     - clock cycles a timer tick, bits 15:0, at least 16
   * - 0x02C
     - TIMEOUT_BASE
     - RW
     - 128
     - first retransmission timeout in ticks, bits 15:0, 1 to 32,767
   * - 0x030
     - RETRY_LIMIT
     - RW
     - 7
     - timeouts without progress before the QP fails, bits 3:0
   * - 0x034
     - ACK_COALESCE
     - RW
     - 4
     - accepted in-order packets an ACK, bits 7:0, 1 to 255
   * - 0x038
     - DUP_THRESH
     - RW
     - 3
     - higher PSNs acknowledged before a hole is resent, bits 6:0, 1 to 63
   * - 0x03C
     - QP_CAP
     - RW
     - 1024
     - event entries a QP may hold for network events, bits 15:0

Configuration registers must be written before any QP is opened and left
alone while QPs are open.

.. list-table:: QP setup and commands
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Meaning
   * - 0x100, 0x104
     - QP_SQ_BASE_LO, _HI
     - RW
     - send ring base
   * - 0x108, 0x10C
     - QP_RQ_BASE_LO, _HI
     - RW
     - receive ring base
   * - 0x110
     - QP_RING_LOG
     - RW
     - bits 3:0 log2 of the SQ size, bits 11:8 log2 of the RQ size
   * - 0x114
     - QP_PEER_QPN
     - RW
     - bits 23:0
   * - 0x118
     - QP_PEER_IP
     - RW
     - peer IPv4 address
   * - 0x11C
     - QP_MTU_LOG
     - RW
     - bits 3:0, 8 to 12 (MTU 256 to 4,096 bytes)
   * - 0x120
     - QP_SQ_PSN
     - RW
     - first PSN sent, bits 23:0
   * - 0x124
     - QP_RQ_PSN
     - RW
     - first PSN expected, bits 23:0
   * - 0x128
     - QP_CQ
     - RW
     - bits 7:0 send CQ, bits 23:16 receive CQ
   * - 0x12C
     - QP_CMD
     - WO
     - bits 15:0 QPN, bits 31:28 command: 1 open with the setup registers
       above, 2 reset
   * - 0x130
     - QP_CMD_STATUS
     - RO
     - bit 0 last command accepted, bit 1 last command refused
   * - 0x134
     - QP_STAT_SEL
     - WO
     - bits 15:0 QPN whose state QP_STAT shows
   * - 0x138
     - QP_STAT
     - RO
     - bits 1:0 state (0 reset, 1 ready, 2 draining, 3 error), bits 6:4
       status that sent it to error (2 RETRY_EXCEEDED, 3 DMA_ERROR)

The write response of ``QP_CMD`` is returned after the command has been
accepted or refused, so ``QP_CMD_STATUS`` read after it gives the result.
The engine has 4,096 QPs (256 at the layout size). ``QP_STAT`` reads zero
while ``QP_STAT_SEL`` holds a QPN past the last.

.. list-table:: Completion rings
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Meaning
   * - 0x180, 0x184
     - CQ_BASE_LO, _HI
     - RW
     - ring base
   * - 0x188
     - CQ_LOG
     - RW
     - bits 3:0 log2 of the ring size, 1 to 15
   * - 0x18C
     - CQ_CMD
     - WO
     - bits 7:0 CQ: takes the base and size above, clears its indices, its
       overrun and error flags and its error index, phase 1
   * - 0x190
     - CQ_STAT_SEL
     - WO
     - bits 7:0 CQ whose state CQ_STAT and CQ_ERR_INDEX show
   * - 0x194
     - CQ_STAT
     - RO
     - bit 0 overrun, bit 1 error (a rewrite failed), bits 31:16 producer
       index
   * - 0x198
     - CQ_ERR_INDEX
     - RO
     - bits 15:0 ring index of the first slot whose rewrite failed, zero
       while CQ_STAT bit 1 is clear

A CQ must be set up before a QP that names it is opened. The engine has 256
CQs (16 at the layout size). A qp_open whose ``QP_CQ`` names a CQ past the
last and a ``CQ_CMD`` for one are refused and counted in HI_CMD_REFUSED, and
a ``CQ_DOORBELL`` for one is ignored and counted in HI_DB_IGNORED.
``CQ_STAT_SEL`` takes its value modulo the number of CQs.

.. list-table:: Doorbells
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Meaning
   * - 0x200
     - SQ_DOORBELL
     - WO
     - bits 27:16 QPN, bits 15:0 new SQ producer index
   * - 0x204
     - RQ_DOORBELL
     - WO
     - bits 27:16 QPN, bits 15:0 new RQ producer index
   * - 0x208
     - CQ_DOORBELL
     - WO
     - bits 23:16 CQ, bits 15:0 new consumer index

.. list-table:: Counters (RO, 32-bit, wrapping, cleared by reset)
   :header-rows: 1

   * - Offset
     - Name
     - Counts
   * - 0x400
     - RX_FRAMES
     - frames accepted by the parser
   * - 0x404
     - RX_BAD_FLAG
     - frames with the MAC bad flag
   * - 0x408
     - RX_MALFORMED
     - frames failing a wire-format check
   * - 0x40C
     - RX_UNKNOWN_QP
     - frames for a QPN out of range or a QP not ready
   * - 0x410
     - RX_NO_CREDIT
     - frames dropped for want of an event credit
   * - 0x414
     - RX_FIFO_FULL
     - frames dropped for want of frame FIFO room
   * - 0x418
     - PL_ACCEPTED
     - data packets written
   * - 0x41C
     - PL_DUPLICATE
     - duplicate data packets
   * - 0x420
     - PL_OUT_OF_WINDOW
     - data packets beyond the receive window
   * - 0x424
     - PL_NO_BUFFER
     - data packets with no posted receive entry
   * - 0x428
     - PL_LENGTH_ERROR
     - data packets past the end of their receive buffer
   * - 0x42C
     - PL_COMPLETE_SKIPPED
     - RX_COMPLETE events skipped for want of a credit
   * - 0x430
     - PP_EVENTS
     - events processed by the protocol pipeline
   * - 0x434
     - PP_ACK_IGNORED
     - ACKs outside [snd_una, snd_nxt]
   * - 0x438
     - PP_STALE_TIMEOUT
     - timeouts with an old generation
   * - 0x43C
     - PP_NOT_READY
     - events discarded for a QP not ready
   * - 0x440
     - PP_TIMEOUTS
     - timeouts acted on
   * - 0x444
     - PP_RETX_REQ
     - retransmit requests
   * - 0x448
     - TX_DATA_PKTS
     - new data packets sent
   * - 0x44C
     - TX_RETX_PKTS
     - data packets resent
   * - 0x450
     - TX_ACK_PKTS
     - ACK frames sent
   * - 0x454
     - TX_RETX_DROPPED
     - resend requests dropped at issue
   * - 0x458
     - HI_DB_IGNORED
     - doorbells ignored
   * - 0x45C
     - HI_CQ_OVERRUN
     - completions dropped on a full ring
   * - 0x460
     - HI_AXI_ERROR
     - AXI transfers with an error response (a payload read counts once a
       chunk)
   * - 0x464
     - HI_CMD_REFUSED
     - QP and CQ commands refused
   * - 0x468
     - EV_ENQUEUED
     - events entered into the event buffer, an RX_DATA merged into the tail
       included
   * - 0x46C
     - EV_WAIT_FULL
     - cycles a timer or host event waited for a free entry
   * - 0x470
     - TX_NOT_READY
     - frames of a QP no longer ready, dropped before their first beat
   * - 0x474
     - HI_CQ_ERROR
     - completions not written because their ring is in error

Host operations
---------------

The testbench tasks carry these names.

``qp_open(qpn, peer_qpn, peer_ip, mtu, ...)``
    Write the QP setup registers, then ``QP_CMD`` with command 1, then read
    ``QP_CMD_STATUS``. The command is accepted only when the QP is in reset
    and ``init_done`` is set. On acceptance the QP's ring indices are zero,
    the send and receive PSNs are the setup values and the message numbers
    start at zero in both directions. Both peers of a connection must be
    opened before traffic flows. Frames for the QP are dropped until the
    open has finished inside the engine (a few hundred cycles at most),
    which the sender's retransmission covers.

``post_send(qpn, wr_id, addr, len)``
    Write the work entry at SQ slot (producer mod size), then write
    ``SQ_DOORBELL`` with producer + 1. Length 0 to 16 MB (16,777,216 bytes).
    A longer entry is not sent and completes with LENGTH_ERROR in its turn.

``post_recv(qpn, wr_id, addr, len)``
    The same on the RQ. Received message *k* of a QP lands in RQ entry *k*.

``poll_cq(cq)``
    Wait for the phase bit of the next slot, read the entry, write the
    consumer index to ``CQ_DOORBELL``.

``qp_error(qpn)``
    Write ``QP_STAT_SEL``, read ``QP_STAT``. Returns whether the QP is in
    error and the status that put it there.

``qp_reset(qpn)``
    ``QP_CMD`` with command 2. Accepted in ready or error. The QP drains (see
    below) and ends in reset.

Completions are written in work-entry order per queue: sends in SQ order,
receives in RQ order. Send and receive completions of one QP, and
completions of different QPs, are in no set order against each other.
A send completes OK once the peer has confirmed the message past its
completion point and every payload read of its buffer has returned, so its
buffer may then be reused. No read of the buffer is issued after the
completion.

QP lifecycle
------------

.. list-table::
   :header-rows: 1

   * - State
     - Frames
     - Doorbells
     - Commands
   * - reset
     - dropped (RX_UNKNOWN_QP)
     - ignored and counted
     - open accepted, reset refused
   * - ready
     - accepted
     - accepted
     - reset accepted, open refused
   * - draining
     - dropped (RX_UNKNOWN_QP)
     - ignored and counted
     - refused
   * - error
     - dropped (RX_UNKNOWN_QP)
     - ignored and counted
     - reset accepted, open refused

Doorbells are accepted from the write that opens the QP (the QP counts as
ready for doorbells from then on, and its first work entries wait behind the
open inside the engine). The QP is ready for received frames once the open
has finished inside the engine.

A QP enters draining on qp_reset, when its retry limit is passed, or when an
AXI transfer for it gets an error response. While draining, the engine stops
the QP's transmissions, discards its queued events, and waits until every
frame for it accepted before draining began has been placed and every
payload read issued for it has returned. It then writes the remaining
completions in order: for an error, the status (RETRY_EXCEEDED or
DMA_ERROR) for the oldest uncompleted send entry, and FLUSHED for every
other posted send entry, one over 16 MB included, and every posted receive
entry that has not completed; for a reset, FLUSHED for all of them. A
completion write that fails is written again. The entry whose error takes
its QP out of ready carries DMA_ERROR. Every other rewritten entry carries
its own status, and every other receive entry that completes after a failed
payload write of its QP carries FLUSHED, so a QP reports a write failure
once. When the DMA_ERROR entry is a send, the drain writes FLUSHED for the
oldest uncompleted send entry as well. Then the QP is in error (or in reset
after qp_reset). No write for the QP reaches host memory after its FLUSHED
completions.

A draining QP's transmissions stop when its flush reaches the packet
generator. Its frames that have not started on the transmit stream are then
dropped and counted in TX_NOT_READY, and they count in neither TX_DATA_PKTS,
TX_RETX_PKTS nor TX_ACK_PKTS. A frame whose first beat is already offered is
sent whole, because a stream source must not take back a valid beat. The
drain waits for the last beat of such a frame, also through a MAC pause, so
no beat of the QP is sent once ``QP_STAT`` shows it in error, or back in
reset after the drain. The flush is sent when the QP's drain starts, after
the drains of QPs ahead of it, and waits behind the QP's queued events, so
frames of the QP can still start while ``QP_STAT`` shows it draining.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Two doorbells for one queue
     - each is a producer index, the later write wins; indices that go
       backwards, equal the consumer index or move more than the ring size
       past the consumer are ignored and counted. Repeating the producer
       index while entries are outstanding is accepted and changes nothing
   * - Doorbell and qp_open for one QP
     - register writes are served in order; a doorbell written before the
       open is ignored, one written after it is accepted
   * - Doorbell for a QP not ready, or in draining or error
     - ignored and counted
   * - Completion ring full
     - the completion is dropped, the ring's overrun flag set and counted;
       the engine goes on
   * - A completion write and its rewrite both fail
     - the ring enters error at that slot (``CQ_STAT`` bit 1,
       ``CQ_ERR_INDEX``); no later write of the ring starts, and each
       completion not written counts in HI_CQ_ERROR until ``CQ_CMD``
   * - qp_open on a QP not in reset, qp_reset on a QP in reset or draining,
       a QP command for a QPN past the last
     - refused, QP_CMD_STATUS bit 1, HI_CMD_REFUSED
   * - Frame for a QP in draining
     - dropped, RX_UNKNOWN_QP
   * - Reset (rst_n low) in mid-transfer
     - every transfer in flight is abandoned and all QPs return to reset.
       The host and the MAC must drop the transfers they had in flight. A
       request offered while ``rst_n`` is low waits, since every ready is
       low, and is taken after reset
   * - First cycle after reset
     - every ready is still low. Register accesses and AXI responses are
       taken from the second cycle, and until ``init_done`` ``rx_tready``
       stays low and QP commands and doorbells are refused
   * - Send and receive completions of one QP
     - order between the two queues is free
