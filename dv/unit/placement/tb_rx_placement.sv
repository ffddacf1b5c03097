// Receive placement unit test
module tb_rx_placement;
  import nv_pkg::*;

  localparam nv_cfg_t CFG = '{
      num_qp: 32,
      num_cq: 16,
      ev_entries: 1024,
      ev_reserved: 64,
      ev_cap_default: 256,
      wqe_slots: 16,
      window: 256,
      max_reads: 32,
      retx_slots: 2,
      rx_fifo_beats: 128
  };

  localparam int NQ = CFG.num_qp;
  localparam int RAND_QPS = 4;  // QPs of the random phase
  localparam int TINY_QPS = 16;  // QPs of the line-rate phase of short messages
  localparam int WATCHDOG = 400000;  // cycles of the whole run
  localparam int STALL_LIMIT = 20000;  // cycles without any handshake
  localparam int FENCE_SLACK = 64;  // cycles from the last old item to fence_done
  localparam int PSN_MASK = 32'h00FF_FFFF;
  localparam int BEAT = 128;
  localparam real WIRE_BYTES_PER_CYCLE = 200.0e9 / 8.0 / 320.0e6;

  // Hot-QP phase: one QP whose RX_DATA stay queued, beside QPs of
  // single-packet messages that each wait for their RX_COMPLETE
  localparam int HOT_QP = 16;
  localparam int HOT_OTHERS = 16;  // QPs 0 to 15
  localparam int HOT_MESSAGES = 8;  // 64 KB messages at MTU 256, beside the other QPs
  localparam int ALONE_MESSAGES = 6;  // then alone, with a pause inside each
  localparam int HOT_PAUSE = 200;  // cycles
  localparam int EV_READY_PCT = 10;  // event port in the hot phase
  localparam int EV_GAP_MAX = 5;  // cycles in a row the event port refuses, at most
  localparam int CPL_WAIT_LIMIT = 32;  // RX_COMPLETE waits no longer behind RX_DATA
  // Wait of an RX_COMPLETE whose QP has no RX_DATA queued: each completion
  // queued ahead of it, and its own, take a check cycle, a state read, the
  // wait behind RX_DATA and the longest refusal of the event port, and the
  // event then waits at most one refusal more on the port.
  localparam int HOT_BOUND = (HOT_OTHERS + 1) * (CPL_WAIT_LIMIT + 3 + EV_GAP_MAX) + EV_GAP_MAX + 2;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT
  logic         init_done;
  logic         pkt_valid;
  logic         pkt_ready;
  nv_rx_pkt_t   pkt;
  logic         beat_valid;
  logic         beat_ready;
  nv_rx_beat_t  beat;
  logic         rcv_init_valid;
  nv_rcv_init_t rcv_init;
  logic         rq_fill_valid;
  nv_rq_fill_t  rq_fill;
  logic         rx_ev_valid;
  logic         rx_ev_ready;
  nv_rx_event_t rx_ev;
  logic         rcq_req_valid;
  logic         rcq_req_ready;
  nv_rcq_req_t  rcq_req;
  logic         aw_valid;
  logic         aw_ready;
  nv_axi_a_t    aw;
  logic         w_valid;
  logic         w_ready;
  nv_axi_w_t    w;
  logic         b_valid;
  logic         b_ready;
  nv_axi_b_t    b;
  logic         fence_req;
  logic         fence_done;
  nv_cnt_vec_t  cnt_inc;

  nv_rx_placement #(
      .CFG(CFG)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .csr           ('0),
      .init_done     (init_done),
      .pkt_valid     (pkt_valid),
      .pkt_ready     (pkt_ready),
      .pkt           (pkt),
      .beat_valid    (beat_valid),
      .beat_ready    (beat_ready),
      .beat          (beat),
      .rcv_init_valid(rcv_init_valid),
      .rcv_init      (rcv_init),
      .rq_fill_valid (rq_fill_valid),
      .rq_fill       (rq_fill),
      .rx_ev_valid   (rx_ev_valid),
      .rx_ev_ready   (rx_ev_ready),
      .rx_ev         (rx_ev),
      .rcq_req_valid (rcq_req_valid),
      .rcq_req_ready (rcq_req_ready),
      .rcq_req       (rcq_req),
      .aw_valid      (aw_valid),
      .aw_ready      (aw_ready),
      .aw            (aw),
      .w_valid       (w_valid),
      .w_ready       (w_ready),
      .w             (w),
      .b_valid       (b_valid),
      .b_ready       (b_ready),
      .b             (b),
      .fence_req     (fence_req),
      .fence_done    (fence_done),
      .cnt_inc       (cnt_inc)
  );

  // ERRORS
  int errors = 0;

  function automatic void fail(string text);
    errors++;
    $error("tb_rx_placement: %s", text);
    if (errors >= 20) $fatal(1, "tb_rx_placement: too many errors");
  endfunction

  function automatic int rnd(int lo, int hi);
    return lo + int'($urandom_range(hi - lo));
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic int unsigned psn_add(int unsigned a, int unsigned n);
    return (a + n) & PSN_MASK;
  endfunction

  function automatic int unsigned psn_sub(int unsigned a, int unsigned n);
    return (a - n) & PSN_MASK;
  endfunction

  // Payload bytes depend on the QP, its session, the message and the offset,
  // so a resent packet carries the same bytes.
  function automatic byte unsigned pdata(int q, int session, int msn, int off);
    return byte'((q * 73) ^ (session * 151) ^ (msn * 29) ^ off ^ (off >> 7) * 13 ^ (off >> 13));
  endfunction

  // RUN SETTINGS
  int cycle = 0;
  int last_progress = 0;
  bit line_mode = 0;  // all readies high, arrivals at line rate
  bit hot_mode = 0;  // event port throttled, frames made as they are taken
  bit hot_on = 0;  // hot-phase frames are made
  bit short_on = 0;  // short-message frames are made
  int ev_refused = 0;  // cycles the event port has refused in a row
  int p_aw_ready = 70;
  int p_w_ready = 80;
  int p_ev_ready = 75;
  int p_rcq_ready = 70;
  int p_pkt_valid = 85;
  int p_beat_valid = 90;
  int b_lat_lo = 1;
  int b_lat_hi = 60;
  bit b_from_aw = 0;  // response latency counted from the address instead of the last beat
  int err_per_mille = 4;  // SLVERR responses
  int p_fill = 30;  // host posts in a cycle, percent
  bit gen_on = 0;
  bit finishing = 0;

  // PER-QP MODEL
  // Messages of the current session, indexed by message number.
  typedef struct {
    int unsigned     start;       // first PSN
    int unsigned     length;
    int unsigned     npkts;
    bit              last_known;
    int unsigned     last_psn;
    int unsigned     bytes;
    bit              lenerr;
    longint unsigned buf_addr;
    int unsigned     buf_len;
  } msg_t;

  typedef struct {
    int          seq;
    int unsigned rcv_nxt;
    sack_t       sack;
  } hist_t;

  typedef enum int {
    QS_IDLE,
    QS_OPEN,
    QS_CLOSING,  // close sent, fence to run
    QS_FENCED    // waiting for the last RX_COMPLETE and the queued frames
  } qstate_e;

  qstate_e q_state[NQ];
  bit q_open[NQ];
  int q_session[NQ];
  int unsigned q_mtu_log[NQ];
  int unsigned q_rcv_nxt[NQ];
  bit q_rel[NQ][256];  // q_rel[q][i]: PSN rcv_nxt + i received
  int q_cpl_msn[NQ];  // markers made
  int q_cpl_taken[NQ];  // completion requests taken
  int q_ack_cap[NQ];  // confirmed count held at the first DMA_ERROR, -1 before
  int q_err_from[NQ];  // first burst of the session
  int q_next_post[NQ];
  int unsigned q_snd_nxt[NQ];  // next new PSN of the sender
  int q_last_cpl_ev[NQ];  // count of the last RX_COMPLETE
  int q_queued[NQ];  // frames waiting in the drivers
  int q_last_conf[NQ];  // count of the last RX_DATA
  int q_last_conf_session[NQ];
  int q_post_hold[NQ];  // no buffers posted before this cycle
  int q_data_out[NQ];  // cycle of the last RX_DATA taken on the event port
  int q_cpl_since[NQ];  // cycle of the oldest completion not yet sent as RX_COMPLETE, -1 for none
  int q_hot_next[NQ];  // hot phase: cycle of the next message, -1 while one is on its way
  bit q_late_sent[NQ];  // a late packet of the closed session goes ahead of the open
  msg_t q_msgs[NQ][$];
  hist_t q_hist[NQ][$];
  bit slot_valid[NQ][16];
  int slot_tag[NQ][16];
  longint unsigned slot_addr[NQ][16];
  int unsigned slot_len[NQ][16];
  int q_err_bursts[NQ][$];  // global indices of failed bursts
  int q_mark_pos[NQ][$];  // bursts issued before each marker of the session

  longint unsigned next_buf = 64'h0000_0012_3400_0000;

  // EXPECTATIONS
  typedef struct {
    int             qpn;
    nv_rx_outcome_e outcome;
    int unsigned    rcv_nxt;
    sack_t          sack;
    bit             ack_now;
    int unsigned    psn;
    int             conf_lo;
    int             conf_hi;
    int             seq;
    int             session;
    bit             err;      // a write of the session had failed when the packet was taken
  } exp_data_t;

  typedef struct {
    int          qpn;
    int          msn;
    int unsigned bytes;
    bit          lenerr;
    int          burst_pos;  // bursts issued before the marker
    int          err_from;
    int          made_at;
  } exp_cpl_t;

  typedef struct {
    longint unsigned addr;
    int              beats;
    int              qpn;
  } exp_burst_t;

  int           burst_qpn                                     [int];
  exp_data_t    exp_data                                      [$];
  exp_cpl_t     exp_cpl                                       [$];
  exp_burst_t   exp_burst                                     [$];
  int           bursts_made = 0;
  int           cpls_made = 0;
  int           pkts_taken = 0;
  int           beats_made = 0;  // beats of the packets taken
  int           beats_taken = 0;
  int           bursts_seen = 0;
  int           b_given = 0;
  int           cpls_taken = 0;
  byte unsigned exp_mem                                       [longint unsigned];
  bit           mem_written                                   [longint unsigned];
  int           count_outcome                                 [5];
  int           count_cnt                                     [5];

  // BUFFERS
  function automatic longint unsigned alloc(int unsigned length);
    longint unsigned addr;
    next_buf = next_buf + 64'(rnd(0, 3) * 4096);
    if (chance(30)) begin
      // Close below a 4 KB boundary
      addr = (next_buf | 64'hFFF) - 64'(rnd(0, 200));
    end else begin
      addr = next_buf + 64'(rnd(0, 4095));
    end
    next_buf = ((addr + 64'(length) + 64'd8191) >> 12) << 12;
    return addr;
  endfunction

  // MESSAGE PLAN
  function automatic int unsigned pick_length(int q);
    int mtu = 1 << q_mtu_log[q];
    int roll = rnd(0, 99);
    if (roll < 6) return 0;
    if (roll < 45) return rnd(1, mtu);
    if (roll < 85) return rnd(mtu + 1, 6 * mtu);
    if (roll < 97) return rnd(6 * mtu, 40 * mtu > 65536 ? 65536 : 40 * mtu);
    return 65536;
  endfunction

  // Kinds of session: mixed lengths, 64 KB messages, one or two bytes
  localparam int PLAN_MIXED = 0;
  localparam int PLAN_LARGE = 1;
  localparam int PLAN_TINY = 2;
  localparam int PLAN_SHORT = 3;  // mostly empty, the others 1 to 40 bytes

  function automatic void plan_session(int q, int unsigned psn, int kind, int messages);
    q_msgs[q].delete();
    for (int m = 0; m < messages; m++) begin
      msg_t msg;
      msg = '{default: 0};
      msg.start = psn;
      if (kind == PLAN_LARGE) msg.length = 65536;
      else if (kind == PLAN_TINY) msg.length = rnd(1, 2);
      else if (kind == PLAN_SHORT) msg.length = chance(70) ? 0 : rnd(1, 40);
      else msg.length = pick_length(q);
      msg.npkts = (msg.length == 0) ? 1 : (msg.length + (1 << q_mtu_log[q]) - 1) >> q_mtu_log[q];
      q_msgs[q].push_back(msg);
      psn = psn_add(psn, msg.npkts);
    end
  endfunction

  // Message holding a PSN of the session, or -1
  function automatic int msg_of(int q, int unsigned psn);
    int lo = 0;
    int hi = q_msgs[q].size() - 1;
    if (hi < 0) return -1;
    if (psn_sub(
            psn, q_msgs[q][0].start
        ) >= psn_sub(
            psn_add(q_msgs[q][hi].start, q_msgs[q][hi].npkts), q_msgs[q][0].start
        )) begin
      return -1;
    end
    while (lo < hi) begin
      int mid = (lo + hi + 1) / 2;
      if (psn_sub(psn, q_msgs[q][0].start) >= psn_sub(q_msgs[q][mid].start, q_msgs[q][0].start))
        lo = mid;
      else hi = mid - 1;
    end
    return lo;
  endfunction

  function automatic int unsigned plan_end(int q);
    int last = q_msgs[q].size() - 1;
    return psn_add(q_msgs[q][last].start, q_msgs[q][last].npkts);
  endfunction

  // FRAMES
  typedef struct {
    nv_rx_pkt_t hdr;
    int         session;
    int         nbeats;
    longint     arrive;   // earliest cycle it may be offered
  } frame_t;

  frame_t       pkt_q           [$];
  nv_rx_beat_t  beat_q          [$];
  longint       beat_arrive_q   [$];
  byte unsigned payload_q       [$] [$];  // payload bytes of each queued header

  real          wire_time = 0.0;

  function automatic void make_frame(int q, int unsigned psn);
    int           m;
    int           mtu;
    nv_rx_pkt_t   h;
    int           start;
    int           len;
    int           frame_len;
    int           nbeats;
    int           idx;
    byte unsigned bytes     [$];
    byte unsigned frame     [$];
    frame_t       f;
    m = msg_of(q, psn);
    if (m < 0) return;
    mtu = 1 << q_mtu_log[q];
    idx = int'(psn_sub(psn, q_msgs[q][m].start));
    h = '0;
    h.qpn = qpn_t'(q);
    h.psn = psn_t'(psn);
    h.msn = msn_t'(m);
    h.offset = idx * mtu;
    len             = (q_msgs[q][m].length == 0) ? 0 :
                      ((q_msgs[q][m].length - idx * mtu) > mtu ? mtu : q_msgs[q][m].length - idx * mtu);
    h.payload_len = 13'(len);
    if (q_msgs[q][m].npkts == 1) h.opcode = OP_ONLY;
    else if (idx == 0) h.opcode = OP_FIRST;
    else if (idx == int'(q_msgs[q][m].npkts) - 1) h.opcode = OP_LAST;
    else h.opcode = OP_MIDDLE;
    start               = line_mode ? 58 : rnd(58, 106);
    h.payload_start     = 7'(start);
    h.has_payload_beats = (len != 0);

    for (int i = 0; i < len; i++) bytes.push_back(pdata(q, q_session[q], m, h.offset + i));
    frame_len = start + len;
    if (frame_len < 60) frame_len = 60;
    if (!line_mode && len != 0 && chance(4)) frame_len += rnd(1, 300);
    nbeats = (frame_len + BEAT - 1) / BEAT;

    if (line_mode) begin
      wire_time = wire_time + real'(frame_len + 24) / WIRE_BYTES_PER_CYCLE;
    end
    f.hdr     = h;
    f.session = q_session[q];
    f.nbeats  = len != 0 ? nbeats : 0;
    f.arrive  = line_mode ? longint'(wire_time) : 0;
    pkt_q.push_back(f);
    payload_q.push_back(bytes);
    q_queued[q]++;

    if (len != 0) begin
      for (int k = 0; k < nbeats * BEAT; k++) begin
        if (k >= start && k < start + len) frame.push_back(bytes[k-start]);
        else frame.push_back(byte'($urandom));
      end
      for (int bt = 0; bt < nbeats; bt++) begin
        nv_rx_beat_t one;
        for (int k = 0; k < BEAT; k++) one.data[8*k+:8] = frame[bt*BEAT+k];
        one.last = (bt == nbeats - 1);
        beat_q.push_back(one);
        beat_arrive_q.push_back(f.arrive);
      end
    end
  endfunction

  // REFERENCE MODEL OF THE RECEIVE RULES
  function automatic void model_open(int q, int unsigned psn);
    q_open[q]        = 1;
    q_rcv_nxt[q]     = psn;
    q_cpl_msn[q]     = 0;
    q_cpl_taken[q]   = 0;
    q_ack_cap[q]     = -1;
    q_next_post[q]   = 0;
    q_err_from[q]    = bursts_made;
    q_last_cpl_ev[q] = 0;
    q_mark_pos[q].delete();
    for (int i = 0; i < 256; i++) q_rel[q][i] = 0;
    for (int s = 0; s < 16; s++) slot_valid[q][s] = 0;
    q_snd_nxt[q]   = psn;
    q_state[q]     = QS_OPEN;
    // Packets of a new session may come before its first buffers.
    q_post_hold[q] = line_mode ? 0 : cycle + rnd(0, 300);
    q_hist[q].delete();
    q_hist[q].push_back('{seq: pkts_taken - 1, rcv_nxt: psn, sack: '0});
  endfunction

  function automatic void model_fill(int q, int m);
    int s = m % 16;
    slot_valid[q][s] = 1;
    slot_tag[q][s]   = m;
    slot_addr[q][s]  = q_msgs[q][m].buf_addr;
    slot_len[q][s]   = q_msgs[q][m].buf_len;
  endfunction

  function automatic void model_packet(nv_rx_pkt_t h, byte unsigned bytes[$], int seq);
    int             q = int'(h.qpn);
    int             m = int'(h.msn);
    int             s = m % 16;
    int unsigned    d;
    int unsigned    moved;
    bit             last;
    bit             empty;
    nv_rx_outcome_e oc;
    exp_data_t      e;
    d    = psn_sub(32'(h.psn), q_rcv_nxt[q]);
    last = (h.opcode == OP_LAST) || (h.opcode == OP_ONLY);
    if (!q_open[q]) oc = RXO_NO_BUFFER;
    else if (d >= 32'h0080_0000) oc = RXO_DUPLICATE;
    else if (d >= 256) oc = RXO_OUT_OF_WINDOW;
    else if (q_rel[q][d]) oc = RXO_DUPLICATE;
    else if (!slot_valid[q][s] || slot_tag[q][s] != m) oc = RXO_NO_BUFFER;
    else if (longint'(h.offset) + longint'(h.payload_len) > longint'(slot_len[q][s]))
      oc = RXO_LENGTH_ERROR;
    else oc = RXO_ACCEPTED;
    count_outcome[int'(oc)]++;
    if (line_mode && oc != RXO_ACCEPTED)
      fail($sformatf(
           "line-rate phase: QP %0d PSN 0x%0h message %0d %s (posted %0d, completed %0d, cycle %0d)",
           q,
           h.psn,
           m,
           oc.name(),
           q_next_post[q],
           q_cpl_taken[q],
           cycle
           ));

    if (oc == RXO_ACCEPTED || oc == RXO_LENGTH_ERROR) begin
      q_rel[q][d] = 1;
      if (last) begin
        q_msgs[q][m].last_known = 1;
        q_msgs[q][m].last_psn   = 32'(h.psn);
        q_msgs[q][m].bytes      = h.offset + 32'(h.payload_len);
      end
      if (oc == RXO_LENGTH_ERROR) q_msgs[q][m].lenerr = 1;
    end

    if (oc == RXO_ACCEPTED && h.payload_len != 0) begin
      longint unsigned dest = slot_addr[q][s] + 64'(h.offset);
      int beats = int'(((dest & 127) + 64'(h.payload_len) + 127) >> 7);
      int first = 32 - int'((dest >> 7) & 31);
      if (first > beats) first = beats;
      exp_burst.push_back('{addr: dest & ~64'd127, beats: first, qpn: q});
      burst_qpn[bursts_made] = q;
      bursts_made++;
      if (first < beats) begin
        exp_burst.push_back('{addr: (dest & ~64'd127) + 64'(first * BEAT), beats: beats - first,
                            qpn: q});
        burst_qpn[bursts_made] = q;
        bursts_made++;
      end
      for (int i = 0; i < int'(h.payload_len); i++) begin
        if (exp_mem.exists(dest + 64'(i)))
          fail($sformatf("model: byte 0x%0h written twice", dest + 64'(i)));
        exp_mem[dest+64'(i)] = bytes[i];
      end
    end

    // Advance over the run of received PSNs, then make markers.
    moved = 0;
    while (q_rel[q][0]) begin
      for (int i = 0; i < 255; i++) q_rel[q][i] = q_rel[q][i+1];
      q_rel[q][255] = 0;
      q_rcv_nxt[q]  = psn_add(q_rcv_nxt[q], 1);
      moved++;
    end
    while (q_cpl_msn[q] < q_msgs[q].size() && q_msgs[q][q_cpl_msn[q]].last_known && psn_sub(
        q_msgs[q][q_cpl_msn[q]].last_psn, q_rcv_nxt[q]
    ) >= 32'h0080_0000) begin
      msg_t mm = q_msgs[q][q_cpl_msn[q]];
      exp_cpl.push_back('{qpn: q, msn: q_cpl_msn[q], bytes: mm.bytes, lenerr: mm.lenerr,
                        burst_pos: bursts_made, err_from: q_err_from[q], made_at: cycle});
      q_mark_pos[q].push_back(bursts_made);
      cpls_made++;
      q_cpl_msn[q]++;
    end

    empty = 1;
    for (int i = 0; i < 256; i++) if (q_rel[q][i]) empty = 0;
    e.qpn     = q;
    e.outcome = oc;
    e.rcv_nxt = q_rcv_nxt[q];
    for (int i = 0; i < 64; i++) e.sack[i] = q_rel[q][i+1];
    e.ack_now = !(oc == RXO_ACCEPTED && moved == 1 && empty && !last);
    e.psn     = 32'(h.psn);
    e.conf_lo = q_cpl_taken[q];
    e.conf_hi = q_cpl_msn[q];
    e.seq     = seq;
    e.session = q_session[q];
    e.err     = q_error_seen(q);
    exp_data.push_back(e);
    q_hist[q].push_back('{seq: seq, rcv_nxt: q_rcv_nxt[q], sack: e.sack});
  endfunction

  // DRIVERS
  int fill_q_next = 0;

  // Heads of the queues; what was taken this cycle is already popped.
  task automatic drive_pkt();
    if ((!pkt_valid || pkt_ready) && pkt_q.size() != 0 && longint'(cycle) >= pkt_q[0].arrive
        && (line_mode || chance(
            p_pkt_valid
        ))) begin
      pkt_valid <= 1'b1;
      pkt       <= pkt_q[0].hdr;
    end else if (pkt_valid && pkt_ready) begin
      pkt_valid <= 1'b0;
    end
  endtask

  task automatic drive_beat();
    if ((!beat_valid || beat_ready) && beat_q.size() != 0 && longint'(cycle) >= beat_arrive_q[0]
        && (line_mode || chance(
            p_beat_valid
        ))) begin
      beat_valid <= 1'b1;
      beat       <= beat_q[0];
    end else if (beat_valid && beat_ready) begin
      beat_valid <= 1'b0;
    end
  endtask

  // AXI WRITE SLAVE
  typedef struct {
    longint unsigned addr;
    int              len;
    int              index;
    int              taken_at;
  } aw_rec_t;

  typedef struct {
    int     index;
    longint due;
  } b_rec_t;

  aw_rec_t aw_pending     [$];
  b_rec_t  b_pending      [$];
  int      w_beat = 0;
  longint  b_last_due = 0;

  task automatic slave_sample();
    if (aw_valid && aw_ready) begin
      aw_rec_t r;
      if (exp_burst.size() == 0) begin
        fail($sformatf("unexpected write burst at 0x%0h", aw.addr));
      end else begin
        exp_burst_t e = exp_burst.pop_front();
        if (aw.addr !== e.addr || int'(aw.len) != e.beats - 1 || aw.id !== AXI_ID_PLACEMENT)
          fail($sformatf(
               "burst %0d: addr 0x%0h len %0d id %0d, expected addr 0x%0h len %0d",
               bursts_seen,
               aw.addr,
               aw.len,
               aw.id,
               e.addr,
               e.beats - 1
               ));
      end
      if (aw.addr[6:0] != 0) fail("burst address not aligned to 128 bytes");
      if ((aw.addr & 64'hFFF) + (64'(aw.len) + 1) * 128 > 4096)
        fail("burst crosses a 4 KB boundary");
      r.addr     = aw.addr;
      r.len      = int'(aw.len);
      r.index    = bursts_seen;
      r.taken_at = cycle;
      aw_pending.push_back(r);
      bursts_seen++;
    end
    if (w_valid && w_ready) begin
      aw_rec_t r;
      if (aw_pending.size() == 0) begin
        fail("write data without a burst");
      end else begin
        r = aw_pending[0];
        for (int k = 0; k < BEAT; k++) begin
          if (w.strb[k]) begin
            longint unsigned a = r.addr + 64'(w_beat * BEAT + k);
            if (!exp_mem.exists(a))
              fail($sformatf("write to 0x%0h, which no accepted packet covers", a));
            else if (mem_written.exists(a)) fail($sformatf("byte 0x%0h written twice", a));
            else if (exp_mem[a] !== w.data[8*k+:8])
              fail($sformatf("byte 0x%0h: 0x%0h, expected 0x%0h", a, w.data[8*k+:8], exp_mem[a]));
            mem_written[a] = 1;
          end
        end
        if (w.last !== (w_beat == r.len))
          fail($sformatf("WLAST %0b on beat %0d of %0d", w.last, w_beat, r.len + 1));
        if (w_beat == r.len) begin
          b_rec_t br;
          longint due = longint'(b_from_aw ? r.taken_at : cycle) + longint'(rnd(b_lat_lo, b_lat_hi));
          if (due <= longint'(cycle)) due = longint'(cycle) + 1;
          if (due <= b_last_due) due = b_last_due + 1;
          b_last_due = due;
          br.index   = r.index;
          br.due     = due;
          b_pending.push_back(br);
          void'(aw_pending.pop_front());
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
    end
    if (b_valid) begin
      if (!b_ready) fail("b_ready low");
      b_given++;
    end
  endtask

  // Failed bursts are recorded by global index and by QP.
  task automatic slave_drive();
    aw_ready <= line_mode || chance(p_aw_ready);
    w_ready  <= (aw_pending.size() != 0) && (line_mode || chance(p_w_ready));
    b_valid  <= 1'b0;
    if (b_pending.size() != 0 && longint'(cycle) + 1 >= b_pending[0].due) begin
      b_rec_t br = b_pending.pop_front();
      bit     err = !line_mode && (rnd(0, 999) < err_per_mille);
      int     q = burst_qpn[br.index];
      b_valid <= 1'b1;
      b.id    <= AXI_ID_PLACEMENT;
      b.resp  <= err ? 2'b10 : AXI_OKAY;
      if (err) q_err_bursts[q].push_back(br.index);
    end
  endtask

  // EVENT AND COMPLETION CHECKS
  int data_seen = 0;
  int cpl_ev_seen = 0;

  task automatic check_event();
    nv_ev_rx_data_t     d;
    nv_ev_rx_complete_t c;
    int                 q;
    if (!(rx_ev_valid && rx_ev_ready)) return;
    q = int'(rx_ev.ev.qpn);
    if (rx_ev.ev.kind == EV_RX_DATA) begin
      exp_data_t e;
      d = rx_ev.ev.body.rx_data;
      if (!rx_ev.credited) fail("RX_DATA without credit");
      if (exp_data.size() == 0) begin
        fail("unexpected RX_DATA");
        return;
      end
      e = exp_data.pop_front();
      data_seen++;
      if (q != e.qpn || d.outcome !== e.outcome || d.rcv_nxt !== psn_t'(e.rcv_nxt) || d.sack !== e.sack
          || d.ack_now !== e.ack_now)
        fail($sformatf(
             {
               "RX_DATA %0d: QP %0d %s rcv_nxt 0x%0h sack 0x%0h ack_now %0b, ",
               "expected QP %0d %s rcv_nxt 0x%0h sack 0x%0h ack_now %0b"
             },
             e.seq,
             q,
             d.outcome.name(),
             d.rcv_nxt,
             d.sack,
             d.ack_now,
             e.qpn,
             e.outcome.name(),
             e.rcv_nxt,
             e.sack,
             e.ack_now
             ));
      if (e.session != q_last_conf_session[q]) q_last_conf[q] = 0;
      // A failed write holds the count: below the window then, never past the failed message
      // A packet of a closed session may be checked after the reopen.
      if (e.session == q_session[q]) e.err = q_error_seen(q);
      if ((int'(d.conf_msn) < e.conf_lo && !e.err) || int'(d.conf_msn) > e.conf_hi
          || int'(d.conf_msn) < q_last_conf[q] || (q_ack_cap[q] >= 0 && int'(d.conf_msn) > q_ack_cap[q]))
        fail($sformatf(
             "RX_DATA %0d: confirmed count %0d outside [%0d, %0d] or below %0d",
             e.seq,
             d.conf_msn,
             e.conf_lo,
             e.conf_hi,
             q_last_conf[q]
             ));
      // The ACKs built from both kinds must never go back
      if (e.session == q_session[q] && int'(d.conf_msn) < q_last_cpl_ev[q])
        fail($sformatf("RX_DATA %0d: confirmed count %0d below the last RX_COMPLETE's %0d",
                       e.seq, d.conf_msn, q_last_cpl_ev[q]));
      if (e.session == q_session[q]) check_answered(q, int'(d.conf_msn), "RX_DATA");
      q_last_conf[q]         = int'(d.conf_msn);
      q_last_conf_session[q] = e.session;
      q_data_out[q]          = cycle;
      if (d.spare != 0) fail("RX_DATA spare bits set");
      if (d.psn_low !== 9'(e.psn)) fail($sformatf("RX_DATA %0d: PSN bits 0x%0h, expected 0x%0h", e.seq, d.psn_low, 9'(e.psn)));
      while (q_hist[q].size() > 1 && q_hist[q][0].seq < e.seq) void'(q_hist[q].pop_front());
    end else if (rx_ev.ev.kind == EV_RX_COMPLETE) begin
      bit found = 0;
      c = rx_ev.ev.body.rx_complete;
      cpl_ev_seen++;
      if (rx_ev.credited) fail("RX_COMPLETE with credit");
      // After a failed write, a late RX_COMPLETE repeats the held count
      if (q < NQ && !q_open[q] && q_state[q] == QS_IDLE && q_ack_cap[q] >= 0
          && int'(c.conf_msn) == q_ack_cap[q])
        return;
      if (q >= NQ || !q_open[q] && q_state[q] == QS_IDLE) begin
        fail($sformatf("RX_COMPLETE for QP %0d", q));
        return;
      end
      if ((int'(c.conf_msn) <= q_last_cpl_ev[q] && !q_error_seen(q)) || int'(c.conf_msn) < q_last_cpl_ev[q]
          || int'(c.conf_msn) > q_cpl_msn[q] || (q_ack_cap[q] >= 0 && int'(c.conf_msn) > q_ack_cap[q]))
        fail($sformatf(
             "RX_COMPLETE QP %0d count %0d, last %0d, markers %0d",
             q,
             c.conf_msn,
             q_last_cpl_ev[q],
             q_cpl_msn[q]
             ));
      if (q_last_conf_session[q] == q_session[q] && int'(c.conf_msn) < q_last_conf[q])
        fail($sformatf("RX_COMPLETE QP %0d count %0d below the last RX_DATA's %0d", q, c.conf_msn,
                       q_last_conf[q]));
      check_answered(q, int'(c.conf_msn), "RX_COMPLETE");
      q_last_cpl_ev[q] = int'(c.conf_msn);
      for (int i = 0; i < q_hist[q].size(); i++) begin
        if (q_hist[q][i].rcv_nxt == int'(c.rcv_nxt) && q_hist[q][i].sack == c.sack) found = 1;
      end
      if (!found)
        fail($sformatf(
             "RX_COMPLETE QP %0d rcv_nxt 0x%0h sack 0x%0h is no state since the last RX_DATA",
             q,
             c.rcv_nxt,
             c.sack
             ));
      // Order rule: every RX_DATA of the QP made before the state it carries
      // has left, so the state is that of the QP's last RX_DATA out.
      else if (q_hist[q][0].rcv_nxt != int'(c.rcv_nxt) || q_hist[q][0].sack != c.sack)
        fail($sformatf(
             "RX_COMPLETE QP %0d rcv_nxt 0x%0h left ahead of an RX_DATA of its QP (last out 0x%0h)",
             q,
             c.rcv_nxt,
             q_hist[q][0].rcv_nxt
             ));
      hot_complete(q);
      if (c.spare != 0) fail("RX_COMPLETE spare bits set");
    end else begin
      fail($sformatf("event kind %0d", rx_ev.ev.kind));
    end
  endtask

  // Messages of the session at their completion point: the marker is made and
  // every burst issued before it, of any QP, has its response.
  function automatic int answered_count(int q);
    int n = 0;
    while (n < q_mark_pos[q].size() && q_mark_pos[q][n] <= b_given) n++;
    return n;
  endfunction

  int bound_checks = 0;  // counts checked while a made marker still waited for a response
  int bound_tight = 0;  // of those, counts that reached the bound

  function automatic void check_answered(int q, int conf, string kind);
    int answered = answered_count(q);
    if (conf > answered)
      fail($sformatf(
           "%s QP %0d: confirmed count %0d, but only %0d messages have every write answered (%0d responses to %0d bursts, cycle %0d)",
           kind,
           q,
           conf,
           answered,
           b_given,
           bursts_seen,
           cycle
           ));
    if (answered < q_mark_pos[q].size()) begin
      bound_checks++;
      if (conf == answered) bound_tight++;
    end
  endfunction

  task automatic check_rcq();
    exp_cpl_t   e;
    nv_status_e status;
    bit         dma;
    int         q;
    if (!(rcq_req_valid && rcq_req_ready)) return;
    if (exp_cpl.size() == 0) begin
      fail("unexpected completion request");
      return;
    end
    e   = exp_cpl.pop_front();
    q   = e.qpn;
    dma = 0;
    for (int i = 0; i < q_err_bursts[q].size(); i++) begin
      if (q_err_bursts[q][i] >= e.err_from && q_err_bursts[q][i] < e.burst_pos) dma = 1;
    end
    status = dma ? ST_DMA_ERROR : (e.lenerr ? ST_LENGTH_ERROR : ST_OK);
    if (int'(rcq_req.qpn) != q || int'(rcq_req.rq_idx) != e.msn || rcq_req.bytes !== e.bytes
        || rcq_req.status !== status)
      fail($sformatf(
           "completion %0d: QP %0d index %0d bytes %0d %s, expected QP %0d index %0d bytes %0d %s",
           cpls_taken,
           rcq_req.qpn,
           rcq_req.rq_idx,
           rcq_req.bytes,
           rcq_req.status.name(),
           q,
           e.msn,
           e.bytes,
           status.name()
           ));
    if (status == ST_DMA_ERROR && q_ack_cap[q] < 0) q_ack_cap[q] = e.msn;
    cpls_taken++;
    q_cpl_taken[q]++;
  endtask

  // Count the last RX_COMPLETE must reach
  function automatic int acked_count(int q);
    return (q_ack_cap[q] >= 0) ? q_ack_cap[q] : q_cpl_taken[q];
  endfunction

  // A write of the QP's session has failed
  function automatic bit q_error_seen(int q);
    for (int i = 0; i < q_err_bursts[q].size(); i++) if (q_err_bursts[q][i] >= q_err_from[q]) return 1;
    return 0;
  endfunction

  // FENCE CHECK
  bit fence_wait = 0;
  int fence_bursts = 0;
  int fence_cpls = 0;
  int fence_beats = 0;
  int fence_met_at = -1;
  bit fence_pulse_q = 0;
  bit fence_relaxed = 0;
  int fences = 0;

  task automatic check_fence();
    if (fence_pulse_q && fence_done) fail("fence_done high the cycle after fence_req");
    if (fence_req) begin
      // Everything taken up to this cycle is old. A second pulse during a
      // fence may hold fence_done past its own old set, so only the order is
      // checked then.
      fence_relaxed = fence_wait;
      fence_wait    = 1;
      fence_bursts  = bursts_made;
      fence_cpls    = cpls_made;
      fence_beats   = beats_made;
      fence_met_at  = -1;
      fences++;
    end
    if (fence_wait && !fence_req && !fence_pulse_q) begin
      bit met = (b_given >= fence_bursts) && (cpls_taken >= fence_cpls);
      // Old packets whose payload is dropped still hold the queues until their beats are in.
      bit drained_in = beats_taken >= fence_beats;
      if (fence_done) begin
        if (!met)
          fail($sformatf(
               "fence_done with %0d of %0d old responses and %0d of %0d old completions",
               b_given,
               fence_bursts,
               cpls_taken,
               fence_cpls
               ));
        fence_wait = 0;
      end else if (met && drained_in && !fence_relaxed) begin
        if (fence_met_at < 0) fence_met_at = cycle;
        else if (cycle - fence_met_at > FENCE_SLACK) begin
          fail($sformatf(
               "fence %0d: fence_done still low %0d cycles after every old write and completion",
               fences,
               FENCE_SLACK
               ));
          fence_wait = 0;
        end
      end
    end
    fence_pulse_q = fence_req;
  endtask

  // HOST
  typedef struct {
    int q;
    int mtu_log;
    int kind;
    int messages;
  } open_req_t;

  open_req_t open_reqs      [$];
  int        opens_done = 0;
  int        last_open = 0;

  function automatic int unsigned pick_psn();
    if (chance(25)) return 32'h00FF_FFFF - int'($urandom_range(400));
    return $urandom & PSN_MASK;
  endfunction

  // At most one rcv_init and one rq_fill a cycle. The model applies them as
  // they are sampled, after the packet taken in the same cycle.
  task automatic host_drive();
    bit init_now = 0;
    bit fill_now = 0;
    if (open_reqs.size() != 0 && cycle - last_open > 8) begin
      open_req_t   r = open_reqs.pop_front();
      int unsigned psn = pick_psn();
      q_session[r.q]++;
      q_mtu_log[r.q] = r.mtu_log;
      plan_session(r.q, psn, r.kind, r.messages);
      rcv_init_valid   <= 1'b1;
      rcv_init.qpn     <= qpn_t'(r.q);
      rcv_init.open    <= 1'b1;
      rcv_init.rcv_psn <= psn_t'(psn);
      init_now  = 1;
      last_open = cycle;
    end
    for (int q = 0; q < RAND_QPS && !init_now && !line_mode; q++) begin
      if (q_state[q] == QS_OPEN && gen_on && !finishing && q_cpl_msn[q] > 2 && rnd(
              0, 9999
          ) < 2) begin
        rcv_init_valid   <= 1'b1;
        rcv_init.qpn     <= qpn_t'(q);
        rcv_init.open    <= 1'b0;
        rcv_init.rcv_psn <= '0;
        q_state[q] = QS_CLOSING;
        init_now   = 1;
      end else if (q_state[q] == QS_FENCED && q_queued[q] == 0 && q_last_cpl_ev[q] == acked_count(q)
                   && !fence_wait) begin
        // Half the reopens follow a late packet of the old session within a
        // few cycles, so the open enters the pipeline behind a packet of its QP.
        if (!q_late_sent[q] && chance(50)) begin
          make_frame(q, psn_sub(q_rcv_nxt[q], 1));
          q_late_sent[q] = 1;
        end else begin
          open_reqs.push_back('{q: q, mtu_log: chance(40) ? 8 : rnd(9, 12), kind: PLAN_MIXED,
                              messages: rnd(15, 40)});
          q_state[q]     = QS_IDLE;
          q_late_sent[q] = 0;
        end
      end
    end
    // The host interface writes one of them a cycle.
    for (int tries = 0; tries < NQ && !fill_now && !init_now; tries++) begin
      int q = (fill_q_next + tries) % NQ;
      if (q_state[q] == QS_OPEN && q_next_post[q] < q_msgs[q].size() && cycle >= q_post_hold[q]
          && q_next_post[q] < q_cpl_taken[q] + 16 && (line_mode || chance(
              p_fill
          ))) begin
        post_buffer(q, q_next_post[q]);
        fill_q_next = (q + 1) % NQ;
        fill_now = 1;
      end
    end
  endtask

  task automatic post_buffer(int q, int m);
    int unsigned len = q_msgs[q][m].length;
    int unsigned buf_len = len;
    if (!line_mode) begin
      if (chance(5) && len > 0) buf_len = rnd(0, len - 1);
      else if (chance(30)) buf_len = len + rnd(1, 500);
    end
    q_msgs[q][m].buf_len  = buf_len;
    q_msgs[q][m].buf_addr = alloc(buf_len + 1);
    rq_fill_valid  <= 1'b1;
    rq_fill.qpn    <= qpn_t'(q);
    rq_fill.slot   <= slot_t'(m % 16);
    rq_fill.rq_idx <= idx_t'(m);
    rq_fill.addr   <= q_msgs[q][m].buf_addr;
    rq_fill.length <= buf_len;
    q_next_post[q]++;
  endtask

  // TRAFFIC
  int gen_last_q = 0;

  // The sender keeps at most a window of new PSNs ahead of rcv_nxt, drops
  // some, resends holes, repeats old PSNs and now and then goes past the window.
  function automatic void generate_frame();
    int          q;
    int          tries;
    int unsigned psn;
    int unsigned ahead;
    int          roll;
    // Runs of one QP stress forwarding between packets of the same QP.
    for (tries = 0; tries < 8; tries++) begin
      q = (tries == 0 && chance(60)) ? gen_last_q : rnd(0, RAND_QPS - 1);
      if (q_state[q] == QS_OPEN) break;
    end
    gen_last_q = q;
    if (q_state[q] != QS_OPEN) return;
    ahead = psn_sub(q_snd_nxt[q], q_rcv_nxt[q]);
    if (ahead >= 32'h0080_0000) begin
      q_snd_nxt[q] = q_rcv_nxt[q];
      ahead = 0;
    end
    roll = rnd(0, 99);
    if (roll < 55 && ahead < 250 && q_snd_nxt[q] != plan_end(q)) begin
      psn = q_snd_nxt[q];
      q_snd_nxt[q] = psn_add(psn, 1);
      if (chance(8)) return;  // lost on the way
    end else if (roll < 75 && ahead != 0) begin
      psn = psn_add(q_rcv_nxt[q], rnd(0, ahead - 1));
    end else if (roll < 82) begin
      psn = psn_sub(q_rcv_nxt[q], rnd(1, 30));
    end else if (roll < 86) begin
      psn = psn_add(q_rcv_nxt[q], rnd(256, 300));
    end else if (roll < 88) begin
      psn = psn_add(q_rcv_nxt[q], rnd(240, 255));
    end else if (roll < 92 && q_rel[q][1]) begin
      // The hole at rcv_nxt, then at once a PSN past the old window but
      // inside the one the fill opens: classified while the fill resolves.
      int unsigned run = 1;
      while (run < 255 && q_rel[q][run+1]) run++;
      make_frame(q, q_rcv_nxt[q]);
      psn = psn_add(q_rcv_nxt[q], 256 + rnd(0, run));
    end else begin
      psn = q_rcv_nxt[q];
    end
    make_frame(q, psn);
  endfunction

  // MAIN LOOP
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;

      // Handshakes of the cycle that ended
      if (pkt_valid && pkt_ready) begin
        automatic frame_t       f = pkt_q.pop_front();
        automatic byte unsigned bytes                 [$] = payload_q.pop_front();
        if (f.hdr != pkt) fail("packet driver out of step");
        model_packet(pkt, bytes, pkts_taken);
        beats_made += f.nbeats;
        q_queued[int'(pkt.qpn)]--;
        pkts_taken++;
        last_progress = cycle;
      end
      if (rcv_init_valid) begin
        automatic int q = int'(rcv_init.qpn);
        if (rcv_init.open) begin
          model_open(q, 32'(rcv_init.rcv_psn));
          opens_done++;
        end else begin
          q_open[q] = 0;
        end
      end
      if (rq_fill_valid) model_fill(int'(rq_fill.qpn), int'(rq_fill.rq_idx));
      if (beat_valid && beat_ready) begin
        void'(beat_q.pop_front());
        void'(beat_arrive_q.pop_front());
        beats_taken++;
        last_progress = cycle;
      end
      slave_sample();
      check_event();
      check_rcq();
      check_fence();
      if (b_valid && b_ready && b.resp != AXI_OKAY && !cnt_inc[CNT_HI_AXI_ERROR])
        fail("write error response not counted");
      for (int k = 0; k < NUM_CNT; k++) begin
        if (cnt_inc[k]) begin
          if (k >= CNT_PL_ACCEPTED && k <= CNT_PL_LENGTH_ERROR) count_cnt[k-CNT_PL_ACCEPTED]++;
          else if (k == CNT_HI_AXI_ERROR) begin
            if (!(b_valid && b_ready && b.resp != AXI_OKAY)) fail("AXI error counted without an error response");
          end
          else fail($sformatf("counter %0d counted by placement", k));
        end
      end
      if ($isunknown(
              {
                pkt_ready,
                beat_ready,
                rx_ev_valid,
                rcq_req_valid,
                aw_valid,
                w_valid,
                b_ready,
                fence_done
              }
          ))
        fail("unknown value on a handshake output");
      if (rx_ev_valid && $isunknown(rx_ev)) fail("unknown value in an event");
      if (rcq_req_valid && $isunknown(rcq_req)) fail("unknown value in a completion request");
      if (aw_valid && $isunknown(aw)) fail("unknown value in a write address");
      if (w_valid && $isunknown(w.strb)) fail("unknown write strobe");
      if (line_mode) measure_backlog();
      // The completion's entry into the event output is read from the design,
      // only to start the wait measured in the hot phase.
      if (dut.u_event.cpl_valid && q_cpl_since[int'(dut.u_event.cpl_qpn)] < 0)
        q_cpl_since[int'(dut.u_event.cpl_qpn)] = cycle;

      // Next cycle
      rcv_init_valid <= 1'b0;
      rq_fill_valid  <= 1'b0;
      fence_req      <= 1'b0;
      if (init_done) begin
        host_drive();
        // A closing QP gets its fence when no other fence runs.
        for (int q = 0; q < NQ; q++) begin
          if (q_state[q] == QS_CLOSING && !q_open[q] && !fence_wait) begin
            fence_req <= 1'b1;
            q_state[q] = QS_FENCED;
            break;
          end
        end
        if (!line_mode && gen_on && (fence_wait ? rnd(0, 9999) < 2 : rnd(0, 999) < 2))
          fence_req <= 1'b1;
        if (gen_on && !line_mode && pkt_q.size() < 3) generate_frame();
        if (hot_on && pkt_q.size() < 2) hot_generate();
        if (short_on && pkt_q.size() < 2) short_generate();
      end
      drive_pkt();
      drive_beat();
      slave_drive();
      if (hot_mode) begin
        ev_refused    = (chance(EV_READY_PCT) || ev_refused == EV_GAP_MAX) ? 0 : ev_refused + 1;
        rx_ev_ready <= (ev_refused == 0);
      end else begin
        rx_ev_ready <= line_mode || chance(p_ev_ready);
      end
      rcq_req_ready <= line_mode || chance(p_rcq_ready);

      if (cycle > WATCHDOG) $fatal(1, "tb_rx_placement: watchdog at cycle %0d", cycle);
      if (cycle - last_progress > STALL_LIMIT)
        $fatal(1, "tb_rx_placement: no progress for %0d cycles", STALL_LIMIT);
    end
  end

  // COVERAGE
  // Counted from the design's own signals, only to show the run reached the
  // cases below. No expected value comes from here.
  int cov_replay = 0;
  int cov_multi_marker = 0;
  int cov_split = 0;
  int cov_pad = 0;
  int cov_flush = 0;
  int cov_same_qp = 0;
  int cov_pending = 0;
  int cov_merge = 0;
  int cov_slverr = 0;
  int cov_reopen = 0;
  int cov_wrap = 0;
  int cov_replay_behind = 0;
  int cov_init_over_head = 0;
  int cov_open_behind = 0;

  always @(posedge clk) begin
    if (rst_n && !line_mode) begin
      if (dut.u_state.stall) cov_replay++;
      if (dut.u_state.work_valid && dut.u_state.work.marker && dut.u_state.work.count > 1)
        cov_multi_marker++;
      if (dut.u_write.go && dut.u_write.second) cov_split++;
      if (dut.u_align.take && dut.u_align.phase == 2'd2) cov_pad++;
      if (dut.u_align.act && dut.u_align.phase == 2'd1) cov_flush++;
      if (dut.u_state.s1_valid && dut.u_state.st_valid[2] && dut.u_state.s1_op.qpn == dut.u_state.st[2].op.qpn)
        cov_same_qp++;
      if (dut.u_state.s1_valid && dut.u_state.s1_op.kind == 3'd0 && dut.u_state.u_classify.hit != 0)
        cov_pending++;
      if (dut.u_event.cpl_merge) cov_merge++;
      if (b_valid && b.resp != AXI_OKAY) cov_slverr++;
      if (rcv_init_valid && rcv_init.open && q_session[int'(rcv_init.qpn)] > 1) cov_reopen++;
      if (pkt_valid && pkt_ready && pkt.psn == '0) cov_wrap++;
      if (dut.u_front.held_valid) cov_replay_behind++;
      if (dut.u_track.init_valid && dut.u_track.head_ready) cov_init_over_head++;
      // An open in S2 to S7 while an operation of its QP with a nonzero count leaves S8
      for (int i = 2; i <= 7; i++) begin
        if (dut.u_state.st_valid[8] && dut.u_state.win_cpl_msn != '0 && dut.u_state.st_valid[i]
            && dut.u_state.st[i].op.kind == 3'd1 && dut.u_state.st[i].op.qpn == dut.u_state.st[8].op.qpn)
          cov_open_behind++;
      end
    end
  end

  // SEQUENCE
  function automatic bit drained();
    bit done = exp_data.size() == 0 && exp_cpl.size() == 0 && exp_burst.size() == 0 && b_pending.size() == 0
            && aw_pending.size() == 0 && pkt_q.size() == 0 && beat_q.size() == 0;
    for (int q = 0; q < NQ; q++) if (q_last_cpl_ev[q] != acked_count(q) && q_open[q]) done = 0;
    return done;
  endfunction

  function automatic bit random_done();
    bit done = 1;
    for (int q = 0; q < RAND_QPS; q++) begin
      if (q_state[q] != QS_OPEN) done = 0;
      else if (q_cpl_msn[q] != q_msgs[q].size()) done = 0;
    end
    return done;
  endfunction

  // Line-rate phase: 64 KB messages on one QP per MTU, then messages of one
  // or two bytes over eight QPs. Frames arrive at 200 Gb/s and are offered
  // once whole. The beats waiting for placement must fit the parser's FIFO.
  int backlog_max = 0;

  task automatic measure_backlog();
    int waiting = 0;
    foreach (beat_arrive_q[i]) begin
      if (beat_arrive_q[i] > longint'(cycle)) break;
      waiting++;
    end
    if (waiting > backlog_max) backlog_max = waiting;
  endtask

  task automatic line_phase_run(int first_q, int qps, int mtu_log, int messages, int kind);
    int target = opens_done + qps;
    int pkts_per_msg = (kind == PLAN_TINY) ? 1 : (65536 >> mtu_log);
    for (int i = 0; i < qps; i++) begin
      open_reqs.push_back('{q: first_q + i, mtu_log: mtu_log, kind: kind, messages: messages});
    end
    while (opens_done < target) @(posedge clk);
    // Receive buffers posted ahead of the traffic
    repeat (200) @(posedge clk);
    backlog_max = 0;
    wire_time   = real'(cycle + 2);
    for (int n = 0; n < messages * pkts_per_msg; n++) begin
      for (int i = 0; i < qps; i++) begin
        int q = first_q + i;
        make_frame(q, q_snd_nxt[q]);
        q_snd_nxt[q] = psn_add(q_snd_nxt[q], 1);
      end
    end
    while (!drained()) @(posedge clk);
    for (int i = 0; i < qps; i++) begin
      if (q_cpl_msn[first_q+i] != messages)
        fail($sformatf(
             "line-rate phase: QP %0d completed %0d of %0d",
             first_q + i,
             q_cpl_msn[first_q+i],
             messages
             ));
    end
    $display("tb_rx_placement: line rate, MTU %0d, %0d x %0d packets: at most %0d beats waiting",
             1 << mtu_log, qps, messages * pkts_per_msg, backlog_max);
    if (backlog_max > int'(CFG.rx_fifo_beats))
      fail($sformatf(
           "line-rate phase, MTU %0d: %0d beats waiting, the parser holds %0d",
           1 << mtu_log,
           backlog_max,
           CFG.rx_fifo_beats
           ));
  endtask

  // HOT-QP PHASE
  // The hot QP's 64 KB messages come as fast as placement takes them, while
  // the event port takes about one event in five cycles, so its RX_DATA stay
  // queued. Each other QP sends a one-packet message, waits for its
  // RX_COMPLETE, and sends the next after a pause. The wait of each such
  // RX_COMPLETE counts from the later of its completion entering the event
  // output and the last RX_DATA of its QP leaving. The hot QP then goes on
  // alone and pauses halfway through each message, which leaves its RX_DATA
  // queued with none entering behind them while its last completion waits.
  // Only the order rule then keeps that RX_COMPLETE back.
  int hot_frames = 0;
  int hot_resume = 0;  // cycle the hot QP sends again after a pause
  int hot_limit = 0;  // hot frames to send
  bit hot_alone = 0;
  int pauses_tested = 0;  // pauses with the hot QP's RX_COMPLETE and RX_DATA both waiting
  int pause_seen = -1;
  int hot_other_next = 0;
  int hot_wait_max = 0;
  int hot_wait_sum = 0;
  int hot_waits = 0;
  int hot_passes = 0;  // other QPs' RX_COMPLETEs sent while the hot QP's was held
  int hot_held_since = -1;
  int hot_held_max = 0;

  function automatic void hot_generate();
    for (int i = 0; i < HOT_OTHERS && !hot_alone; i++) begin
      int q = (hot_other_next + i) % HOT_OTHERS;
      if (q_hot_next[q] >= 0 && cycle >= q_hot_next[q] && q_snd_nxt[q] != plan_end(q)) begin
        hot_other_next = (q + 1) % HOT_OTHERS;
        q_hot_next[q]  = -1;
        if (wire_time < real'(cycle)) wire_time = real'(cycle);
        make_frame(q, q_snd_nxt[q]);
        q_snd_nxt[q] = psn_add(q_snd_nxt[q], 1);
        return;
      end
    end
    if (hot_frames < hot_limit && cycle >= hot_resume) begin
      if (wire_time < real'(cycle)) wire_time = real'(cycle);
      make_frame(HOT_QP, q_snd_nxt[HOT_QP]);
      q_snd_nxt[HOT_QP] = psn_add(q_snd_nxt[HOT_QP], 1);
      hot_frames++;
      if (hot_alone && hot_frames % 256 == 128) hot_resume = cycle + HOT_PAUSE;
    end
  endfunction

  // Called for every RX_COMPLETE taken on the event port
  function automatic void hot_complete(int q);
    if (hot_mode && q != HOT_QP && q_cpl_since[q] >= 0) begin
      int ready = (q_data_out[q] > q_cpl_since[q]) ? q_data_out[q] : q_cpl_since[q];
      int wait_cycles = cycle - ready;
      hot_waits++;
      hot_wait_sum += wait_cycles;
      if (wait_cycles > hot_wait_max) hot_wait_max = wait_cycles;
      if (wait_cycles > HOT_BOUND)
        fail($sformatf(
             "hot phase: RX_COMPLETE of QP %0d waited %0d cycles, bound %0d",
             q,
             wait_cycles,
             HOT_BOUND
             ));
      if (hot_held_since >= 0) hot_passes++;
      if (q_last_cpl_ev[q] == q_cpl_msn[q]) q_hot_next[q] = cycle + rnd(0, 100);
    end
    q_cpl_since[q] = -1;
  endfunction

  // The hot QP's completion is held while one of its RX_DATA is queued.
  always @(posedge clk) begin
    if (rst_n && hot_mode) begin
      if (q_cpl_since[HOT_QP] >= 0 && exp_data_of(HOT_QP)) begin
        if (hot_held_since < 0) hot_held_since = cycle;
        if (cycle - hot_held_since > hot_held_max) hot_held_max = cycle - hot_held_since;
      end else begin
        hot_held_since = -1;
      end
      if (hot_alone && cycle < hot_resume && pause_seen != hot_resume && q_queued[HOT_QP] == 0
          && q_cpl_since[HOT_QP] >= 0 && exp_data_of(HOT_QP)) begin
        pause_seen = hot_resume;
        pauses_tested++;
      end
    end
  end

  function automatic bit exp_data_of(int q);
    foreach (exp_data[i]) if (exp_data[i].qpn == q) return 1;
    return 0;
  endfunction

  task automatic hot_phase_run();
    int target = opens_done + HOT_OTHERS + 1;
    line_mode = 1;
    b_lat_lo  = 64;
    b_lat_hi  = 64;
    open_reqs.push_back('{q: HOT_QP, mtu_log: 8, kind: PLAN_LARGE,
                          messages: HOT_MESSAGES + ALONE_MESSAGES});
    for (int q = 0; q < HOT_OTHERS; q++) begin
      open_reqs.push_back('{q: q, mtu_log: 8, kind: PLAN_TINY, messages: 400});
    end
    while (opens_done < target) @(posedge clk);
    repeat (200) @(posedge clk);
    for (int q = 0; q <= HOT_QP; q++) begin
      q_hot_next[q]  = cycle + rnd(0, 100);
      q_cpl_since[q] = -1;
    end
    hot_frames = 0;
    hot_resume = 0;
    hot_limit  = HOT_MESSAGES * 256;
    wire_time  = real'(cycle + 2);
    hot_mode   = 1;
    hot_on     = 1;
    while (hot_frames < hot_limit) @(posedge clk);
    // The other QPs stop with the hot traffic.
    hot_alone = 1;
    hot_limit = (HOT_MESSAGES + ALONE_MESSAGES) * 256;
    while (hot_frames < hot_limit) @(posedge clk);
    hot_on = 0;
    while (!drained()) @(posedge clk);
    hot_mode  = 0;
    hot_alone = 0;
    if (q_cpl_msn[HOT_QP] != HOT_MESSAGES + ALONE_MESSAGES)
      fail($sformatf(
           "hot phase: hot QP completed %0d of %0d",
           q_cpl_msn[HOT_QP],
           HOT_MESSAGES + ALONE_MESSAGES
           ));
    $display("tb_rx_placement: hot phase: %0d RX_COMPLETEs of other QPs, wait mean %0d, max %0d cycles (bound %0d)",
             hot_waits, hot_waits ? hot_wait_sum / hot_waits : 0, hot_wait_max, HOT_BOUND);
    $display(
        "tb_rx_placement: hot phase: %0d sent while the hot QP's was held, held up to %0d cycles, %0d pauses tested",
        hot_passes, hot_held_max, pauses_tested);
    if (hot_waits < 4 * HOT_OTHERS)
      fail($sformatf("hot phase: only %0d RX_COMPLETEs of other QPs", hot_waits));
    if (hot_passes < 2 * HOT_OTHERS || hot_held_max < 1000)
      fail("hot phase: the hot QP's RX_COMPLETE was not held for long behind its RX_DATA");
    if (pauses_tested < ALONE_MESSAGES / 2)
      fail($sformatf("hot phase: %0d pauses found the hot QP's RX_COMPLETE waiting", pauses_tested));
  endtask

  // SHORT-MESSAGE PHASE
  // Two QPs take single-packet messages in turn, most of them empty, with
  // every event and completion request taken at once and write responses 2
  // to 40 cycles after their address. A frame is made only once its buffer
  // is in the model, so no packet finds its slot empty. A held RX_COMPLETE
  // then often goes back to the queue in a cycle with no completion, the last
  // one offered being of its own QP, while a write of the QP's next message
  // is still unanswered.
  localparam int SHORT_FIRST_QP = 26;
  localparam int SHORT_QPS = 2;
  localparam int SHORT_MESSAGES = 1500;

  bit short_mode = 0;
  int short_turn = 0;
  int short_rotate_idle = 0;  // held RX_COMPLETEs sent back to the queue in a cycle with no completion
  int short_rotate_own = 0;  // of those, with the last completion offered being of its own QP

  function automatic void short_generate();
    int q = SHORT_FIRST_QP + short_turn;
    int m;
    if (q_snd_nxt[q] == plan_end(q)) begin
      short_turn = (short_turn + 1) % SHORT_QPS;
      return;
    end
    m = msg_of(q, q_snd_nxt[q]);
    if (!slot_valid[q][m%16] || slot_tag[q][m%16] != m) return;
    if (wire_time < real'(cycle)) wire_time = real'(cycle);
    make_frame(q, q_snd_nxt[q]);
    q_snd_nxt[q] = psn_add(q_snd_nxt[q], 1);
    short_turn = (short_turn + 1) % SHORT_QPS;
  endfunction

  // Counted from the design's own signals, only to show the case was reached
  always @(posedge clk) begin
    if (rst_n && short_mode && dut.u_event.cand_rotate && !dut.u_event.cpl_valid) begin
      short_rotate_idle++;
      if (dut.u_event.cpl_qpn == dut.u_event.cand_qpn) short_rotate_own++;
    end
  end

  task automatic short_phase_run();
    int target = opens_done + SHORT_QPS;
    line_mode = 1;
    b_lat_lo  = 2;
    b_lat_hi  = 40;
    b_from_aw = 1;
    for (int i = 0; i < SHORT_QPS; i++) begin
      open_reqs.push_back('{q: SHORT_FIRST_QP + i, mtu_log: 8, kind: PLAN_SHORT,
                            messages: SHORT_MESSAGES});
    end
    while (opens_done < target) @(posedge clk);
    repeat (50) @(posedge clk);
    bound_checks = 0;
    bound_tight  = 0;
    wire_time    = real'(cycle + 2);
    short_mode   = 1;
    short_on     = 1;
    while (q_snd_nxt[SHORT_FIRST_QP] != plan_end(SHORT_FIRST_QP)
           || q_snd_nxt[SHORT_FIRST_QP+1] != plan_end(SHORT_FIRST_QP + 1))
      @(posedge clk);
    short_on = 0;
    while (!drained()) @(posedge clk);
    short_mode = 0;
    b_from_aw  = 0;
    for (int i = 0; i < SHORT_QPS; i++) begin
      int q = SHORT_FIRST_QP + i;
      if (q_cpl_msn[q] != SHORT_MESSAGES || q_last_cpl_ev[q] != SHORT_MESSAGES)
        fail($sformatf(
             "short-message phase: QP %0d completed %0d of %0d, last RX_COMPLETE count %0d",
             q,
             q_cpl_msn[q],
             SHORT_MESSAGES,
             q_last_cpl_ev[q]
             ));
    end
    $display(
        "tb_rx_placement: short messages: %0d RX_COMPLETEs sent back in a cycle with no completion, %0d of them after one of their own QP",
        short_rotate_idle, short_rotate_own);
    $display(
        "tb_rx_placement: short messages: %0d counts checked while a write was unanswered, %0d of them at the bound",
        bound_checks, bound_tight);
    if (short_rotate_idle == 0)
      fail("short-message phase: no held RX_COMPLETE went back to the queue in a cycle with no completion");
    if (short_rotate_own == 0)
      fail("short-message phase: no held RX_COMPLETE went back to the queue after a completion of its QP");
    if (bound_tight == 0)
      fail("short-message phase: no confirmed count met the bound of answered writes");
  endtask

  bit run_random = 1;
  bit run_line = 1;
  bit run_hot = 1;
  bit run_short = 1;

  initial begin
    pkt_valid      = 1'b0;
    pkt            = '0;
    beat_valid     = 1'b0;
    beat           = '0;
    rcv_init_valid = 1'b0;
    rcv_init       = '0;
    rq_fill_valid  = 1'b0;
    rq_fill        = '0;
    rx_ev_ready    = 1'b0;
    rcq_req_ready  = 1'b0;
    aw_ready       = 1'b0;
    w_ready        = 1'b0;
    b_valid        = 1'b0;
    b              = '0;
    fence_req      = 1'b0;
    for (int q = 0; q < NQ; q++) begin
      q_state[q]             = QS_IDLE;
      q_open[q]              = 0;
      q_session[q]           = 0;
      q_queued[q]            = 0;
      q_last_conf[q]         = 0;
      q_last_conf_session[q] = 0;
      q_last_cpl_ev[q]       = 0;
      q_cpl_taken[q]         = 0;
      q_ack_cap[q]           = -1;
      q_cpl_msn[q]           = 0;
      q_next_post[q]         = 0;
      q_data_out[q]          = 0;
      q_cpl_since[q]         = -1;
      q_hot_next[q]          = 0;
      q_late_sent[q]         = 0;
    end
    $display("tb_rx_placement: running");
    if ($test$plusargs("LINE_ONLY")) run_random = 0;
    if ($test$plusargs("RANDOM_ONLY")) {run_line, run_hot, run_short} = 3'b000;
    if ($test$plusargs("HOT_ONLY")) {run_random, run_line, run_short} = 3'b000;
    if ($test$plusargs("SHORT_ONLY")) {run_random, run_line, run_hot} = 3'b000;

    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    wait (init_done);
    // The sweep takes num_qp cycles, then the last of it leaves the pipeline.
    if (cycle > CFG.num_qp + 12) fail($sformatf("init_done after %0d cycles", cycle));

    if (run_random) begin
      for (int q = 0; q < RAND_QPS; q++) begin
        open_reqs.push_back('{q: q, mtu_log: rnd(8, 12), kind: PLAN_MIXED, messages: rnd(25, 50)
                            });
      end
      while (opens_done < RAND_QPS) @(posedge clk);
      gen_on = 1;
      // Until every message of the current sessions is complete
      while (!random_done() || cycle < 2000) begin
        @(posedge clk);
        if (cycle > 150000) finishing = 1;
      end
      gen_on = 0;
      while (!drained()) @(posedge clk);
      $display(
          "tb_rx_placement: random phase done at cycle %0d: %0d packets, %0d bursts, %0d completions, %0d fences",
          cycle, pkts_taken, bursts_seen, cpls_taken, fences);
      $display(
          "tb_rx_placement: accepted %0d duplicate %0d out of window %0d no buffer %0d length error %0d",
          count_outcome[0], count_outcome[1], count_outcome[2], count_outcome[3], count_outcome[4]);
      for (int q = 0; q < RAND_QPS; q++) q_state[q] = QS_IDLE;
    end

    if (run_line) begin
      line_mode = 1;
      b_lat_lo  = 64;
      b_lat_hi  = 64;
      repeat (10) @(posedge clk);
      for (int mtu_log = 8; mtu_log <= 12; mtu_log++) begin
        line_phase_run(4, 1, mtu_log, 2, PLAN_LARGE);
        q_state[4] = QS_IDLE;
      end
      line_phase_run(0, TINY_QPS, 8, 40, PLAN_TINY);
    end

    if (run_hot) hot_phase_run();

    if (run_short) short_phase_run();

    // FINAL CHECKS
    repeat (20) @(posedge clk);
    if (!drained()) fail("expectations left at the end");
    foreach (exp_mem[a]) begin
      if (!mem_written.exists(a)) begin
        fail($sformatf("byte 0x%0h of an accepted packet never written", a));
        break;
      end
    end
    for (int k = 0; k < 5; k++) begin
      if (count_cnt[k] != count_outcome[k])
        fail($sformatf(
             "outcome counter %0d counted %0d, model %0d", k, count_cnt[k], count_outcome[k]));
    end
    if (!fence_done) fail("fence_done low at the end");
    if (run_random) begin
      $display(
          "tb_rx_placement: replays %0d, multi-message markers %0d, split bursts %0d, padding beats %0d",
          cov_replay, cov_multi_marker, cov_split, cov_pad);
      $display(
          "tb_rx_placement: flush beats %0d, back-to-back QP %0d, QP ahead unresolved %0d, RX_COMPLETE merges %0d",
          cov_flush, cov_same_qp, cov_pending, cov_merge);
      $display("tb_rx_placement: SLVERR %0d, reopens %0d, PSN 0 %0d", cov_slverr, cov_reopen,
               cov_wrap);
      $display("tb_rx_placement: replays with an operation behind %0d, opens over a ready completion %0d",
               cov_replay_behind, cov_init_over_head);
      $display("tb_rx_placement: opens behind a counted operation of their QP %0d", cov_open_behind);
      if (count_outcome[0] == 0 || count_outcome[1] == 0 || count_outcome[2] == 0 || count_outcome[3] == 0
          || count_outcome[4] == 0)
        fail("an outcome never occurred");
      if (cov_replay == 0 || cov_multi_marker == 0 || cov_split == 0 || cov_pad == 0 || cov_flush == 0
          || cov_same_qp == 0 || cov_pending == 0 || cov_merge == 0 || cov_slverr == 0 || cov_reopen == 0 || cov_wrap == 0
          || cov_replay_behind == 0 || cov_init_over_head == 0 || cov_open_behind == 0)
        fail("a case listed in the coverage line never occurred");
    end
    if (errors == 0) $display("PASS");
    else $fatal(1, "tb_rx_placement: %0d errors", errors);
    $finish;
  end

endmodule
