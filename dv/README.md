# Top-level testbench

The testbench joins two engines, A and B, through a link model. Each engine has its own host memory (an AXI4 slave) and its own host, which drives the register port. Every operation the tests issue also goes to one transaction-level model, which predicts the completions of every queue, the bytes of every receive buffer and the headers of every frame, and checks them as they appear. Expected values come only from the interface and specification documents, never from the design.

The host, the link bookkeeping and the tests are classes. The modules only move signals: `nv_tb_axil` serves register requests queued by the host, `nv_tb_axi_mem` serves the engine's bursts from a sparse store, and `nv_tb_link_path` carries frames. Classes wait on `nv_tb_pkg::tick`, raised at every rising clock edge. We keep timed code out of module tasks because Verilator inlines those into one coroutine, which made a 40 MB C++ file.

| File | Contents |
| --- | --- |
| `nv_tb_pkg.sv` | register map, sparse memory store with write regions, completion decode |
| `nv_tb_model.sv` | reference model: completions, receive buffers, wire check of every frame, and the tap on each memory that rebuilds every burst for the model and hands write bursts to listeners |
| `nv_tb_axil.sv` | AXI4-Lite master: `reg_write`, `reg_read` with response check |
| `nv_tb_host.sv` | host operations `qp_open`, `post_send`, `post_recv`, `poll_cq`, `qp_error`, `qp_reset`, `cq_setup` |
| `nv_tb_link.sv` | link paths A to B and back: drop, reorder, duplicate, bad flag, pcap capture, loss counts, a MAC pause held or timed from one edge, a filter hook with which a test drops, delays or holds chosen frames, and a watch of the first beat of every transmitted frame and the first and last beat of every received one |
| `nv_tb_axi_mem.sv` | AXI4 slave memory: latency, backpressure, out-of-order reads, SLVERR injection, burst rule checks |
| `nv_tb_tests.sv` | the tests and the end-of-test checks |
| `nv_tb_directed.sv` | directed tests of selective retransmission, loss recovery and the QP lifecycle, a resend dropped at issue, their link filters, and a monitor of each engine's RX stream and read addresses |
| `nv_tb_recovery.sv` | tests of recovery corners: a timeout against the last ACK, late duplicates, timer expiry into a full event buffer, a skipped RX_COMPLETE, the retry limit with transfers in flight, loss bursts, a MAC pause before the first packet, a QP that reaches its retry limit or is reset during a MAC pause and must start no frame after `QP_STAT` shows it no longer ready, and events at every spacing |
| `nv_tb_scale.sv` | rate tests at host latency (line rate, data under ACK load, resends of 16 QPs at once) and the burst of DMA errors |
| `nv_tb_rx_rate.sv` | receive-path rate tests with hand-built data frames at wire rate (64 KB messages at every MTU, minimum-size frames, bursts of one-beat frames), whose sending peer exists in the model only |
| `nv_tb_hot.sv` | tests of one hot QP (receiving at MTU 256 to 1,024 under loss, reordering and duplicates, sending and receiving at once, beside 63 quiet QPs, and the receive completions of 16 quiet QPs within 2,000 cycles while a hot QP receives at the wire rate) and a check of every ACK frame: cumulative PSN, confirmed count, highest PSN and SACKed PSNs never go back, no SACKed PSN above the highest, and a confirmed message has its last PSN below the cumulative PSN and every payload byte in memory |
| `nv_tb_completions.sv` | completion ring tests with their own poller and the write bursts of the memory tap in `nv_tb_model.sv`, which holds every completion write against the ring sequence and every rewrite of a failed entry against the failed-write rule: wrap on small rings, overrun and return of slots, a failed completion write beat, wr_ids past the work-entry caches, the completion rate, the 16-bit wrap of the producer and work-entry indices, the ring of 2^15 entries filled to overrun, an engine reset with completion writes open, and a ring stopped by failed rewrites and set up again |
| `nv_tb_confirm.sv` | two tests of completion timing, and the send guard bound into each memory. `confirm_count_race` gives two QPs of B single-packet messages in turn (three in four empty, the others 1 to 40 bytes, writes answered in 2 to 40 cycles) from a peer in the model only, judges B's ACKs with the ACK check of `nv_tb_hot.sv`, and counts on each QP the ACKs that leave while the next message has arrived with its write unanswered. `send_done_probe_read` sends one message at a time on one QP with reads answered in 300 to 500 cycles and a timeout of 8 to 30 ticks of 16 cycles, holds the ACK that confirms it until a probe's resend read (ID 0x20 or 0x21) is issued with every PSN acknowledged, and lets it reach A 0 to 40 cycles later |
| `nv_tb_cover.sv` | cover points of the test plan, bound into every engine, which also count the corner cases and check that a timer event never waits at a full event buffer without cause |
| `nv_tb_corner.sv` | the corner-case counts of both engines, which the corner tests read at their end |
| `nv_tb_reset_pause.sv` | tests of a payload write failure that must give one DMA_ERROR receive completion and FLUSHED for the next entry (`dma_error_once`), a MAC pause of 1,000 cycles that meets a two-packet message's second frame at every offset from 4 cycles before its first offer to 15 after, three times each, with a retry limit of 0 (`tx_pause_last_frame`), and a register read of ID or write of TIMER_DIV offered from the first cycle of a reset of 3 to 12 cycles and answered after it (`reset_access_held`) |
| `nv_tb_first_read.sv` | a test of send completion against a message's first payload read (`send_done_first_read`). One QP of A sends twelve single-packet messages of 1 byte to the MTU, one at a time, with a timeout of 2 to 8 ticks of 16 cycles. The first read burst into each send buffer is answered after 900 to 1,500 cycles and every other read after 20 to 60, so a probe's resend read (ID 0x20 or 0x21) returns and draws the confirming ACK while the first read is out. The send guard must judge the OK completion of every round, and the test fails when that case was reached in fewer than half the rounds |
| `nv_tb_open_hold.sv` | `open_behind_send_done`, three rounds on one sending QP of A whose confirming ACK is held until a probe's resend read is issued, that read answered in 1,200 to 1,500 cycles and the ACK let through 0 to 40 cycles after its address. A new QP of A is opened 50 to 150 cycles after the ACK reaches A, and its peer on B posts twelve messages from 600 cycles after the open. No frame of the new QP may be dropped as RX_UNKNOWN_QP. Each round fails unless the probe read was outstanding and the send completion not yet addressed when `QP_CMD` took the open, both seen by taps bound into A's memory and register master |
| `nv_tb_resend_hold.sv` | a test of a resend behind another QP's held send completion (`resend_behind_send_done`). B's ACKs to A's QPs a, b1 to b14 and c are taken off the link and A is given shaped ones. A SACK of a draws a resend read that host memory answers in 1,200 to 1,500 cycles, a and b1 to b14 are confirmed 0 to 20 cycles after its address, and 200 to 300 cycles later a SACK of c with a hole must draw c's resend read within 40 cycles. The test fails unless a's read is still out and a's send completion unwritten when c's SACK is taken |
| `tb_top.sv` | engines, memories, link, 320 MHz clock, random reset length, cycle watchdog |
| `check_pcap.py` | framing check of a capture with scapy |
| `nv_tb_errors.sv` | tests of each receive drop class and placement outcome with hand-built frames, the register map, doorbell and command rules, CQ overrun, AXI error responses, a reset of one engine, the first cycle after reset, a start from random state, and random traffic with errors |
| `top.f`, `tests.list` | file list and test list (`<name> <seed> [plusargs] [@random_start=<module>]`) |

## Running

`make test-top` runs `tests.list` in the simulator, with the tests of `known_failures.list` reported but not failing the target. One test by hand is the simulator's run of `rtl/nv_toe.f` and `dv/top.f` with top `tb_top`, a seed and `+TEST=<name>`. A test marked `@random_start=<module>` runs with that module started from random two-state values, through `SIM_RANDOM_START` of `tools/tools.mk`.

A test ends with `PASS <test>`, or with one `$error` that gives the count and the first error. Every error is printed as it is found. `check_pcap.py` needs scapy (`pip install scapy`); a test with `+PCAP` fails when the check cannot run.

## Checks

- Completions: every field of every entry, in work-entry order per queue, exactly once. Entries that never complete and completions that arrive during the quiet time at the end are errors. Each ring's `CQ_STAT` must show no overrun, no error, a zero `CQ_ERR_INDEX` and the producer index the host consumed.
- Receive buffers: compared when the receive completion is polled, and again when the matching send completion is polled (the send completes only after the data is in the peer's memory). Memory applies a write when its response leaves, so a completion written before its data's response shows as missing data.
- Writes: every written byte must fall in a completion ring or in a posted receive buffer whose completion has not been polled yet.
- Send buffers are overwritten once their OK completion is polled (messages up to 1 MB), so a late read would deliver wrong data.
- Wire: every frame's Ethernet, IPv4 and UDP fields, checksum, ports, destination QPN, PSN, opcode, offset, payload length and payload bytes (while the send is pending).
- AXI: burst size, type, alignment, length and 4 KB rule, ID map, WLAST, full middle strobes, RREADY and BREADY high when data is offered.
- Streams: TKEEP rules on TX, `rx_tready` never low once it has risen.
- Reset: every handshake output known once reset has been applied, and no valid, `rx_tready` or response offered in reset or in the first cycle after it. `rst_n` is applied at a falling edge and released just after a rising edge.
- Readies in reset: `s_axil_awready`, `s_axil_wready`, `s_axil_arready`, `m_axi_rready`, `m_axi_bready` and `rx_tready` low at every rising edge that `rst_n` is low before.
- Counters at the end: `TX_DATA_PKTS` and `TX_RETX_PKTS` against the link's counts and their sum with `TX_ACK_PKTS` against the link's frames, distinct data packets against the model's packet count, no malformed frames, bad-flag count against the link, no overrun, no AXI error unless injected, `HI_CMD_REFUSED` against the refusals the test made, `HI_CQ_ERROR` against the count the test expects (zero unless a ring went into error), and `TX_NOT_READY` zero unless a QP of the engine was reset or drained.
- Send buffers in flight: when the completion write that carries an OK send completion has its address accepted, no payload read (IDs 0x00 to 0x21) whose address was accepted and whose last beat was not yet given may cover a line of that send's buffer, and no payload read issued later may cover one. A line that another send entry, not yet completed OK, also covers is not judged, since the read may be that entry's.
- Ring error: once a rewrite fails, no completion write to that ring may have its address accepted after the error response, until `CQ_CMD` sets the ring up again.

## Plusargs

| Plusarg | Default | Meaning |
| --- | --- | --- |
| `+TEST=` | `one_message` | test name |
| `+MAX_CYCLES=` | 300,000 | watchdog in cycles |
| `+TIMER_DIV=`, `+TIMEOUT_BASE=`, `+RETRY_LIMIT=` | 64, 128, 7 | engine timer settings |
| `+ACK_COALESCE=`, `+DUP_THRESH=` | 4, 3 | engine settings |
| `+SETTLE_CYCLES=` | 500 | wait between posting receives and sends |
| `+QUIET_CYCLES=` | 3,000 | watch for extra completions at the end |
| `+AXI_RD_LAT_MIN=`, `+AXI_RD_LAT_MAX=`, `+AXI_WR_LAT_MIN=`, `+AXI_WR_LAT_MAX=` | 4, 40, 2, 24 | memory latency in cycles |
| `+AXI_READY_PCT=`, `+AXI_VALID_PCT=` | 100 | AW/W/AR ready and R/B valid chance per cycle |
| `+AXI_OOO=`, `+AXI_INTERLEAVE=` | 1, 0 | out-of-order returns across IDs, beat interleaving |
| `+AXI_RD_LAT=`, `+AXI_WR_LAT=` | off | fixed memory latency in cycles, in place of the ranges above |
| `+AXI0_ERR_LO=`, `+AXI0_ERR_HI=` (hex), `+AXI0_ERR_RD_NTH=`, `+AXI0_ERR_WR_NTH=` | off | SLVERR injection on engine A (`AXI1_` for B) |
| `+AXI_WR_ERR_HOLD=` | 0 | with 1, a failed write is not answered until every write error range of its memory has failed a write, which keeps the two failed lines of `cq_rewrite_fail_twice` out together |
| `+HOST_LATENCY=` | 320 | fixed memory latency of `line_rate_*` and `retx_latency_*` in cycles (1,600 in `retx_latency_5us`) |
| `+SMALL_INTERVAL=`, `+RETX_MTU_LOG=` | 4, 12 | cycles between B's short messages in `data_under_acks`, MTU of `retx_latency_*` |
| `+RX_QPS=`, `+RX_MESSAGES=`, `+RX_INTERVAL=`, `+RX_SETTLE=`, `+RX_BACK_TO_BACK=`, `+RX_FIXED_ORDER=`, `+RX_ASCENDING_ORDER`, `+RX_WIRE_PHASE=` | by test, 0 | receiving QPs and messages of `rx_rate_*`, cycles between frames of `rx_rate_min` (wire rate of 60-byte frames, 1.0752), extra cycles before the frames, frames of the MTU tests back to back on the stream rather than the wire, a nonzero seed that gives `rx_rate_min` one order of its QPs for every round in place of a new random order in each, ascending QP order in every round instead, and the fraction of a cycle (0 to below 1) by which every frame of `rx_rate_min` leaves later |
| `+LINK_DROP_PPM=`, `+LINK_DUP_PPM=`, `+LINK_REORDER_PPM=`, `+LINK_BAD_PPM=` | 0 | link faults per million frames |
| `+LINK_REORDER_DEPTH=`, `+LINK_LATENCY=` | 4, 16 | reorder span, link delay in cycles |
| `+LINK_TX_READY_PCT=`, `+LINK_BUBBLE_PCT=` | 100, 0 | TX backpressure, gaps inside RX frames |
| `+AXIL_DELAY_PCT=` | 0 | idle cycles before register valids and readies |
| `+PCAP=` | off | capture prefix, writes `_a2b.pcap` and `_b2a.pcap` and checks them |
| `+CQ_MESSAGES=` | 400, 66,560 | messages of `cq_ring_wrap`, zero-length messages of `cq_index_wrap` |
| `+CQ_PER_QUEUE=` | 4, 24, 8 | sends a QP of `cq_write_beat`, messages a QP and direction of `cq_engine_reset`, sends a QP of `cq_rewrite_fail_twice` |
| `+CQ_QPS=`, `+CQ_ROUNDS=` | 64, 4 | QP pairs and rounds of four messages of `cq_rate` |
| `+HOT_MESSAGES=`, `+HOT_PACE=`, `+HOT_MTU_LOG=` | 32, 1, 8 | 64 KB messages of a hot QP, frames released no faster than 200 Gb/s, hot MTU of `hot_quiet` |
| `+QUIET_QPS=`, `+QUIET_PER_QP=`, `+QUIET_GAP=` | 63 (16 in `hot_cpl_latency`), 8, 40 | quiet QPs of `hot_quiet` and `hot_cpl_latency`, their messages each and mean cycles between quiet posts in `hot_quiet` |
| `+PROBE_ROUNDS=` | 8 | messages of `send_done_probe_read`, one at a time (`+RX_MESSAGES=` gives the messages a QP of `confirm_count_race`, 160) |
| `+VERBOSE=1` | 0 | print every completion |

## Model choices

Where the documents leave a choice open, the model takes the one below.

- A message longer than its receive buffer completes LENGTH_ERROR with the message length as byte count. Its packets that fit the buffer whole are written, and the others are not (the packet rule of receive placement). The sender completes OK.
- A send completion carries the posted length whatever its status, also FLUSHED and error completions. The byte count of a FLUSHED or DMA_ERROR receive completion is not checked.
- During a drain a queue may still complete entries normally, and from its first drain completion on only the drain pattern is accepted: the error status once for the oldest send, then FLUSHED.
- The model ties DMA_ERROR to the transfer that failed, which a tap on each memory reports. No send at or after one whose payload read failed completes normally. The one receive DMA_ERROR goes to the entry whose buffer took the failed write, or to an earlier entry whose completion point came after the error response (the status follows a failed write of the QP), and no receive completion reads DMA_ERROR when no write of the QP failed. A failed wr_id read is not tied to its entry.
- Of the entries of one failed completion write, the first of each QP is written again with DMA_ERROR and every other one with its own status. We take "each QP" to mean the QP, not each of its queues, because the rule is there so that a QP gets no second error completion from the completion writer. A send and a receive of one QP in the same failed write therefore give one DMA_ERROR, on whichever comes first in the line.
- A drain entry (FLUSHED, or the RETRY_EXCEEDED the drain gives the oldest send) keeps its status when it is written again, also as the QP's first entry in the write, and then no entry of that QP in that write takes DMA_ERROR. The drain order puts every drain entry of a QP behind its other completions, so a QP's first entry is a drain entry only when all of its entries in the write are. A send whose own status is DMA_ERROR is written again with DMA_ERROR in either reading.
- When the QP's DMA_ERROR went to a receive entry, no send of the QP carries DMA_ERROR, so the drain gives DMA_ERROR to the oldest send not yet completed, and a send that failed in the same write but was written again with OK counts as completed. The QP then has one DMA_ERROR on each queue.
- A QP gets one DMA_ERROR from the completion writer. Once a completion write holding an entry of the QP has failed, the entries of the QP in a later failed write are written again with their own status, until the QP is opened again. Only `cq_rewrite_fail_twice` fails more than one completion write, and whether its two writes share a QP depends on the run.
- A rewrite that fails as well is not counted among the entries of its write, because it is never written again. The next entry of its QP in that write takes the DMA_ERROR.
- A rewrite that fails puts its ring in error, and `CQ_ERR_INDEX` must then hold the ring index of the lowest slot in the first rewrite burst answered with an error. The ring index of a slot is the count of new slots written before it since `CQ_CMD`.
- The completions of a CQ in error whose write was never issued are its completions since `CQ_CMD` (one for each work entry posted on its queues, every QP being reset before the ring is set up again) less the distinct entries in completion writes to the ring whose address was accepted. An entry whose first write failed and whose rewrite was never issued counts as issued, whatever happened to its rewrite.
- Read data of different IDs is not interleaved beat by beat unless `+AXI_INTERLEAVE=1`. AXI4 allows it, but the interface document does not say whether the engine takes it.
- The backpressure test leaves gaps inside received frames (`+LINK_BUBBLE_PCT`). AXI4-Stream allows them and the interface document does not exclude them.

## Coverage

`make coverage` builds this testbench in Verilator with `LAYOUT=1`, which gives both engines the layout configuration (256 QPs, 1,024 event entries), and runs `tests.list` there beside the unit testbenches. A test folds its QP numbers into the engines' count with `qp_number`, which leaves them unchanged at 4,096 QPs, so every test runs at 256 QPs. A test that could not would be left out in `coverage_skip.list` with its reason. The lines and branches of the testbench itself are not counted (`coverage.vlt`). A known failure (`known_failures.list`) runs on past its errors and its coverage counts, but it does not fail the target.

The cover points are covergroups in `nv_tb_cover.sv`, sampled in both engines. Verilator counts their bins into the coverage data, and the target fails when a bin of this file has no hit, unless `coverage_gaps.list` names the bin with its reason. A listed bin that is hit fails the target too, so the list stays current. The simulator compiles them but reports nothing.

Every covergroup takes its values as arguments of `sample()`, called from the cover module's own processes. Verilator 5.052 builds one class for a covergroup declared in a module that is bound twice, and a covergroup clocked by `@(negedge clk)` then read the signals of engine B in both instances. That is why `timeout_meets_emptying_ack` and both bins of `full_buffer_timer_pending` were never hit at 256 QPs: in `timeout_ack_race`, `timer_full_buffer` and `timer_burst_full_buffer` the expiries and the full buffer are engine A's, and B has no timer running. The stimulus was not at fault. Run in the simulator at 256 QPs (`LAYOUT=1`) and in the Verilator build, those tests reach their cases in engine A, and the covergroup of that build counted a hit of engine B twice.

The corner cases are also counted per cycle into `nv_tb_corner_pkg`, and each corner test fails at its end when its count is zero, when fewer than two cover modules are bound, or when the cover modules saw none of the events its case rests on. This check runs in the simulator and in Verilator alike.

| Test | Case that must be counted |
| --- | --- |
| `event_spacing` | `new_and_return`, either bin |
| `timeout_ack_race` | `timeout_meets_emptying_ack` |
| `timer_full_buffer`, `timer_burst_full_buffer` | `full_buffer_timer_pending` |
| `psn_wrap`, `burst_psn_wrap` | `sender_psn_wrap` and `receiver_psn_wrap` |
| `late_duplicate` | `duplicate_after_completion` |

The replayed ACKs of `event_spacing` met a return of their QP 76 times with `ret_last` clear, and with it set once at 4,096 QPs and never at 256 QPs. A QP's events return once every 7 cycles there, and a return with `ret_last` set needs the next ACK's notice in exactly the cycle after the QP's queue ran empty. The `last` bin is reached in `timeout_ack_race` at 256 QPs, so `event_spacing` requires either bin.

`timeout_ack_race` repeats its sweep around the deadline, up to four passes, until the expiry has met the emptying ACK, because the phase of the timer tick against the post changes from round to round. `timer_full_buffer` loses a further message, up to three, until an expiry has been taken without network room, because an entry freed by the pipeline gives room until the next credit is granted.

`retx_dropped_at_issue` reaches `tx_retx_dropped`. Sixteen originals near the start of a 128 KB message are held back in the link, the SACKs of the packets behind them draw resends, and the hold grows by 4 cycles a round until `TX_RETX_DROPPED` steps, which needs the cumulative ACK of the late originals to pass a resend inside the generator's table pipeline. This took 34 rounds in the simulator, at 4,096 QPs and at 256, and 7 rounds in the Verilator build.

A timer event that waits at a full buffer is not a cover point. The event buffer lets timer and host events use the reserve and has them wait only while no entry is free, and network events go first. The assertion `a_timer_waits_for_cause` of the cover module therefore requires a network event, a host event taken, or no free entry in every cycle where a timer event waits with the network room gone.

| Group | Bin | Hit when |
| --- | --- | --- |
| corner | `new_and_return` | a notice and a return for the same QP reach the scheduler in one cycle, with `ret_last` set and clear |
| corner | `timeout_meets_emptying_ack` | an expiry of a QP is offered to the event buffer in the cycle the ACK that moves its snd_una to snd_nxt is offered there, or in the cycle the pipeline reads that ACK (S2). The ACK is known to empty the window only in S2, which also confirms a meeting at the buffer |
| corner | `sender_psn_wrap` | the pipeline reads an ACK for a QP whose snd_nxt has wrapped past 2^24 while snd_una has not |
| corner | `receiver_psn_wrap` | placement takes PSN 0 of a QP right after PSN 2^24 − 1 of that QP |
| corner | `duplicate_after_completion` | placement judges a packet duplicate whose message already has its completion marker |
| corner | `full_buffer_timer_pending` | the event buffer takes a timer event while it refuses network credits for want of room (`taken`) |
| drop | one bin a class | the counter of that drop class steps (RX_BAD_FLAG to RX_FIFO_FULL, PL_DUPLICATE to PL_COMPLETE_SKIPPED, PP_ACK_IGNORED, PP_STALE_TIMEOUT, PP_NOT_READY, TX_RETX_DROPPED, HI_DB_IGNORED, HI_CQ_OVERRUN, HI_CMD_REFUSED) |
| completion | one bin a status | a completion entry with that status is built for writing |
| qp_state | `open`, `reset_ready`, `retry_exceeded`, `dma_error`, `reset_error`, `drained_reset`, `drained_retry`, `drained_dma` | the QP table writes that change of state, with its cause |
| reset | `engine_reset` | the engine's `rst_n` falls within 32 cycles of a valid on its streams or its AXI master |
| reset | `qp_reset` | a qp_reset of a ready QP is accepted within 32 cycles of such traffic |

### Run time

The builds run side by side. The unit runs start first, and the top-level runs follow with the highest cycle limit first, so that no long run is left alone at the end. `COVERAGE_RUN_JOBS` caps the simulations at once (one a core when it is unset), and each run's wall and processor time are printed. `--shortest-first` of `scripts/coverage.py` turns the top-level order round, which gives partial figures early on a busy machine.

In `make ci` coverage runs beside the other checks, under make's jobserver with `CI_JOBS` jobs (one a core when it is unset). The test, mutant and coverage scripts take a job from it for each simulation or build past their first, SymbiYosys does the same for its tasks, and a Verilator build's compile draws its jobs from there, so no more than `CI_JOBS` of them run at once. Coverage and the top-level tests start first, and `scripts/run_tests.py` also takes its list with the highest cycle limit first. Run on its own, or under make without `-j`, each script keeps its own limit (`--jobs`, `--cores`).

The two-engine model at 256 QPs is slow in Verilator. A top-level test runs at 700 to 3,600 cycles a second of processor time, and the busiest tests at about 1,000. The layout configuration holds over a thousand register-file macro models, and with `-fno-inline` they and their RAM wrappers took about a third of the profile of `one_message`. We compile the top level with its modules inlined, because with `-fno-inline` the model took 1.5 times the processor time on `one_message` (3.5 s and 4.1 s against 2.3 s and 2.4 s). The RTL compiles at -O1 and the testbench classes at -O0. At -O2 the model ran `one_message` no faster (3.3 s against 3.2 s).

### Last measurement

In `make ci` (`.ci/run` on a clean clone, 40.5 minutes with the checks side by side, on a machine that also ran two layouts), every run passed except the listed known failures, whose coverage counts, and the target passed.

| Figure | Value |
| --- | --- |
| lines in `rtl/` | 99.5% (4,004 of 4,023) |
| branches in `rtl/` | 99.3% (1,466 of 1,477), lowest `nv_pkt_gen_table_intake.sv` at 95.5% |
| files below 90% of lines or branches | none |
| cover points hit | 39 of 39 |

Before that, a run at three runs at once on a shared machine failed on three counts, each since dealt with: the two host unit runs stopped at the assertion that a generator pulse is taken, because a forked stimulus loop of the host testbench never stopped in Verilator and sent pulses into the sweep after a reset (mended in the testbench); `hot_receive_1k` seed 63 saw a confirmed count go back between two ACKs (an RX_COMPLETE left placement ahead of an older RX_DATA of its QP, since mended in the RTL); and `pl_complete_skipped`, listed as a gap, was hit, so the gap was removed.

An earlier run at two runs at once and a load of 40 to 70 took 46 min 8 s, with these phases:

| Phase | Wall time | Processor time |
| --- | --- | --- |
| top-level build, inlined, 4 jobs | 1,708 s | |
| top-level build, `-fno-inline`, 6 jobs | 188 s | |
| unit builds, 2 jobs each | 33 s to 1,159 s each (`tb_host` longest) | |
| 25 unit runs | 634 s summed | 144 s |
| 78 top-level runs with a coverage file | 4,622 s summed | 2,236 s |
| merge and report | 12 s | |

The longest runs were `cq_index_wrap` (462 s of processor time), `loss` (217 s), `retx_latency_5us` (146 s) and `retx_latency_1us` (131 s).
