Design review
=============

The plan was reviewed before design work by reviewers who had no part in it,
working concrete cases through it. A second review of the plan followed. The
table keeps each fault that held, its fix and the test or run that covers it.
Test names are those of ``dv/tests.list`` (run by ``make test``) and of the
unit lists; a row whose test does not pass yet is in the known-issues list of
the README.

.. list-table::
   :header-rows: 1
   :widths: 4 34 10 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - QP opened with initial receive PSN 1000 while placement still holds
       rcv_nxt 0 from the sweep: every packet is out of window and the
       sender dies on retries. The header template was never written either.
     - hang
     - The host interface runs qp_open: work-queue state, header template
       and placement's receive state first, then QP_CMD open. The QP turns
       ready for frames when the pipeline reports the open done.
     - ``psn_reopen``, ``reset_under_traffic``
   * - 2
     - Full window, PSN 5 lost, 6 to 255 arrive. The resent 5 moves rcv_nxt
       to 256 in order and not last, so no ACK goes out and the sender
       times out and resends 5 again.
     - target miss
     - ACK at once when rcv_nxt moves by more than one, while the bitmap is
       not empty, on the last packet of a message and on RX_COMPLETE.
     - ``single_loss_full_window``, ``loss``
   * - 3
     - Finding a hole's SQ slot needs all 16 start PSNs of a QP. With one
       slot a word that is 16 reads and about 42 cycles of retransmit
       response.
     - target miss
     - Start PSNs in 16 lane RAMs read together.
     - ``retx_response``
   * - 4
     - New data backlogged fills all 32 staging slots, so a resend waits up
       to 53 cycles for a slot and then leaves behind 31 staged packets.
     - target miss
     - Two 4 KB staging slots and their read IDs are kept for resends; a
       staged resend leaves at the next packet boundary.
     - ``retx_response_backlog``
   * - 5
     - A doorbell 3 cycles after qp_open finds the QP not yet ready and is
       ignored, so poll_cq never returns.
     - hang
     - The host interface owns the lifecycle and accepts doorbells from the
       open; SEND_WQE queues behind QP_CMD in the QP's list.
     - ``doorbell_after_open``
   * - 6
     - A resend of PSN 104 is queued, the original arrives, the message
       completes and its SQ slot is refilled. The queued resend maps 104
       into the new slot and reads a foreign buffer.
     - data corruption
     - The generator drops at issue any resend outside [snd_una copy,
       tx_next) and looks up each PSN's slot by itself.
     - ``queued_retx_refill``
   * - 7
     - Retry limit with placement writes outstanding: FLUSHED is written,
       the host reposts the buffer, the late writes land in it. Reset and
       re-open with the same PSNs lets old resends in.
     - data corruption
     - Error and reset drain: frames dropped, placement closed, generator
       flushed, a fence on writes and reads issued before, then the
       completions in order. qp_open is refused until then.
     - ``retry_exceeded``, ``reset_under_traffic``, ``psn_reopen``
   * - 8
     - A zero-length post takes zero PSNs and shares its start with the next
       message. Three 2 GB messages at a 256-byte MTU wrap the PSN space.
     - hang, wrong data
     - max(1, ceil(length / MTU)) packets, zero length is one ONLY packet,
       messages up to 16 MB, longer ones complete LENGTH_ERROR unsent.
     - ``zero_length``, ``max_length``, ``over_length``
   * - 9
     - The receiver reports message m complete, the sender frees it, then a
       payload write of m returns SLVERR: m is lost.
     - data corruption
     - The confirmed count moves only at the completion point, after OKAY
       write responses.
     - ``rx_write_error``
   * - 10
     - 16 QPs post 16 × 64 KB: 256 transmit instructions fill the
       generator's FIFO, dispatch stops for every QP and the event buffer
       overflows.
     - target miss
     - Per-QP tx_next and tx_limit in the generator with a ready ring; only
       resends and ACKs are queued.
     - ``loss``, ``retx_response_backlog``
   * - 11
     - A one-beat SACK right behind a 4 KB data frame waits 34 beats in a
       store-and-forward parser, about 61 cycles of retransmit response.
     - target miss
     - Headers are parsed as the frame arrives, ACKs leave at their last
       beat, only data payload goes through the frame FIFO.
     - ``retx_response_behind_data``
   * - 12
     - One read per packet at a 256-byte MTU covers 432 ns of host latency
       with 32 reads, about 86 Gb/s at 1 µs.
     - target miss
     - Reads of up to 4 KB a message chunk into a ring of 128-byte lines.
     - packet generator unit test (MTU 256 at 1 µs read latency)
   * - 13
     - A lost resend causes two timeouts and a go-back over the whole
       window, resending up to 191 delivered packets.
     - target miss
     - A timeout resends snd_una alone; go-back after two timeouts without
       progress covers at most 64 PSNs and skips those marked.
     - ``lost_retx``, ``loss``
   * - 14
     - RX_DATA needs more bits than the event union held.
     - minor
     - 128-bit union; RX_DATA carries outcome, ACK flag, confirmed count,
       rcv_nxt and SACK map (108 bits).
     - elaboration (``make lint``)
   * - 15
     - The network offers at most 0.93 events a cycle, so 95% dispatch
       cannot come from wire traffic alone.
     - minor
     - Measured with the buffer kept loaded by network and host events for
       64 or more QPs after warm-up.
     - ``scheduler``, ``dispatch_loop`` unit tests
   * - 16
     - Under a deep transmit backlog the first packet can still be queued
       when the timer fires, which counts a retry.
     - target miss
     - A timeout reads the generator's tx_next and only restarts the timer
       when snd_una was not sent yet.
     - pipeline unit test (timeout with tx_next at snd_una)
   * - 17
     - The last ACK that carries the confirmed count is lost (or its
       RX_COMPLETE skipped for want of a credit) after the window emptied
       and the timer was cancelled. Nothing provokes another ACK and the
       message never completes. Found in the second review and by the
       protocol model.
     - hang
     - The timer runs while any message is unconfirmed. A timeout with an
       empty window counts a retry and resends the last PSN (GI_PROBE,
       exempt from the snd_una bound), which draws an ACK with the current
       count.
     - ``lost_last_ack``, protocol model
   * - 18
     - Draining does not stop the generator, so reads from reused buffers
       leave after FLUSHED, and an RX_ACK still queued completes a flushed
       message OK.
     - data corruption
     - The drain sends QP_CMD flush. The pipeline marks the context not
       ready (later events are discarded) and flushes the generator; the
       fence starts only after both have confirmed.
     - ``reset_under_traffic``
   * - 19
     - A re-opened QP keeps its old tx_next and start-PSN lanes, so a new
       message maps to the previous session's work entry.
     - data corruption
     - QP_CMD open loads tx_next and invalidates all 16 lanes (GI_OPEN)
       before any SEND_WQE of the new session.
     - ``psn_reopen``, ``reset_under_traffic``
   * - 20
     - One expected message number per resend instruction drops a valid
       resend of a second message's PSN, and a go-back past the last posted
       PSN reads beyond the buffer.
     - target miss, wrong data
     - Resends are issued only in [snd_una copy, tx_next) with a slot
       lookup for each PSN.
     - ``queued_retx_refill``, packet generator unit test
   * - 21
     - Go-back entries take thousands of cycles to send; a few of them fill
       the instruction FIFO and stop dispatch for every QP.
     - target miss
     - Pending resends are a per-QP base and mask in the generator, merged
       on update and served round robin, so dispatch never waits on them.
     - ``peer_down``, and row 26 for the staging
   * - 22
     - A loss burst longer than the SACK map recovers one packet per
       timeout, because each timeout makes progress and go-back never
       starts.
     - target miss
     - Burst recovery: a timeout records tx_next; until snd_una passes it,
       each advancing ACK resends every missing PSN below it once a round,
       without the duplicate threshold.
     - ``loss_burst``, and row 27 for bursts past the SACK map
   * - 23
     - The plan's two-beat header window assumes a transport header beyond
       byte 128, but the longest header set ends at byte 114, so every
       header is in the first beat.
     - minor
     - The parser parses from the first beat alone; no header straddles.
     - parser unit test (two tags, IHL 15, ACK)
   * - 24
     - A host memory fault hits many QPs at once. Payload read errors and
       completion-writer errors wait in two queues of 8, and the second is
       served only while the first is empty, so more than eight failing QPs
       overflow it. The lost QP never drains. A failed completion write
       left a hole in the CQ, on which software waits for ever, and a failed
       wr_id read gave a QP two error completions, its own and the drain's.
     - hang
     - Errors enter the QP pipeline ahead of every other request, one a
       cycle, and the completion writer and the fetch hold theirs until
       taken, so nothing is queued. A failed completion write is written
       again, with DMA_ERROR only on the entry whose error takes its QP out
       of ready, and a rewrite that fails as well puts the ring in error
       (row 31). The drain writes its error status only when no send
       completion of the QP carries DMA_ERROR already.
     - ``host_if`` unit test (errors on 64 QPs in one burst, failed wr_id
       read, failed completion write), ``cmpl_writer``, ``cq_write_beat``
   * - 25
     - Table instructions arrive every cycle (GI_UPDATE for other QPs). They
       take the generator's first stage ahead of every data and resend turn,
       so nothing is sent while they last.
     - target miss
     - A turn that has waited behind table instructions for three cycles
       takes the fourth cycle of the first stage.
     - packet generator unit test (one QP sends at MTU 4 KB while a
       GI_UPDATE arrives every cycle, at least 200 Gb/s on the wire and
       three table instructions in four cycles)
   * - 26
     - Every QP of a peer goes back 64 PSNs at once. Resends read one packet
       at a time into two 4 KB slots, so at 5 us host latency a 64-PSN
       go-back takes about 160 us and 16 of them hold the transmitter for
       milliseconds.
     - target miss
     - Resends draw on the whole pool of 32 read IDs ahead of new data, and
       the two resend slots stay as spares for when new data fills the
       pool.
     - packet generator unit test (8 QPs each go back 64 PSNs at MTU 4 KB,
       1 us and 5 us read latency, done within the wire time at 200 Gb/s
       plus two read latencies, with all 32 pool reads in flight),
       ``retx_response_backlog``
   * - 27
     - A burst of 100 lost packets inside a full window. The SACK map reaches
       64 PSNs and each timeout resends snd_una alone, so recovery takes 38
       timeouts, about 38 ms at a 1 ms timeout. A full event buffer drops
       such bursts by design. Resending every unacknowledged PSN sent before
       a timeout drew 5.5 resends a loss from ACKs sent before it.
     - target miss
     - The ACK carries the receiver's highest PSN. After a timeout each ACK
       of the recovery round resends the holes of the next 64 PSNs below it,
       once a round. With nothing SACKed the timeout resends the last PSN
       sent instead of snd_una, so its ACK reports the highest PSN even when
       the burst took the tail.
     - ``loss_burst`` (at most two timeouts, 1.5 resends a loss),
       ``lost_retx``, ``loss``, ``loss_mixed``, pipeline unit test,
       protocol model
   * - 28
     - Short timers with 16 QPs on one link. A QP's new data waits in the
       generator behind other QPs' packets and its coalesced ACKs come later
       than its timeout, so the timeout resends packets that have arrived:
       about 180 duplicates a direction in ``peer_down``, on QPs that lost
       nothing. Issued data often waits in the generator's read and staging
       path for longer than the timer of 1,024 cycles, so a timeout that
       finds tx_next at snd_nxt still resent 25.
     - target miss
     - A timeout acts only when the generator has issued and sent every
       granted PSN (tx_next at snd_nxt, no returned new-data chunk of the
       QP held) and had already done so when the timer period began
       (tx_quiet), or the period began with the post that started the
       timer. Otherwise it only restarts the timer. A chunk whose read is
       still outstanding does not hold the timeout, so a QP still runs out
       of retries while its reads are in flight (``retry_in_flight``). The
       held answer is read from registers in S3 and applied in S4.
     - ``peer_down`` (QPs of the live peer resend at most 1.5 packets a
       packet lost, none resent), ``tx_pause_timeout``,
       ``retry_in_flight``, pipeline and generator unit tests, protocol
       model
   * - 29
     - The corner-case tests of a timeout meeting the emptying ACK and of a
       timer event at a full buffer pass at 256 QPs, but their cover points
       are never hit there. A covergroup in a module bound into both
       engines sampled engine B alone in Verilator, and both cases happen
       in engine A, so the tests could pass without reaching their case.
     - verification gap
     - Every covergroup is sampled through ``sample()`` from its own
       engine's processes. Each of the five corner cases is counted per
       engine, and its test fails when the count is zero or fewer than two
       cover modules are bound. A timer event waiting at a full buffer with
       none of the causes the specification allows is an assertion.
     - ``timeout_ack_race``, ``timer_full_buffer``,
       ``timer_burst_full_buffer``, ``event_spacing``, ``psn_wrap``,
       ``burst_psn_wrap``, ``late_duplicate``, ``make coverage``
   * - 30
     - A resend dropped at issue (TX_RETX_DROPPED) was never reached by a
       test, so the drop path and its counter were unchecked.
     - verification gap
     - A directed test holds 16 packets of a message in the link and sweeps
       the hold time until an ACK moves snd_una past a resend inside the
       generator's table pipeline.
     - ``retx_dropped_at_issue``
   * - 31
     - A completion write fails and so does its rewrite, on two lines of one
       ring. Each slot stays stale and only a per-ring flag is set, so
       software cannot tell which slot is lost and waits on it for ever.
     - hang
     - The ring enters error at the first failed rewrite. ``CQ_ERR_INDEX``
       gives that slot, no later write of the ring starts, and completions
       not written count in HI_CQ_ERROR until ``CQ_CMD`` sets the ring up
       again.
     - ``cq_rewrite_fail_twice``, ``cmpl_writer``, ``host_if``
   * - 32
     - A QP reaches its retry limit during a MAC pause. When the pause
       ends, 31 frames staged for it still leave, and the peer places and
       may complete messages that the sender reports FLUSHED.
     - data corruption
     - The flush stops the QP's frames in the generator. Frames that have
       not started are dropped and counted in TX_NOT_READY, and the one
       frame whose first beat is already offered is finished. The drain
       ends only after the QP's last beat has left.
     - ``tx_pause_timeout``, ``tx_pause_reset``, packet generator unit test
   * - 33
     - One QP receives at line rate while 16 others complete single-packet
       messages. Placement holds the hot QP's RX_COMPLETE behind its queued
       RX_DATA, and every completion behind it waits too: up to 9,056 cycles
       in the placement unit test.
     - target miss
     - A held completion goes back to the tail of the completion ring, and
       the head is checked against the queued RX_DATA one cycle ahead, so
       other QPs' completions pass it.
     - placement unit test (hot QP beside 16 QPs, wait bound and per-QP
       order), ``hot_cpl_latency``
   * - 34
     - At full size the read of the host interface's QP state RAM feeds
       the QP table's decision in the same cycle and misses 320 MHz by
       83.9 ps in the whole-design netlist.
     - target miss
     - The read is registered in a stage of its own, and a bypass merges
       the words of the three operations ahead, so operations on one QP
       still run back to back.
     - ``make synth``, ``host_if`` unit test
   * - 35
     - The synthesis front end reports reads past the end of a 34-entry
       FIFO and of the 28-entry counter table, and unknown values reaching
       two-state logic, while the elaboration check passes.
     - simulation and netlist may differ
     - Both stores are read through power-of-two tables, the RAM macros are
       black boxes in the check (the unknown values came from their
       simulation model), and the check fails on any warning not waived
       with its reason.
     - ``make elab``
   * - 36
     - Two QPs receive single-packet messages in turn, most of them empty.
       Placement's waiting RX_COMPLETE matched the completion stage's QPN
       also in a cycle without a completion. A held candidate that went back
       to the ring tail then took the stage's stale count, one above its
       own, so an ACK confirmed a message whose write was still unanswered
       and the sender completed it OK.
     - data loss
     - The match includes the completion's valid. Assertions state that a
       waiting count moves with its QP and changes only on a valid
       completion of that QP.
     - placement unit test (short-message phase), ``confirm_count_race``
   * - 37
     - Everything is acknowledged but the confirmed count lags, so a probe
       reads the last message again. The confirming ACK arrives while that
       read is in flight, or before a pending probe is read, and the send
       completes OK while its buffer is still being read.
     - data exposure
     - Every send-done goes with a GI_CONFIRM through the generator's table,
       in order with the QP's resends and probes, and leaves the pipeline
       only when every resend or probe read of the QP below the confirmed
       PSN has returned. A confirmation ends a probe's exemption from the
       lower bound at issue.
     - ``send_done_probe_read``, the send guard of every top-level test,
       packet generator and pipeline unit tests
   * - 38
     - One QP with two receives posted takes two messages, and the first
       write of message 0 fails. Placement asks for DMA_ERROR on both
       completions and the QP table writes both, so the QP reports one
       write failure twice.
     - wrong status
     - The QP table writes FLUSHED, with a zero byte count, for a DMA_ERROR
       request of a QP that is no longer ready.
     - ``dma_error_once``, ``host_if`` unit test
   * - 39
     - A MAC pause of 1,000 cycles meets a message's last frame with a
       timeout of 640 cycles and RETRY_LIMIT 0. held covered the chunk only
       until the framer freed its read ID, so a frame in the framer's output
       buffer or on the stream counted as sent, and the QP failed with
       nothing lost.
     - QP failure
     - held also covers every new-data frame from its take by the output
       stage until its last beat is taken at the transmit port.
     - ``tx_pause_last_frame``, packet generator unit test
   * - 40
     - A register read or write is offered from the first reset cycle. The
       register port's readies and the AXI master's response readies came
       from holding registers that reset keeps empty, so the access was
       taken in reset and never answered.
     - lost access
     - Every ready is gated by a flop that reset clears and the first clock
       edge after reset sets.
     - ``reset_access_held``, the ready check in reset of every top-level
       test, ``host_if`` and ``axi_mux`` unit tests
   * - 41
     - The layout kept rst_n as a false path, so no recovery or removal
       was timed, and the deep units' outputs were held against a port
       clock earlier than the late end of their own BC tree.
     - sign-off gap
     - rst_n is released synchronously to clk. The false path holds for
       synthesis alone, and the layout buffers the net and times recovery
       and removal at both corners. After clock tree synthesis the outputs
       are held against the latest BC register plus 30 ps, the repair after
       global routing pads them 120 ps more for the earlier routed tree, and
       the report check fails when the routed tree ends later than the
       requirement.
     - ``make pnr-unit-UNIT``
   * - 42
     - A timeout acts while a message's first payload read is out, and the
       probe of the same PSN overtakes it and reaches the peer, which
       confirms the message. The confirmation's snapshot took only resend
       and probe reads, so the send completed OK with its first read out.
     - buffer reused early
     - Every payload read, new data included, counts for the snapshot of
       the QP's reads below the confirmed PSN.
     - ``send_done_first_read``, packet generator unit test
   * - 43
     - A send completion waits for its QP's slow resend or probe read. The
       completion FIFO held its head, the generator answered confirmations
       in order and dispatch stopped once the FIFO passed its limit, so other
       QPs' resends waited over 1,000 cycles and an open of another QP did
       not finish before its peer's frames arrived.
     - stall of every QP
     - The completion buffer keeps each QP's requests in order and lets
       other QPs' requests pass. The generator answers confirmations by tag,
       in no order across tags, and send completions that wait together for
       one QP are merged.
     - ``resend_behind_send_done``, ``open_behind_send_done``, pipeline
       and packet generator unit tests, ``pipeline_cq`` proof
