Niverville-TOE specification
============================

The engine is event-driven. Every input (a received frame, a fetched work
entry, a timer expiry, a QP command) becomes an event. Events wait in a
shared event buffer as per-QP lists. A flow-consistent scheduler picks one QP
a cycle that has nothing in the protocol pipeline, the buffer hands that QP's
oldest event to the four-stage pipeline, and the pipeline reads the QP's
context, decides, writes the context back and sends at most one instruction
to each unit behind it. The structure follows the HtraP transport shell of
*Combining High-Level-Synthesis and Register-Transfer Level Design for
Programmable Hardware*, chapter 2 (scheduler information table, safe-flow
queues, per-flow event memory with item counters, split of instructions among
packet generator, reassembly and timers), with the programmable engine
replaced by fixed logic for one transport.

What is seen at the ports is in the interface document. This document gives
the units, their contracts, the transport rules and the lifecycle. Types and
widths are those of ``nv_pkg``.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Owns
   * - Receive parser
     - ``nv_rx_parser``
     - frame FIFO, receive drop counters
   * - Receive placement
     - ``nv_rx_placement``
     - per-QP receive state, RQ cache, write tracking
   * - Event buffer
     - ``nv_event_buffer``
     - event entries, per-QP lists, free list, credits
   * - Scheduler
     - ``nv_scheduler``
     - information table, new and returning queues
   * - Protocol pipeline
     - ``nv_pipeline``
     - 512-bit QP context, instruction FIFOs
   * - Timer
     - ``nv_timer``
     - per-QP timer records, two-level wheel
   * - Packet generator
     - ``nv_pkt_gen``
     - SQ cache, start-PSN lanes, transmit state, pending resends, header
       templates, read staging
   * - Host interface
     - ``nv_host_if``
     - registers, QP state table, work-queue and CQ state, completion
       writer, AXI arbitration

Each unit writes only its own tables. The host interface writes the SQ cache
and header templates of the packet generator and the RQ cache and receive
state of placement through write ports on those units. The pipeline writes
the generator's lanes, transmit limit and snd_una copy through its
instructions, which the generator applies in order.

Handshakes
~~~~~~~~~~

Every ``*_valid``/``*_ready`` pair is a standard valid-ready handshake: a
transfer happens in a cycle where both are high, and a source that raised
valid keeps it and its data until the transfer. Ports with ``valid`` and no
``ready`` must be taken in the cycle they are valid. Every unit with per-QP
tables clears them after reset with a sweep of at most ``num_qp`` cycles (the
timer at most the larger of ``num_qp`` and 512, for its wheel heads) and
raises ``init_done`` when done. The host interface's ``STATUS.init_done`` is
the AND of them.

Unit contracts
--------------

Receive parser
~~~~~~~~~~~~~~

All headers of an accepted frame lie in its first beat: the longest is 14
bytes of Ethernet, 8 of tags, 60 of IPv4, 8 of UDP and 24 of ACK header,
ending at byte 114 of 128. The transport header can therefore never straddle
two beats, and the two-beat window of the plan is not needed. The parser
reads the IPv4 total length from the first beat, so it knows the frame's
size before its second beat, and drops a frame whose beats do not fit the
frame FIFO at that point.

Per frame the parser:

1. Reads the QP state table (``qps_rd_*``, answer one cycle later, high for
   a QP in ready) for the destination QPN. A QPN at or above ``num_qp`` is
   unknown without a lookup.
2. Judges the frame at its last beat, in this order of precedence: FIFO full
   (decided at the first beat), bad flag, malformed, unknown QP. Each drop
   counts once in its class.
3. For a frame that passes, asks the event buffer for one credit
   (``cred_req_*``). The answer comes exactly two cycles later
   (``cred_rsp_valid`` with ``cred_rsp_ok``). Without a credit the frame is
   dropped and counted as RX_NO_CREDIT.
4. Sends an ACK frame as an RX_ACK event (``ack_ev_*``), or a data frame as a
   header (``pkt_*``) and, when its payload is not empty, all its beats from
   the first (``beat_*``), in frame order. The payload starts at byte
   ``payload_start`` of the first beat.

The frame FIFO holds ``rx_fifo_beats`` beats and as many header slots, 128 of
each. Dropped frames leave nothing in it. A frame accepted consumes exactly
one credit, used by the RX_ACK or by placement's RX_DATA for that packet.

Room is taken at the first beat. An ACK takes one of 8 ACK slots. A data
frame takes one of ``rx_fifo_beats`` header slots and
ceil((L2 + total length) / 128) beats. Every frame with a payload takes a
beat, so the header slots can run out first only for frames without one.
Padding beats after the IPv4 datagram are not forwarded, and ``beat.last``
marks the datagram's last beat. A data payload over 4,096 bytes is
malformed. DF and the reserved flag bit are not checked.

The header slots are a RAM with a registered read behind a two-entry output
FIFO. A header goes straight to the output FIFO while the RAM holds none, and
a backlog is read ahead from the RAM, one header a cycle either way. A burst
of 128 back-to-back one-beat frames therefore fits even when placement takes
none of it.

.. list-table:: Parser latencies (cycles after the beat at the port)
   :header-rows: 1

   * - Step
     - Cycle
   * - QP lookup
     - first beat + 1
   * - FIFO room decision
     - first beat + 2
   * - credit request
     - last beat + 3
   * - verdict, commit or roll back
     - last beat + 5
   * - counter, RX_ACK event, data header
     - last beat + 6

Receive placement
~~~~~~~~~~~~~~~~~

Per QP placement keeps: open flag, rcv_nxt, a 256-bit bitmap of PSNs
received at or above rcv_nxt, the next message to complete and the confirmed
count (both message numbers), and per RQ slot the message's received length,
last PSN (once its LAST or ONLY packet is in) and status. The RQ cache holds
16 slots a QP, slot = RQ index mod 16, each with its RQ index as a tag,
address and length. ``rcv_init`` opens a QP (rcv_nxt = ``rcv_psn``, bitmap
and counts zero, message numbers from 0) or closes it.

For each packet in arrival order, one a cycle, with forwarding between
packets of the same QP:

- closed QP: no write, RX_DATA with outcome NO_BUFFER (the pipeline
  discards it, the QP not being ready).
- PSN below rcv_nxt, or its bit set: DUPLICATE. At or past rcv_nxt + 256:
  OUT_OF_WINDOW. RQ slot of the message number not holding that RQ index:
  NO_BUFFER. offset + payload length past the buffer length: LENGTH_ERROR,
  and the message's status becomes LENGTH_ERROR. None of these writes.
- Otherwise ACCEPTED: the payload is written at buffer address + offset, the
  bit set and rcv_nxt moved over the run of set bits.
- Every packet gives one RX_DATA event with the outcome, bits 8:0 of its
  PSN, and rcv_nxt, SACK map and confirmed count after the packet.
  ``ack_now`` is set unless the outcome is ACCEPTED, rcv_nxt moved by
  exactly one, the bitmap is empty after the packet, and the packet is not
  the last of a message.
- A LAST or ONLY packet, accepted or LENGTH_ERROR, records the message's
  last PSN and length (offset + payload length).
- A LENGTH_ERROR packet still consumes its PSN (its bit is set and rcv_nxt
  moves over it), so the message reaches its completion point and completes
  with LENGTH_ERROR. DMA_ERROR takes precedence over LENGTH_ERROR.
- RX_COMPLETE events are merged per QP in a 128-entry queue and take the
  cycles RX_DATA leaves free, or the next cycle once one has waited 32
  cycles, so there can be fewer RX_COMPLETE events than completions. Each
  carries the latest confirmed count.
- ``rcv_init`` and ``rq_fill`` have no ready. The host interface sends at
  most one of them a cycle on average, and placement queues 4 and 8 of them.

An RX_COMPLETE never leaves ahead of an RX_DATA of its QP that is still
queued in placement's event output, because its count and rcv_nxt are newer
than that event's and the ACKs built from the two would go back. Receive
completions of different QPs never wait on each other. The head of the
RX_COMPLETE queue is checked against the queued RX_DATA for a cycle before
it may leave, and a head that is held goes back to the end of the queue, so
a QP that keeps receiving holds only its own RX_COMPLETE.

Let the completion of a QP have reached the event output and the last
RX_DATA of that QP have been taken by the event buffer. Its RX_COMPLETE is
then taken by the event buffer within (n + 1) × (35 + g) + g + 2 cycles,
where n is the number of other QPs' RX_COMPLETEs queued ahead of it (at most
127) and g is the longest run of cycles in which the event buffer refuses
placement's events. Each RX_COMPLETE ahead takes at most 35 + g cycles (the
check, the wait behind RX_DATA and one refusal), and a held one two cycles.
The placement unit test (``make test-unit``) holds a QP's RX_DATA queued
beside 16 other QPs with g = 5, and checks this bound of 687 cycles.

Writes use AXI ID 0, so their responses return in order. Placement keeps an
in-order tracking FIFO of its write bursts. When rcv_nxt passes the last PSN
of the next message to complete, a completion marker for that message goes
into the same FIFO behind every write issued so far. When the marker reaches
the head, every write of the message has its response: the message has
reached its completion point. Placement then requests its receive completion
(``rcq_req``, status OK, LENGTH_ERROR, or DMA_ERROR once a write of the QP
has failed), advances the confirmed count, and offers RX_COMPLETE as an
uncredited event (``credited`` clear). The count sent to the peer (in
RX_DATA and RX_COMPLETE) stops at the first message with a failed write and
stays there until the QP is opened again, so the sender never completes that
message OK. The sender then times out to RETRY_EXCEEDED while the receiver
drains with DMA_ERROR. Markers are made in message order per
QP, so completions are in RQ order. A write with an error response gives a
DMA_ERROR completion request for its message, which starts the QP's drain in
the host interface. Every later request of that QP carries DMA_ERROR as well.

While the completion ring has room, the event buffer is not full and host
memory answers every write within 24 cycles, a receive completion of a QP
that is not itself receiving further frames is written to host memory
within 2,000 cycles of the last beat of its message's last frame being
accepted on the receive stream, whatever another QP receives meanwhile.

``fence_req`` is a pulse. From the next cycle ``fence_done`` is low until
every write burst and marker issued before the pulse has left the tracking
FIFO and its completion request has been taken by the host interface.

Event buffer
~~~~~~~~~~~~

``ev_entries`` entries of ``nv_event_t``, per-QP singly linked lists (head,
tail, enqueue count, dequeue count; each field written by one side only), a
free list with never-used entries handed out from a counter after reset. One
enqueue and one dequeue a cycle, including both on one QP.

Credits. A request is granted when free entries minus credits outstanding
exceed ``ev_reserved`` and the QP's queued count plus its outstanding credits
is below ``QP_CAP``. The shared room is judged in the cycle after the
request. Near the reserve the outcome is free in two windows: an entry freed
by a dequeue may not yet count for a request made up to 5 cycles after the
dequeue, and an uncredited event entered in the request's cycle or the next
counts against it. The per-QP count may be a few cycles old. A grant reserves an entry until the credited event is enqueued.
Placement emits an RX_DATA for every packet it gets, closed QP or not, so
every credit is used by an event. An event that merges uses its credit and
returns the entry, so the entry is free again two cycles after the enqueue
and the QP's count does not grow.

Merging. An RX_DATA merges into the tail of its QP's list when the tail is
an RX_DATA, the tail is still queued after every dequeue issued up to the
enqueue's cycle (so no dequeue reads it while it changes), and the tail
stands for fewer than 255 accepted packets. The events of a QP come from
placement in packet order and carry snapshots of its state, so the merged
entry keeps the newer event with these changes, and the pipeline ends in
the state it would reach from the events one by one:

- ``ack_now`` is the OR of the two.
- ``folded`` is the number of ACCEPTED packets of the earlier events in the
  entry.
- When a placed PSN of an earlier event is above the newer rcv_nxt and
  later than the newer event's own placed PSN, ``psn_low`` takes its bits
  8:0 and ``kept`` is set. When the newer RX_DATA placed nothing
  (DUPLICATE, OUT_OF_WINDOW, NO_BUFFER), the latest placed PSN of the
  earlier events above the newer rcv_nxt is kept. Otherwise the newer
  ``psn_low`` stays and ``kept`` is clear.

Every other kind, and an RX_DATA behind any other kind, takes an entry of
its own. Placement leaves ``folded`` and ``kept`` clear. A merge gives no
notice, because the tail's own enqueue gave one and the tail is still
queued.

Sources. ``ack_ev`` (parser, credited), ``rx_ev`` (placement, credited
RX_DATA, or uncredited RX_COMPLETE entered only when free entries minus
credits outstanding exceed ``ev_reserved``, otherwise dropped and counted as
PL_COMPLETE_SKIPPED), ``tmr_ev`` and ``host_ev`` (may use the reserve, wait
while no entry is free). Network sources go first. Every enqueue that takes
an entry gives a notice (``notice_valid``, ``notice_qpn``) two cycles after
it, once the merge is decided.

Dequeue. ``deq_valid`` with ``deq_qpn`` from the scheduler gives
``out_valid`` with the QP's oldest event exactly two cycles later, with
``last`` set when the QP's list is empty after it (enqueues in the same cycle
as the dequeue do not count; their notices reach the scheduler). A dequeue is
only ever issued for a QP with a queued event.

Scheduler
~~~~~~~~~

Information table, two bits per QP in flip-flops: isActive and
hasNewEvents.

- Notice for a QP not active: set isActive, push it on the new queue.
- Notice for an active QP: set hasNewEvents.
- Return (``ret_valid``, ``ret_qpn``, ``ret_last``) with hasNewEvents set or
  ``ret_last`` clear: push it on the returning queue, clear hasNewEvents.
  Otherwise clear isActive.
- Notice and return for the same QP in one cycle: the return is applied
  first and the notice second. The QP stays active and goes on the returning
  queue once, and hasNewEvents ends clear.
- Dispatch (``deq_valid``) in a cycle where ``disp_ok`` is high and a queue
  is not empty. The queues take turns, and an empty queue gives its turn to
  the other.

A QP is in at most one queue, at most once, and never while it is in the
pipeline. Each queue holds ``num_qp`` entries and cannot overflow.

Protocol pipeline
~~~~~~~~~~~~~~~~~

S1 reads the context, S2 and S3 compute, S4 writes the context, returns the
QP to the scheduler and pushes at most one entry into each of its outputs:
the generator instruction and timer command FIFOs of 16 entries, and the
completion buffer of 48 (``nv_pipeline_cq``). ``disp_ok`` is low while any
of them has fewer free entries than the 8 events that can be between the
scheduler's dispatch and S4. The pipeline
never stalls. The generator's tx_next read (``txn_rd_*``) is issued in S1
for every event and answered one cycle later. Its held read is issued in S3
with the QP there (``held_qpn``) and answered one cycle later in S4
(``held``), which is set while returned new data of the QP has not yet left
the generator's transmit port. Both ends of the held read are registers.

The context holds the fields below. Send state is in PSNs, message numbers
(``msn``, on the wire) and SQ indices (``sq``).

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - state
     - not ready, ready, failed
   * - mtu_log
     - 8 to 12
   * - snd_una, snd_nxt, snd_end
     - oldest unacknowledged PSN, granted limit, end of posted data
   * - msn_una, msn_next
     - oldest unconfirmed and next message number
   * - sq_una, sq_next
     - oldest uncompleted and next SQ index
   * - lenerr
     - 16 bits by SQ slot: posted entries that were over 16 MB
   * - scoreboard
     - 64 bits, bit *j* is PSN snd_una + *j* acknowledged selectively
   * - rec_valid, rec_psn
     - recovery round open, highest PSN resent in it
   * - burst_valid, burst_psn
     - burst recovery open, tx_next at the timeout that opened it
   * - retries, stalls
     - timeouts counted against the limit, timeouts in a row without
       progress
   * - rto
     - current timeout in ticks
   * - gen, timer_on
     - timer generation, timer running
   * - tx_quiet
     - every granted PSN had been sent when the timer period began
   * - ack_count
     - accepted in-order packets since the last ACK sent

Transport rules
---------------

All PSN arithmetic and comparisons are modulo 2^24 (``psn_lt``: a is before
b when the 24-bit difference a − b has its top bit set). Message numbers and
indices are modulo 2^16.

Open and close
~~~~~~~~~~~~~~

QP_CMD open initialises the context (ready, PSNs at ``snd_psn``, counts
zero, rto = TIMEOUT_BASE, new generation, which keeps counting across opens
so an expiry from the previous session is stale), sends GI_OPEN to the generator
(tx_next, tx_limit and snd_una copy at ``snd_psn``, all 16 lanes invalid, no
pending resends), cancels the timer and requests CR_OPEN_DONE. QP_CMD flush
marks the context not ready, sends GI_FLUSH, cancels the timer and requests
CR_FLUSH_MARK, in any state, so a drain cannot hang. Any other event for a QP
not ready or failed, SEND_WQE included, is discarded and counted
(PP_NOT_READY). The drain writes FLUSHED for such entries.

Sender
~~~~~~

Post. SEND_WQE with length over 16 MB sets its lenerr bit and advances
sq_next, nothing is sent. Otherwise the message takes
n = max(1, ceil(length / 2^mtu_log)) PSNs from snd_end: GI_POST writes lane
(sq_idx mod 16) with start snd_end and message number msn_next, snd_end
advances by n, msn_next and sq_next by one, and tx_limit = min(snd_end,
snd_una + 256) goes in the same instruction. A posted entry that is at
sq_una and over 16 MB completes at once (see completion).

Window. At most 256 PSNs are in flight (snd_nxt − snd_una ≤ 256), and the SQ
cache bounds posted messages to 16. snd_nxt is the granted limit. The
generator sends new data up to tx_limit by itself.

ACK. An RX_ACK carries the cumulative PSN c, the SACK map, the confirmed
count and the receiver's highest PSN received h (c − 1 when nothing above c
has arrived). An RX_ACK with c outside [snd_una, snd_nxt] is ignored and
counted. Otherwise snd_una moves to c, the scoreboard shifts by the
advance (cleared when the advance is 64 or more) and the SACK map is merged
(scoreboard bit *j* + 1 from SACK bit *j*). Bit 0 (snd_una itself) is
cleared on every accepted ACK, because the cumulative PSN says it has not
arrived. Progress is snd_una moving or the confirmed count moving. It clears
retries and stalls and sets rto back to TIMEOUT_BASE. A confirmed count out
of range is ignored while the rest of the ACK applies.

Holes. A PSN snd_una + *j* below snd_nxt and *j* < 64, with its scoreboard
bit clear, is resent when at least DUP_THRESH scoreboard bits above it are
set, or, while burst recovery is open, when it is below both burst_psn and
the ACK's h. A PSN is resent at most once a recovery round: only PSNs after
rec_psn qualify while a round is open. Resending opens a round if none is
open and sets rec_psn to the highest PSN resent. The round closes when
snd_una passes rec_psn. Burst recovery closes when snd_una reaches
burst_psn.

Burst recovery is what follows a timeout. Each ACK of the round releases the
holes of the next 64 PSNs below h, so a burst longer than the SACK map drains
as fast as the ACKs of its resends return, without a timeout for every 64
PSNs. The round keeps an ACK sent before the timeout, or one that repeats h,
from resending a PSN twice. Only PSNs the receiver is known to lack (below
its highest PSN, after the timeout) are released, because resending every
unacknowledged PSN sent before a timeout drew 5.5 resends a loss in
``lost_retx``.

Completion. The confirmed count k from an RX_ACK (or the same field of any
later ACK) completes the messages in [msn_una, k) when k − msn_una ≤
msn_next − msn_una, else it is ignored. sq_una advances past that many
entries without the lenerr bit, then past any lenerr entries that follow,
and CR_SEND_DONE names the new sq_una and the lenerr bits passed (their
completion status is LENGTH_ERROR, all others OK). lenerr bits passed are
cleared.

Every CR_SEND_DONE, including that of a lenerr entry completed at its post,
goes with a GI_CONFIRM to the generator, a GI_UPDATE that also confirms and
carries the tag of the send-done's entry in the completion buffer. The
generator answers with ``confirm_done`` {tag, count} once the payload reads
of the QP below the confirmed PSN have returned, in no order across tags.

The completion buffer keeps the requests of each QP in a chain, oldest
first, and hands the host interface one request a cycle from a register,
taking ready chain heads in turn. A request is ready unless it is a
CR_SEND_DONE with confirmations unanswered. So the requests of one QP leave
in their order, whatever their kind, and a send-done waiting for its QP's
reads holds back only the later requests of that QP. A CR_SEND_DONE whose
QP's youngest entry is a send-done still waiting joins it. The entry then
takes the new upto_idx, the OR of both lenerr masks and one more
confirmation to wait for. A merged range never holds one SQ slot twice,
because the host fetches at most 16 entries past its own consumer index,
which only released send-dones move. A send-done that waits long waits for
a payload read of its own QP, send-dones that wait together for one QP are
merged, and at most 34 reads are in flight. Waiting send-dones therefore
take at most 34 of the 40 entries below the dispatch limit, unless a QP is
reset or fails between two of its send-dones while a read is out.

Timer. The timer runs while any posted message is unconfirmed (msn_una ≠
msn_next, or a lenerr entry is waiting behind one). It is started with rto
when it is not running and something becomes unconfirmed, restarted with rto
on progress while something is still unconfirmed, and cancelled when
everything is confirmed. Every start, restart and cancel takes a new
generation.

The generator has sent every granted PSN when its tx_next equals snd_nxt
and ``held`` is clear. S2 compares tx_next and S4 applies ``held``.
tx_quiet records whether every granted PSN had been sent when the timer
period began. QP_CMD open clears it. A post sets it when the post
starts the timer, so that a lone message is resent one timeout after its
post, and clears it otherwise. An ACK that restarts the timer sets it to
the generator's answer, or clears it when the ACK grants new PSNs, and an
ACK that draws resends clears it.

Timeout. A TIMEOUT with an old generation is discarded and counted. With the
current one:

- Packets in flight (snd_una ≠ snd_nxt): the timeout acts only when the
  generator has sent every granted PSN and tx_quiet is set, so the last
  packet left at least one timer period ago. Otherwise the timer is
  restarted with rto, tx_quiet takes the generator's answer, and nothing
  else changes. The QP's packets and ACKs then wait behind other QPs'
  traffic. In ``peer_down`` issued data often waits in the generator's
  read and staging path for longer than the timer of 1,024 cycles, and a
  timeout that looked at tx_next alone resent 25 packets that were not
  lost. A timeout that S2 lets act is turned back into a restart in S4
  when ``held`` is set: the timer restarts with the old rto, tx_quiet is
  cleared, no instruction or completion is pushed, and retries, stalls and
  the recovery state keep their values. ``held`` stays set until the last
  beat of the QP's last new-data frame is taken, so such a frame stalled by
  a MAC pause (``tx_tready`` low) keeps the timeout from acting for as long
  as the pause lasts.
- Otherwise, with packets in flight, tx_quiet is set, retries and stalls
  count one, rto doubles (at most 32,767 ticks), a new round opens, burst
  recovery opens at tx_next, and the timer restarts. The resend is snd_una
  alone (GI_UPDATE with mask bit 0) when a scoreboard bit is set. With the scoreboard empty
  it is the last PSN sent, tx_next − 1 (GI_PROBE), whose ACK carries the
  receiver's highest PSN even when the burst took every packet above
  snd_una. When stalls reaches 2, the resend
  instead covers every PSN in [snd_una, min(snd_nxt, snd_una + 64)) with its
  scoreboard bit clear (go-back), rec_psn is set to the highest of them, and
  stalls starts over.
- No packet in flight but a message unconfirmed: retries counts one, rto
  doubles, GI_PROBE resends PSN snd_nxt − 1 (the receiver answers a duplicate
  with an ACK that carries its current count), and the timer restarts. A
  probe opens no recovery round and leaves stalls as they are.
- When retries passes RETRY_LIMIT, the context goes to failed, the timer is
  cancelled and CR_FATAL with RETRY_EXCEEDED is requested. The host interface
  then drains the QP. The timeout that passes RETRY_LIMIT resends nothing.

Receiver (pipeline side)
~~~~~~~~~~~~~~~~~~~~~~~~

An RX_DATA stands for n accepted packets, ``folded`` plus one when its
outcome is ACCEPTED. ``folded`` is zero unless the event buffer merged
earlier events into it. With ``ack_now`` clear and n above zero, n is added
to ack_count. An ACK is sent when
ack_count reaches ACK_COALESCE, for every RX_DATA with ``ack_now`` set and
for every RX_COMPLETE. Sending an ACK clears ack_count.
The ACK (GI_ACK) takes rcv_nxt, SACK map and confirmed count from the event
and the highest PSN received h, in psn_b, from the context.

The context keeps h per QP, and QP_CMD open clears it. RX_DATA carries bits
8:0 of the packet's PSN p. A placed packet (ACCEPTED or LENGTH_ERROR) lies at
most 255 above the event's rcv_nxt or at most 256 below it, so the 9-bit
difference p − rcv_nxt tells the two apart. h becomes the later of h and p
when p is above rcv_nxt and the event is placed or has ``kept`` set, else
the later of h and rcv_nxt − 1. RX_COMPLETE raises h to its rcv_nxt − 1 the
same way.

Packet generator
~~~~~~~~~~~~~~~~

Per QP: tx_next, tx_limit, snd_una copy, mtu_log, enabled flag, 16 lanes
(start PSN, message number, valid) read together, SQ cache (address,
length), header template (peer QPN, peer IP), pending resends (base PSN and
64-bit mask, merged on each GI_UPDATE and GI_PROBE).

- Instructions are applied in order. GI_ACK goes to a short ACK queue and
  does not enter the table pipeline. Every other instruction, and every
  service turn (one read of resends or new data for one QP), takes the table
  pipeline's first stage for a cycle.
- Table instructions have the first stage unless a turn has waited behind
  them for three cycles, in which case the turn takes the fourth. While turns
  wait the generator therefore takes at least three table instructions in
  four cycles, and one a cycle otherwise. A slower intake fills the
  instruction FIFO, and dispatch then waits on ``disp_ok``. The pipeline
  itself never stalls.
- A QP with tx_next before tx_limit, or with pending resends, is on a ready
  ring. Resend turns go before new-data turns, QPs round robin. The framer
  sends ACKs first, then resends, then new data, each at a packet boundary.
- PSN to slot: the lane with the nearest valid start at or below the PSN.
  Offset = (PSN − start) << mtu_log. A resend of a PSN outside [snd_una copy,
  tx_next) is dropped at issue and counted. GI_PROBE is exempt from the
  lower bound until a GI_CONFIRM of its QP passes T2, and a GI_CONFIRM clears
  a pending probe below its snd_una copy.
- A new-data read fetches up to 4 KB of one message inside the 4 KB page of
  host memory that holds its first byte, covering as many whole packets as
  fit, or one packet across the boundary when none fits. A resend read
  fetches one packet.
- Every read has its own ID and a staging slot of 33 lines of 128 bytes. The
  pool of ``max_reads`` IDs (AXI IDs from 0) serves resends and new data
  alike. The ``retx_slots`` spare IDs (AXI IDs from 0x20) serve resends only,
  when the pool is full, so a resend read can start while new data fills the
  pool. A turn takes its ID in the first stage and gives it back when it has nothing
  to read.
- A GI_UPDATE, GI_CONFIRM, GI_POST or GI_PROBE that finds a resend pending for its QP
  issues the first one itself on a free spare ID, without a turn.
- Resend reads are requested before new-data reads. Resends leave in the
  order their reads were issued, ahead of new data, and new data leaves in
  the order its reads were issued.
- GI_FLUSH sets tx_limit to tx_next, clears the QP's pending resends and
  disables it. ``flush_done`` then names the QP once every chunk of the QP
  has left staging (sent, dropped as below, or given up after a read error)
  and no frame of the QP holds the transmit stream. A frame holds the stream from the cycle its first beat is
  offered until its last beat is taken. Only the frame at the head of the
  stream is compared with the QP, so a frame of another QP there does not
  delay the flush. When a frame of the QP holds the stream under a MAC pause
  (``tx_tready`` low), the flush, and with it the QP's drain, waits for the
  pause to end.
- GI_FLUSH also stops the QP's frames when it leaves the table pipeline,
  seven cycles after the generator takes it. From the eighth cycle on, no
  first beat of a frame of the QP is offered on the transmit stream, also
  while ``tx_tready`` is low. Queued ACK requests, staged data and resend
  chunks, and frames already in the framer's stages or output buffer are
  dropped before their first beat. Each dropped frame is one pulse of
  ``cnt_not_ready_drop`` (TX_NOT_READY) and is not counted in TX_DATA_PKTS,
  TX_RETX_PKTS or TX_ACK_PKTS. A frame whose first beat has been taken is
  finished. A first beat already offered stays on the stream until it is
  taken, as AXI4-Stream requires, so the frame at the head of the stream
  still leaves. That is at most one frame of the QP after the stop.
- A GI_CONFIRM is applied as a GI_UPDATE. When it leaves T7, every op of
  the QP ahead of it has committed its chunk or given up its ID, and every
  one behind it sees the new bounds. ``nv_pkt_gen_done`` then takes a
  snapshot of the read IDs of the QP whose payload read, of a PSN below the
  confirmation's snd_una copy, has not fully returned, including a chunk
  committing in that cycle. New-data reads count as well as resends and
  probes, because a timeout may act while the QP's own new-data read is out,
  and a probe of the same PSN then reaches the peer first. A read at or
  above that PSN is left out, because a confirmed message lies wholly below
  the cumulative PSN.
- The GI_CONFIRM carries the tag of its send-done's entry in the pipeline's
  completion buffer to T7. ``nv_pkt_gen_done`` keeps one entry per tag, 48
  in all, as many as the completion buffer holds. A mark for a waiting tag
  joins its entry, which then waits for the union of both snapshots and
  counts one more confirmation. Once every read of an entry has returned
  (the framer may still hold the data), the entry is answered as
  ``confirm_done`` {tag, count} and closed. At most one entry is answered a
  cycle, from a register, by rotating priority. Answers of different tags
  follow no order, so a confirmation waits only for the reads of its own QP.
- ``fence_req`` and ``fence_done`` as in placement, for payload reads.
- A read with an error response reports ``dma_err`` for its QP and the packet
  is not sent. Such packets do not count in TX_NOT_READY.
- The held read answers ``held`` for a QP from the cycle a new-data chunk
  of the QP has all its read data until the last beat of the chunk's last
  frame is taken at the transmit port (``tx_tvalid``, ``tx_tready`` and
  ``tx_tlast`` high). This covers the chunk in staging and its frames in
  the framer's stages, in its output buffer and on the stream under a MAC
  pause. Once the framer frees the chunk's read ID at its last beat, the
  output stage holds one entry for each frame until its last beat is taken
  or dropped, and the held read compares these with the QP too. A chunk
  whose read is still outstanding is left out, because a read at host
  latency is not a packet waiting behind other QPs' traffic, and a QP must
  reach its retry limit while its reads are in flight. Resends are left out
  too. A resend follows a loss, and the retry limit must still end a
  recovery whose resends cannot leave, as under a long MAC pause.

The generator learns that a QP has left ready only from GI_FLUSH, for every
cause. On a retry limit the pipeline requests CR_FATAL, on an error the host
interface takes ``dma_err`` or its own error, and on qp_reset it accepts the
command. In each case the host interface writes draining into its QP table
first. It enqueues QP_CMD flush only when the QP's drain starts, which can be
after the whole drain of another QP, and the flush then waits in the event
buffer behind the QP's queued events before the pipeline turns it into
GI_FLUSH. A ``QP_STAT`` read can therefore show the QP draining while the
generator still starts its frames, and the bound above is counted from
GI_FLUSH. The host interface writes error, or reset after qp_reset, only
after ``flush_done``, so once ``QP_STAT`` shows the QP in error, or back in
reset after its drain, no beat of the QP is put on the transmit stream.

Every generator instruction but GI_ACK carries psn_b = tx_limit, psn_c =
snd_una copy and mtu_log. PP_EVENTS counts every event, PP_TIMEOUTS every
timeout of the current generation that is acted on (not one that only
restarts the timer), PP_RETX_REQ every event whose instruction asks for a
resend. These pulses are registered after S4, so they reach the counters
one cycle after the event leaves the pipeline. TIMEOUT_BASE must be at
least 1.

Timer
~~~~~

Per QP one timer: deadline, generation, armed. Two wheels: 256 slots of one
tick and 256 slots of 256 ticks, the tick from TIMER_DIV cycles. A start with
delay d puts the timer in the fine wheel when d < 256, else in the coarse
wheel, from which it drops to the fine wheel on its coarse slot. Cancel and
restart take effect at once, whatever list the timer is on. A timer fires in
the tick of its deadline or the next, as long as one tick's walk (about 4
cycles plus one per expiry or cascaded timer) fits in the cycles of the tick
that carry no command, because commands go first. Timers due while the walker
is behind fire as it catches up. A walker that falls more than 255 ticks
behind drops ticks, so timers fire late, never early. A cancel or restart in
the old deadline's own tick can still let that expiry out once, with the old
generation, which the pipeline discards. The first tick comes TIMER_DIV
cycles after ``init_done``. The expiry is a TIMEOUT event with the generation
of the start that armed it. Commands are taken one a cycle and never wait for
expiries. Expiries leave at one a cycle while the event buffer takes them.

Host interface
~~~~~~~~~~~~~~

Registers as in the interface document. QP state table (reset, ready,
draining, error) with a read port for the parser that answers ready only
after CR_OPEN_DONE. qp_open writes the work-queue state, the header template
(``tmpl_wr``) and placement's receive state (``rcv_init`` open), then
enqueues QP_CMD open. Work entries are fetched while a queue has free cache
slots (16 a queue): SQ entries go to the SQ cache (``sq_fill``) and give a
SEND_WQE event each, RQ entries go to the RQ cache (``rq_fill``).

QP commands, doorbells, completion requests, fetches, errors and drain steps
pass through one QP pipeline, one a cycle. S0 arbitrates and reads the state
RAM, a read stage registers the word, S1 decides and S2 writes the word back
and registers the outputs. A word read in S0 misses the writes of the three
operations ahead of it. These hazards are closed by bypass, not by an
interlock. The read stage merges in the word of the nearest operation as S1
makes it and the words of the two older ones from their write-back
registers, so S1 starts from a register and operations on one QP still
follow each other in every cycle.

Completions: CR_SEND_DONE completes SQ entries from the QP's send consumer
up to ``upto_idx``, each with its status, freeing their cache slots. It
arrives only after the generator has answered its GI_CONFIRM, so no payload
read of those entries is outstanding. The requests of one QP arrive in the
order the pipeline made them, those of different QPs in any order.
``rcq_req`` completes one RQ entry.

The fetch keeps each entry's wr_id, and a send entry's posted length, in a
store of one word per cache slot (QP, queue, slot = index mod 16), so a
completion reads no host memory. A slot is refilled only after the range
that freed it was expanded into jobs: the fetch holds an entry while a range
of its queue waits in the job expander. A drain also completes entries that
were posted but never fetched, so drain completions read wr_id and the send
length back from the work entry (AXI ID 0x31). A failed read leaves wr_id
and the length at zero and the status as the drain gave it.

.. list-table:: wr_id store
   :header-rows: 1

   * - RAM
     - Words
     - Bits at 4,096 QPs
     - Bits at 256 QPs
   * - wr_id, both queues
     - ``num_qp`` × 32, 64 bits
     - 8,388,608
     - 524,288
   * - SQ posted length
     - ``num_qp`` × 8, two 32-bit lengths
     - 2,097,152
     - 131,072

The completion writer tracks up to 512 jobs from admission to the write
response, enough for one job a cycle at 320 cycles of write latency. Jobs
of consecutive slots of one ring in one 128-byte line share one write beat,
one entry a 32-byte strobe group. A beat is offered when the next job cannot
join it, when its last lane is filled, or after 15 cycles without a next
job. Payload and completion writes share the write channel, so with one
payload beat and a quarter of a completion beat a message, single-beat
messages are bound to 0.8 a cycle.

Drain, on qp_reset, CR_FATAL, a DMA_ERROR receive completion, a payload read
error (``dma_err``), or an error response to a work-entry read, a wr_id read
or a completion write for the QP:

1. QP state to draining. ``rcv_init`` close to placement. QP_CMD flush into
   the event buffer.
2. Wait for CR_FLUSH_MARK from the pipeline and ``flush_done`` from the
   generator for the QP.
3. Pulse ``fence_req``, wait until both ``fence_done`` are high, and take
   every receive completion request offered before that.
4. Write FLUSHED for every posted receive entry that has not completed, and
   wait until every completion requested so far has been written.
5. Write the send completions in order: the error status for the oldest
   uncompleted send entry (for an error), FLUSHED for every other posted send
   entry. When a send completion of the QP already carries DMA_ERROR (its
   entry write failed), that entry is the error one and the oldest
   uncompleted entry gets FLUSHED instead.
6. QP state to error, or reset after qp_reset.

One drain runs at a time. A second waits.

Error intake. Errors go into the QP pipeline ahead of every other request,
one a cycle, so nothing waits in the host interface and any number of QPs can
fail at once. A ``dma_err`` pulse is taken in the cycle after it arrives. The
completion writer and the work-entry fetch hold an error until it is taken,
and a DMA_ERROR receive completion starts the drain itself. An error for a QP
that is not ready changes nothing. Every QP that fails therefore drains
exactly once, writes exactly one error completion on its send queue and
FLUSHED for the other entries it still holds, and ``QP_STAT`` shows it in
error with the cause. A receive completion requested with DMA_ERROR keeps
that status only when it finds its QP ready, and so drains it. For a QP that
is draining already it is written FLUSHED, so a DMA_ERROR receive completion
is the one error completion on the receive queue.

A completion entry whose write gets an error response is written once more,
to the same slot, because software polls the slots in order and would
otherwise wait on that slot for ever. The completion writer hands the error
to the QP pipeline, which answers two cycles later whether the QP was ready.
Only the entry whose error finds its QP ready, and so sends it to draining,
is written again with DMA_ERROR. Every other failed entry is written again
with its own status, so a QP reports a write failure once, whether its
entries share one failed write or lie in several, and no drain entry gets
DMA_ERROR. A send written again with DMA_ERROR is the QP's error completion
on the send queue, so the drain writes FLUSHED for the oldest uncompleted
send entry. New jobs wait until the rewrite is in the completion writer, and
the drain counts the entry done when the rewrite is. A failed write counts
once in ``HI_AXI_ERROR``.

A rewrite that fails as well leaves the slot unwritten and puts its ring in
error. Its QP is draining by then, through the first error of this entry or
an earlier cause, so the ring error changes no QP state. The failure counts
in ``HI_AXI_ERROR``. The completion writer keeps the writes that hold a
rewrite in issue order until their response, at most four (a fifth waits),
so a failed one sets the ring's error flag and its slot's ring index in the
cycle the response arrives, well ahead of the done stage. A beat of a ring
with an unanswered rewrite waits for that response, because the error flag
lies several registers from the AXI port and a beat offered earlier would
still reach the port after the failure. A ring therefore has at most one such
write, and a failed one finds every earlier write of its ring past the port
and no later one offered. The wait holds the beats behind it as well, for at
most one write latency, and only while a rewrite is in flight. The flags are
flops, looked up both where jobs are taken and where beats are offered:

* A job of a ring in error is dropped when it is taken, with no slot, and
  the producer index and overrun flag stay as they are.
* A beat of a ring in error is not offered, and its entries are dropped one
  a cycle. A beat holds entries of one ring only.
* A pending rewrite of the ring is dropped without a write.

A dropped entry counts in ``HI_CQ_ERROR`` unless it is a rewrite, whose entry
was written once, so up to two entries count in one cycle. Its job is done
without a write, and a wr_id read error of it still goes to its QP. Only
``CQ_CMD`` clears the flag, and ``CQ_ERR_INDEX`` reads zero while it is
clear.

AXI arbitration: read addresses of the generator and the host interface
round robin, write bursts of placement and the host interface round robin
with write data in address order, responses routed by ID.

Reset
-----

``rst_n`` resets every control register: FIFOs empty, pointers zero, QPs in
reset, counters zero. RAM contents are not reset. Each unit sweeps its
per-QP tables after reset and raises ``init_done``. Until the host
interface's ``init_done``, ``rx_tready`` is low and QP commands and
doorbells are refused. Every ready of the engine is driven from a flop that
reset clears, so it stays low in reset and in the first cycle after it. A
reset abandons every transfer on the AXI ports: the host memory and the MAC
must reset their side with the engine.

Protocol models
---------------

Two Murphi models under ``model/`` are run by ``make model`` with rumur
(outside CI). Both finish without error.

.. list-table::
   :header-rows: 1

   * - Model
     - Size
     - Checks
     - States (``make model``)
   * - ``protocol.m``
     - one QP, two messages of two packets, window and receive window 4,
       SACK map 2 bits (the last PSN is seen only through the highest PSN
       received), DUP_THRESH 2, ACK_COALESCE 2, two frames a direction in
       flight, at most two frames lost, one duplicated, one early timer
       expiry, one RX_COMPLETE skipped
     - every message confirmed and completed, none completed before the
       receiver's completion point, no packet placed twice, no ACK or
       highest PSN beyond the PSNs sent, no packet beyond the receive
       window, no QP failure under these bounded faults, every timeout that
       counts a retry paid for by a fault (a lost frame, an ACK lost to a
       full channel, a skipped RX_COMPLETE or the early expiry), no deadlock
     - 9,992,979
   * - ``dispatch.m``
     - three QPs, three event entries, six events a run, cycle by cycle
       with the two event-read stages and four pipeline stages
     - a QP at most once in the pipeline, never queued while in it and
       queued once, events of a QP in order with none lost or duplicated,
       entries conserved, an active QP is queued or in flight, no hang
     - 503,885

What the models leave out:

- The protocol model takes every packet of a message as one PSN range with
  no PSN wrap, no window limit below the message count, no coalescing timer
  and no second QP. The timer fires only once nothing else can move (plus
  one early expiry), which stands for a timeout longer than any queueing.
  PSN wrap, the 256-packet window and the 16-message limit are covered by
  simulation. The generator puts a packet on the channel as it issues it,
  so the model has no held chunks or reads in flight, and tx_quiet follows
  tx_next alone. Leaving reads in flight out of ``held`` rests on
  simulation (``retry_in_flight``, ``peer_down``).
- The dispatch model has no credit check of network events, no per-QP cap
  and no reserve. Sources wait while no entry is free. ``disp_ok`` is a free
  input each cycle.

Decisions the models forced:

- With the plan's timer rule (cancel when the window empties) the protocol
  model deadlocks when the RX_COMPLETE that carries the last confirmed count
  is skipped or its ACK is lost. The timer therefore runs while any message
  is unconfirmed, and a timeout with an empty window sends a probe (see
  "Timeout"). The case is a directed test (``lost_last_ack``).
- The generator must serve resends ahead of new data, and a timer expiry
  that arrives while resends are still queued in the generator must not
  count against the retry limit faster than the resends can leave. In the
  model the expiry waits for the generator to go quiet. In the RTL a
  timeout acts only once every PSN granted has been sent, and was already
  sent when the timer period began (see "Timeout").
- With the SACK map short of the window, the earlier burst rule (after a
  timeout, resend snd_una and then holes below a SACKed PSN) breaks "every
  timeout paid for by a fault": a PSN past the map costs a timeout of its
  own. The ACK therefore carries the highest PSN received, and a timeout
  with nothing SACKed resends the last PSN sent.
- The scheduler pops a queue from its state at the clock edge. A QP pushed
  in a cycle is dispatched in the next cycle at the earliest, which gives
  the six-cycle loop of a hot QP.
- An enqueue is accepted by the free count at the clock edge, and the last
  flag of a dequeue in the same cycle does not count it. Its notice sets
  hasNewEvents, so the QP returns to the returning queue.
