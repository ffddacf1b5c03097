package pipeline_model_pkg;

  import nv_pkg::*;

  localparam int NUM_QP = 64;
  localparam int WINDOW = 256;
  localparam int SB_BITS = 64;
  localparam int SLOTS = 16;
  localparam int RTO_LIMIT = 32767;

  typedef enum int {
    M_NOT_READY,
    M_READY,
    M_FAILED
  } m_state_e;

  typedef struct {
    m_state_e  state;
    int        mtu_log;
    psn_t      snd_una;
    psn_t      snd_nxt;
    psn_t      snd_end;
    msn_t      msn_una;
    msn_t      msn_next;
    idx_t      sq_una;
    idx_t      sq_next;
    bit [15:0] lenerr;
    bit [63:0] sb;
    bit        rec_valid;
    psn_t      rec_psn;
    bit        burst_valid;
    psn_t      burst_psn;
    int        retries;
    int        stalls;
    int        rto;
    gen_t      gen;
    bit        timer_on;
    bit        tx_quiet;
    int        ack_count;
    bit        rcv_high_valid;
    psn_t      rcv_high;
  } m_qp_t;

  typedef struct {
    bit            gi_valid;
    nv_gen_instr_t gi;
    bit            tc_valid;
    nv_tmr_cmd_t   tc;
    bit            cr_valid;
    nv_cq_req_t    cr;
    nv_cnt_vec_t   cnt;
  } m_out_t;

  // Situations the random test must reach
  typedef enum int {
    COV_OPEN,
    COV_FLUSH,
    COV_NOT_READY,
    COV_POST,
    COV_POST_ZERO,
    COV_POST_MAX,
    COV_POST_CAPPED,
    COV_LENERR_NOW,
    COV_LENERR_WAIT,
    COV_ACK_IGNORED,
    COV_ACK_MOVE,
    COV_ACK_BIG_SHIFT,
    COV_HOLE_THRESH,
    COV_HOLE_BURST,
    COV_HOLE_BEYOND_MAP,
    COV_HOLE_ROUND_SKIP,
    COV_ROUND_CLOSE,
    COV_BURST_CLOSE,
    COV_CONF_ONLY,
    COV_CONF_BAD,
    COV_WALK_LENERR,
    COV_ALL_CONFIRMED,
    COV_TMO_STALE,
    COV_TMO_WAIT,
    COV_TMO_HELD,
    COV_TMO_SENT_LATE,
    COV_ACK_QUIET,
    COV_TMO_RESEND,
    COV_TMO_TAIL,
    COV_TMO_GO_BACK,
    COV_TMO_PROBE,
    COV_TMO_FATAL,
    COV_RTO_CAP,
    COV_RX_COALESCE,
    COV_RX_ACK_NOW,
    COV_RX_COUNT,
    COV_RX_COMPLETE,
    COV_RX_HIGH_ABOVE,
    COV_RX_HIGH_KEPT,
    COV_RX_MERGED_COUNT,
    COV_RX_MERGED_KEPT,
    COV_PSN_WRAP,
    COV_SB_UNA_CLEARED,
    NUM_COV
  } m_cov_e;

  m_qp_t qp[NUM_QP];
  int cov[NUM_COV];

  // Register values the rules read
  int timeout_base = 128;
  int retry_limit = 7;
  int ack_coalesce = 4;
  int dup_thresh = 3;

  function automatic void m_reset();
    for (int q = 0; q < NUM_QP; q++) begin
      qp[q] = '{state: M_NOT_READY, default: 0};
    end
    for (int c = 0; c < NUM_COV; c++) begin
      cov[c] = 0;
    end
  endfunction

  function automatic m_out_t empty_out();
    m_out_t o;
    o.gi_valid = 0;
    o.gi = '0;
    o.tc_valid = 0;
    o.tc = '0;
    o.cr_valid = 0;
    o.cr = '0;
    o.cnt = '0;
    return o;
  endfunction

  function automatic psn_t grant(m_qp_t q);
    psn_t cap;
    cap = q.snd_una + psn_t'(WINDOW);
    return psn_lt(cap, q.snd_end) ? cap : q.snd_end;
  endfunction

  function automatic int count_above(bit [63:0] sb, int j);
    int n;
    n = 0;
    for (int k = j + 1; k < SB_BITS; k++) begin
      n += sb[k];
    end
    return n;
  endfunction

  function automatic int highest(bit [63:0] mask);
    int h;
    h = -1;
    for (int j = 0; j < SB_BITS; j++) begin
      if (mask[j]) h = j;
    end
    return h;
  endfunction

  function automatic void set_timer(inout m_qp_t q, inout m_out_t o, input nv_tmr_op_e op);
    q.gen = q.gen + 1;
    q.timer_on = (op == TC_START);
    o.tc_valid = 1;
    o.tc.op = op;
    o.tc.gen = q.gen;
    o.tc.delay = tick_t'(q.rto);
  endfunction

  function automatic void send_update(inout m_qp_t q, inout m_out_t o, input bit [63:0] mask);
    o.gi_valid = 1;
    o.gi.op = GI_UPDATE;
    o.gi.psn_a = q.snd_una;
    o.gi.mask = mask;
    o.gi.psn_b = q.snd_nxt;
    o.gi.psn_c = q.snd_una;
  endfunction

  // Highest PSN received: the larger of the one kept and the candidate
  function automatic void raise_high(inout m_qp_t q, input psn_t candidate);
    if (q.rcv_high_valid && psn_lt(candidate, q.rcv_high)) begin
      cov[COV_RX_HIGH_KEPT]++;
    end else begin
      q.rcv_high = candidate;
    end
    q.rcv_high_valid = 1;
  endfunction

  function automatic void send_ack(inout m_qp_t q, inout m_out_t o, input psn_t rcv_nxt,
                                   input sack_t sack, input msn_t conf);
    o.gi_valid = 1;
    o.gi.op = GI_ACK;
    o.gi.psn_a = rcv_nxt;
    o.gi.psn_b = q.rcv_high;
    o.gi.mask = sack;
    o.gi.msn = conf;
    q.ack_count = 0;
  endfunction

  function automatic void fail_qp(inout m_qp_t q, inout m_out_t o);
    q.state = M_FAILED;
    set_timer(q, o, TC_CANCEL);
    o.cr_valid  = 1;
    o.cr.kind   = CR_FATAL;
    o.cr.status = ST_RETRY_EXCEEDED;
    cov[COV_TMO_FATAL]++;
  endfunction

  function automatic void double_rto(inout m_qp_t q);
    q.rto = q.rto * 2;
    if (q.rto > RTO_LIMIT) begin
      q.rto = RTO_LIMIT;
      cov[COV_RTO_CAP]++;
    end
  endfunction

  // OPEN AND CLOSE
  function automatic void do_qp_cmd(inout m_qp_t q, inout m_out_t o, input nv_ev_qp_cmd_t cmd);
    if (cmd.op == QPC_OPEN) begin
      q.state = M_READY;
      q.mtu_log = int'(cmd.mtu_log);
      q.snd_una = cmd.snd_psn;
      q.snd_nxt = cmd.snd_psn;
      q.snd_end = cmd.snd_psn;
      q.msn_una = 0;
      q.msn_next = 0;
      q.sq_una = 0;
      q.sq_next = 0;
      q.lenerr = 0;
      q.sb = 0;
      q.rec_valid = 0;
      q.burst_valid = 0;
      q.retries = 0;
      q.stalls = 0;
      q.rto = timeout_base;
      q.ack_count = 0;
      q.rcv_high_valid = 0;
      q.tx_quiet = 0;
      o.gi_valid = 1;
      o.gi.op = GI_OPEN;
      o.gi.psn_a = cmd.snd_psn;
      o.gi.psn_b = cmd.snd_psn;
      o.gi.psn_c = cmd.snd_psn;
      o.gi.mtu_log = cmd.mtu_log;
      o.cr_valid = 1;
      o.cr.kind = CR_OPEN_DONE;
      cov[COV_OPEN]++;
    end else begin
      q.state = M_NOT_READY;
      o.gi_valid = 1;
      o.gi.op = GI_FLUSH;
      o.cr_valid = 1;
      o.cr.kind = CR_FLUSH_MARK;
      cov[COV_FLUSH]++;
    end
    set_timer(q, o, TC_CANCEL);
  endfunction

  // POST
  function automatic void do_post(inout m_qp_t q, inout m_out_t o, input nv_ev_send_wqe_t wqe);
    longint mtu;
    longint n;
    int     slot;
    slot = int'(wqe.sq_idx) % SLOTS;
    if (longint'(wqe.length) > longint'(MAX_MSG_LEN)) begin
      if (wqe.sq_idx == q.sq_una) begin
        q.sq_una = q.sq_una + 1;
        q.sq_next = q.sq_next + 1;
        o.cr_valid = 1;
        o.cr.kind = CR_SEND_DONE;
        o.cr.upto_idx = q.sq_una;
        o.cr.lenerr_mask = 16'(1) << slot;
        cov[COV_LENERR_NOW]++;
      end else begin
        q.lenerr[slot] = 1;
        q.sq_next = q.sq_next + 1;
        cov[COV_LENERR_WAIT]++;
      end
      return;
    end
    mtu = longint'(1) << q.mtu_log;
    n   = (longint'(wqe.length) + mtu - 1) / mtu;
    if (n < 1) n = 1;
    if (wqe.length == 0) cov[COV_POST_ZERO]++;
    if (wqe.length == MAX_MSG_LEN) cov[COV_POST_MAX]++;
    o.gi_valid = 1;
    o.gi.op = GI_POST;
    o.gi.psn_a = q.snd_end;
    o.gi.msn = q.msn_next;
    o.gi.slot = slot_t'(slot);
    q.snd_end = q.snd_end + psn_t'(n);
    q.msn_next = q.msn_next + 1;
    q.sq_next = q.sq_next + 1;
    q.snd_nxt = grant(q);
    q.tx_quiet = !q.timer_on;
    if (q.snd_nxt != q.snd_end) cov[COV_POST_CAPPED]++;
    o.gi.psn_b = q.snd_nxt;
    if (!q.timer_on) begin
      set_timer(q, o, TC_START);
    end
    cov[COV_POST]++;
  endfunction

  // ACK
  function automatic void do_ack(inout m_qp_t q, inout m_out_t o, input nv_ev_rx_ack_t ack,
                                 input psn_t tx_next, input bit held);
    int          adv;
    int          done;
    int          pend;
    int          rem;
    idx_t        idx;
    bit   [15:0] passed;
    bit   [63:0] sb;
    bit   [63:0] mask;
    bit          progress;
    psn_t        old_grant;
    if (!(psn_le(q.snd_una, ack.cum_psn) && psn_le(ack.cum_psn, q.snd_nxt))) begin
      o.cnt[CNT_PP_ACK_IGNORED] = 1;
      cov[COV_ACK_IGNORED]++;
      return;
    end
    if (q.snd_nxt < q.snd_una) cov[COV_PSN_WRAP]++;

    // Scoreboard: shift by the advance, then merge the SACK map one above
    adv = int'(psn_t'(ack.cum_psn - q.snd_una));
    sb  = 0;
    for (int j = 0; j < SB_BITS; j++) begin
      if (j + adv < SB_BITS) sb[j] = q.sb[j+adv];
    end
    for (int j = 0; j + 1 < SB_BITS; j++) begin
      if (ack.sack[j]) sb[j+1] = 1;
    end
    // snd_una itself is never acknowledged selectively
    if (sb[0]) cov[COV_SB_UNA_CLEARED]++;
    sb[0] = 0;
    if (adv != 0) cov[COV_ACK_MOVE]++;
    if (adv >= SB_BITS) cov[COV_ACK_BIG_SHIFT]++;
    q.sb = sb;
    q.snd_una = ack.cum_psn;
    progress = (adv != 0);

    // Completion with the lenerr walk
    done = int'(msn_t'(ack.conf_msn - q.msn_una));
    pend = int'(msn_t'(q.msn_next - q.msn_una));
    if (done > pend) cov[COV_CONF_BAD]++;
    if (done != 0 && done <= pend) begin
      rem = done;
      idx = q.sq_una;
      passed = 0;
      while (rem > 0) begin
        if (q.lenerr[int'(idx)%SLOTS]) begin
          passed[int'(idx)%SLOTS] = 1;
        end else begin
          rem--;
        end
        idx++;
      end
      while (idx != q.sq_next && q.lenerr[int'(idx)%SLOTS]) begin
        passed[int'(idx)%SLOTS] = 1;
        idx++;
      end
      q.lenerr = q.lenerr & ~passed;
      q.sq_una = idx;
      q.msn_una = ack.conf_msn;
      o.cr_valid = 1;
      o.cr.kind = CR_SEND_DONE;
      o.cr.upto_idx = idx;
      o.cr.lenerr_mask = passed;
      if (passed != 0) cov[COV_WALK_LENERR]++;
      if (adv == 0) cov[COV_CONF_ONLY]++;
      progress = 1;
    end
    if (progress) begin
      q.retries = 0;
      q.stalls = 0;
      q.rto = timeout_base;
    end

    // Rounds
    if (q.rec_valid && psn_lt(q.rec_psn, q.snd_una)) begin
      q.rec_valid = 0;
      cov[COV_ROUND_CLOSE]++;
    end
    if (q.burst_valid && psn_le(q.burst_psn, q.snd_una)) begin
      q.burst_valid = 0;
      cov[COV_BURST_CLOSE]++;
    end
    old_grant = q.snd_nxt;
    q.snd_nxt = grant(q);

    // Holes
    mask = 0;
    for (int j = 0; j < SB_BITS; j++) begin
      psn_t psn;
      int   above;
      bit   by_thresh;
      bit   by_burst;
      psn = q.snd_una + psn_t'(j);
      if (!psn_lt(psn, q.snd_nxt) || q.sb[j]) continue;
      above = count_above(q.sb, j);
      by_thresh = (above >= dup_thresh);
      // After a timeout: every hole below the receiver's highest PSN
      by_burst = q.burst_valid && psn_lt(psn, q.burst_psn) && psn_lt(psn, ack.high_psn);
      if (!(by_thresh || by_burst)) continue;
      if (q.rec_valid && !psn_lt(q.rec_psn, psn)) begin
        cov[COV_HOLE_ROUND_SKIP]++;
        continue;
      end
      mask[j] = 1;
      if (by_thresh) cov[COV_HOLE_THRESH]++;
      else if (above == 0) cov[COV_HOLE_BEYOND_MAP]++;
      else cov[COV_HOLE_BURST]++;
    end
    if (mask != 0) begin
      q.rec_valid = 1;
      q.rec_psn = q.snd_una + psn_t'(highest(mask));
      o.cnt[CNT_PP_RETX_REQ] = 1;
    end
    if (adv != 0 || q.snd_nxt != old_grant || mask != 0) begin
      send_update(q, o, mask);
    end

    // Timer: a restart records whether everything granted has left the generator
    if (q.msn_una != q.msn_next) begin
      if (progress) begin
        q.tx_quiet = (tx_next == old_grant) && !held && (q.snd_nxt == old_grant);
        if (q.tx_quiet) cov[COV_ACK_QUIET]++;
        set_timer(q, o, TC_START);
      end
    end else begin
      if (q.timer_on) begin
        set_timer(q, o, TC_CANCEL);
        cov[COV_ALL_CONFIRMED]++;
      end
    end
    // Resends leave during the running period
    if (mask != 0) q.tx_quiet = 0;
  endfunction

  // TIMEOUT
  function automatic void do_timeout(inout m_qp_t q, inout m_out_t o, input nv_ev_timeout_t tmo,
                                     input psn_t tx_next, input bit held);
    bit [63:0] mask;
    bit        sent_all;
    if (tmo.gen != q.gen || !q.timer_on) begin
      o.cnt[CNT_PP_STALE_TIMEOUT] = 1;
      cov[COV_TMO_STALE]++;
      return;
    end
    sent_all = (tx_next == q.snd_nxt) && !held;
    if (q.snd_una != q.snd_nxt) begin
      // Data not yet sent, or sent during this period: restart only
      if (!(sent_all && q.tx_quiet)) begin
        if (tx_next != q.snd_nxt) cov[COV_TMO_WAIT]++;
        else if (!q.tx_quiet) cov[COV_TMO_SENT_LATE]++;
        else cov[COV_TMO_HELD]++;
        q.tx_quiet = sent_all;
        set_timer(q, o, TC_START);
        return;
      end
      q.tx_quiet = 1;
      o.cnt[CNT_PP_TIMEOUTS] = 1;
      q.retries++;
      if (q.retries > retry_limit) begin
        fail_qp(q, o);
        return;
      end
      q.stalls++;
      double_rto(q);
      q.burst_valid = 1;
      q.burst_psn = tx_next;
      mask = 0;
      if (q.stalls == 2) begin
        for (int j = 0; j < SB_BITS; j++) begin
          if (psn_lt(q.snd_una + psn_t'(j), q.snd_nxt) && !q.sb[j]) mask[j] = 1;
        end
        q.stalls = 0;
        cov[COV_TMO_GO_BACK]++;
      end else if (q.sb == 0) begin
        // Nothing known above snd_una: the last PSN sent draws the receiver's highest
        q.rec_valid = 0;
        o.gi_valid = 1;
        o.gi.op = GI_PROBE;
        o.gi.psn_a = tx_next - 1;
        o.gi.mask = 64'd1;
        o.cnt[CNT_PP_RETX_REQ] = 1;
        set_timer(q, o, TC_START);
        cov[COV_TMO_TAIL]++;
        return;
      end else begin
        mask[0] = 1;
        cov[COV_TMO_RESEND]++;
      end
      q.rec_valid = (mask != 0);
      q.rec_psn   = q.snd_una + psn_t'(highest(mask));
      send_update(q, o, mask);
      o.cnt[CNT_PP_RETX_REQ] = 1;
      set_timer(q, o, TC_START);
    end else if (q.msn_una != q.msn_next) begin
      q.tx_quiet = 1;
      o.cnt[CNT_PP_TIMEOUTS] = 1;
      q.retries++;
      if (q.retries > retry_limit) begin
        fail_qp(q, o);
        return;
      end
      double_rto(q);
      o.gi_valid = 1;
      o.gi.op = GI_PROBE;
      o.gi.psn_a = q.snd_nxt - 1;
      o.gi.mask = 64'd1;
      o.cnt[CNT_PP_RETX_REQ] = 1;
      set_timer(q, o, TC_START);
      cov[COV_TMO_PROBE]++;
    end
  endfunction

  // RECEIVER
  // A merged RX_DATA stands for its own packet and the accepted packets folded
  // into it, and kept marks psn_low as placed by an earlier merged packet.
  function automatic void do_rx_data(inout m_qp_t q, inout m_out_t o, input nv_ev_rx_data_t d);
    int distance;
    int packets;
    // Bits 8:0 of the PSN give its distance from rcv_nxt in [-256, 255].
    distance = int'(d.psn_low) - int'(d.rcv_nxt % 512);
    if (distance < -256) distance += 512;
    if (distance > 255) distance -= 512;
    packets = int'(d.folded) + int'(d.outcome == RXO_ACCEPTED);
    if ((d.outcome == RXO_ACCEPTED || d.outcome == RXO_LENGTH_ERROR || d.kept) && distance > 0) begin
      raise_high(q, d.rcv_nxt + psn_t'(distance));
      cov[COV_RX_HIGH_ABOVE]++;
      if (d.kept && !(d.outcome inside {RXO_ACCEPTED, RXO_LENGTH_ERROR})) cov[COV_RX_MERGED_KEPT]++;
    end else begin
      raise_high(q, d.rcv_nxt - 1);
    end
    if (d.ack_now) begin
      send_ack(q, o, d.rcv_nxt, d.sack, d.conf_msn);
      cov[COV_RX_ACK_NOW]++;
    end else if (packets > 0) begin
      q.ack_count += packets;
      if (packets > 1) cov[COV_RX_MERGED_COUNT]++;
      if (q.ack_count >= ack_coalesce) begin
        send_ack(q, o, d.rcv_nxt, d.sack, d.conf_msn);
        cov[COV_RX_COALESCE]++;
      end else begin
        cov[COV_RX_COUNT]++;
      end
    end
  endfunction

  // One event through the rules
  function automatic m_out_t m_step(nv_event_t ev, psn_t tx_next, bit held);
    m_out_t o;
    m_qp_t  q;
    o = empty_out();
    q = qp[int'(ev.qpn)];
    o.cnt[CNT_PP_EVENTS] = 1;
    if (ev.kind == EV_QP_CMD) begin
      do_qp_cmd(q, o, ev.body.qp_cmd);
    end else if (q.state != M_READY) begin
      o.cnt[CNT_PP_NOT_READY] = 1;
      cov[COV_NOT_READY]++;
    end else begin
      case (ev.kind)
        EV_SEND_WQE: do_post(q, o, ev.body.send_wqe);
        EV_RX_ACK: do_ack(q, o, ev.body.rx_ack, tx_next, held);
        EV_TIMEOUT: do_timeout(q, o, ev.body.timeout, tx_next, held);
        EV_RX_DATA: do_rx_data(q, o, ev.body.rx_data);
        EV_RX_COMPLETE: begin
          raise_high(q, ev.body.rx_complete.rcv_nxt - 1);
          send_ack(q, o, ev.body.rx_complete.rcv_nxt, ev.body.rx_complete.sack,
                   ev.body.rx_complete.conf_msn);
          cov[COV_RX_COMPLETE]++;
        end
        default: ;
      endcase
    end
    // Every send-done goes with a confirmation to the generator.
    if (o.cr_valid && o.cr.kind == CR_SEND_DONE) begin
      if (!o.gi_valid) send_update(q, o, 0);
      o.gi.op = GI_CONFIRM;
    end
    o.gi.qpn = ev.qpn;
    o.tc.qpn = ev.qpn;
    o.cr.qpn = ev.qpn;
    qp[int'(ev.qpn)] = q;
    return o;
  endfunction

  // The timer runs exactly while a posted message is unconfirmed.
  function automatic bit m_timer_consistent(int q);
    if (qp[q].state != M_READY) return 1;
    return qp[q].timer_on == (qp[q].msn_una != qp[q].msn_next);
  endfunction

endpackage
