module tb_pipeline;

  import nv_pkg::*;
  import pipeline_model_pkg::*;

  localparam nv_cfg_t CFG = '{
      num_qp: NUM_QP,
      num_cq: 256,
      ev_entries: 16384,
      ev_reserved: 64,
      ev_cap_default: 1024,
      wqe_slots: 16,
      window: WINDOW,
      max_reads: 32,
      retx_slots: 2,
      rx_fifo_beats: 128
  };

  // Cycles from the dispatch decision to S1: one more than the scheduler loop
  // has, so that the dispatch slack is tested at its limit.
  localparam int DISP_LAT = 4;
  localparam int WATCHDOG = 2_000_000;
  localparam int RANDOM_QPS = 12;  // QPN 0 to 11 take random traffic

  // DUT SIGNALS
  logic          clk = 1'b0;
  logic          rst_n = 1'b0;
  nv_csr_cfg_t   csr;
  logic          init_done;
  logic          ev_valid;
  nv_deq_event_t ev;
  logic          ret_valid;
  qpn_t          ret_qpn;
  logic          ret_last;
  logic          disp_ok;
  logic          txn_rd_valid;
  qpn_t          txn_rd_qpn;
  psn_t          txn_rd_psn;
  qpn_t          held_qpn;
  logic          held;
  logic          gen_instr_valid;
  logic          gen_instr_ready;
  nv_gen_instr_t gen_instr;
  logic          tmr_cmd_valid;
  logic          tmr_cmd_ready;
  nv_tmr_cmd_t   tmr_cmd;
  logic          cq_req_valid;
  logic          cq_req_ready;
  nv_cq_req_t    cq_req;
  logic          confirm_done_valid;
  nv_confirm_t   confirm_done;
  nv_cnt_vec_t   cnt_inc;

  nv_pipeline #(
      .CFG(CFG)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .csr            (csr),
      .init_done      (init_done),
      .ev_valid       (ev_valid),
      .ev             (ev),
      .ret_valid      (ret_valid),
      .ret_qpn        (ret_qpn),
      .ret_last       (ret_last),
      .disp_ok        (disp_ok),
      .txn_rd_valid   (txn_rd_valid),
      .txn_rd_qpn     (txn_rd_qpn),
      .txn_rd_psn     (txn_rd_psn),
      .held_qpn       (held_qpn),
      .held           (held),
      .gen_instr_valid(gen_instr_valid),
      .gen_instr_ready(gen_instr_ready),
      .gen_instr      (gen_instr),
      .tmr_cmd_valid  (tmr_cmd_valid),
      .tmr_cmd_ready  (tmr_cmd_ready),
      .tmr_cmd        (tmr_cmd),
      .cq_req_valid   (cq_req_valid),
      .cq_req_ready   (cq_req_ready),
      .cq_req         (cq_req),
      .confirm_done_valid(confirm_done_valid),
      .confirm_done   (confirm_done),
      .cnt_inc        (cnt_inc)
  );

  always #5 clk = ~clk;

  // TESTBENCH STATE
  typedef struct {
    nv_event_t ev;
    psn_t      tx_next;
    bit        held;
    int        id;
  } pending_t;

  typedef struct packed {
    qpn_t        qpn;
    logic        last;
    nv_cnt_vec_t cnt;
    logic [31:0] due;
    logic        cr_valid;
    nv_cq_req_t  cr;
  } ret_exp_t;

  // Completion buffer model: one entry a request or a run of merged send-dones
  typedef struct {
    nv_cq_req_t req;
    int         waiting;        // confirmations pushed and not yet answered
    int         confirms;       // confirmations sent with the entry
    int         lenerr_pushes;  // pushes that brought lenerr bits
    int         tag;            // -1 until its first GI_CONFIRM is taken
    int         push_cycle;
    int         zero_cycle;     // cycle its last answer was applied
    int         left_cycle;     // first cycle it was offered to the host, -1 before
    int         head_cycle;     // cycle it became its QP's oldest entry
    bit         stuck;
  } cq_entry_t;

  typedef struct packed {
    logic valid;
    qpn_t qpn;
  } txn_exp_t;

  nv_gen_instr_t                exp_gi              [     $];
  nv_tmr_cmd_t                  exp_tc              [     $];
  cq_entry_t                    cq_entry            [int];
  int                           cq_chain            [NUM_QP][$];
  int                           cq_confirm_id       [     $];
  int                           tag_owner           [int];
  int                           next_entry = 0;
  ret_exp_t                     exp_ret             [     $];
  pending_t                     pending             [     $];
  m_out_t                       dir_out             [int];
  psn_t                         txn_table           [NUM_QP];
  bit                           held_table          [NUM_QP];
  bit                           dir_held = 0;
  bit                           cnt_due = 0;
  bit                           cnt_was_due = 0;
  nv_cnt_vec_t                  cnt_exp;
  nv_cnt_vec_t                  cnt_was_exp;
  qpn_t                         cnt_qpn;
  qpn_t                         cnt_was_qpn;
  bit                           busy                [NUM_QP];
  bit                           random_on = 0;
  bit                           trace = 0;
  int                           random_left = 0;
  int                           ready_mode = 0;
  int                           next_id = 0;
  int                           cycle = 0;
  int                           errors = 0;
  int                           events_sent = 0;
  int                           gi_seen = 0;
  int                           tc_seen = 0;
  int                           cr_seen = 0;
  int                           confirms_taken = 0;
  int                           send_done_pushes = 0;
  int                           send_done_waits = 0;

  // Stand-in generator: unanswered confirmations by tag
  int                           gen_marks           [int];
  int                           gen_due             [int];
  int                           gen_first           [int];
  bit                           gen_hold            [int];
  bit                           hold_qp             [NUM_QP];
  bit                           answer_sent = 0;
  nv_confirm_t                  answer;
  int                           answer_slow = 0;  // share of late answers in percent
  bit                           prev_cr_stalled = 0;
  nv_cq_req_t                   prev_cr;

  // Completion buffer corners
  int                           cq_merges = 0;
  int                           merge_with_answer = 0;
  int                           new_behind_ready = 0;
  int                           new_behind_other = 0;
  int                           new_at_max = 0;
  int                           merged_lenerr_done = 0;
  int                           joined_answers = 0;
  int                           partial_answers = 0;
  int                           reordered_answers = 0;
  int                           watch_id = -1;
  int                           watch_wait = -1;
  int                           passed_kind         [     4];
  bit                           behind_kind         [     4];
  int                           disp_low_cycles = 0;
  int                           same_qp_tight = 0;
  int                           stall_left          [     3];
  bit            [DISP_LAT-1:0] disp_hist = '0;
  int                           last_ret_cycle      [NUM_QP];
  txn_exp_t                     txn_exp;

  function automatic void fail(input string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  // COMPARISONS (fields each operation defines)
  function automatic bit gi_match(nv_gen_instr_t got, nv_gen_instr_t exp);
    if (got.op != exp.op || got.qpn != exp.qpn) return 0;
    case (exp.op)
      GI_OPEN:
      return got.psn_a == exp.psn_a && got.psn_b == exp.psn_b && got.psn_c == exp.psn_c &&
          got.mtu_log == exp.mtu_log;
      GI_POST:
      return got.psn_a == exp.psn_a && got.psn_b == exp.psn_b && got.msn == exp.msn &&
          got.slot == exp.slot;
      GI_UPDATE, GI_CONFIRM:
      return got.psn_a == exp.psn_a && got.psn_b == exp.psn_b && got.psn_c == exp.psn_c &&
          got.mask == exp.mask;
      GI_PROBE: return got.psn_a == exp.psn_a && got.mask == exp.mask;
      GI_ACK:
      return got.psn_a == exp.psn_a && got.psn_b == exp.psn_b && got.mask == exp.mask &&
          got.msn == exp.msn;
      default: return 1;
    endcase
  endfunction

  function automatic bit tc_match(nv_tmr_cmd_t got, nv_tmr_cmd_t exp);
    if (got.op != exp.op || got.qpn != exp.qpn || got.gen != exp.gen) return 0;
    return (exp.op != TC_START) || (got.delay == exp.delay);
  endfunction

  function automatic bit cr_match(nv_cq_req_t got, nv_cq_req_t exp);
    if (got.kind != exp.kind || got.qpn != exp.qpn) return 0;
    case (exp.kind)
      CR_SEND_DONE: return got.upto_idx == exp.upto_idx && got.lenerr_mask == exp.lenerr_mask;
      CR_FATAL: return got.status == exp.status;
      default: return 1;
    endcase
  endfunction

  // EVENT BUILDERS
  function automatic nv_event_t ev_open(int q, psn_t psn, int mtu_log);
    nv_event_t e;
    e = '0;
    e.kind = EV_QP_CMD;
    e.qpn = qpn_t'(q);
    e.body.qp_cmd.op = QPC_OPEN;
    e.body.qp_cmd.mtu_log = mtu_log_t'(mtu_log);
    e.body.qp_cmd.snd_psn = psn;
    return e;
  endfunction

  function automatic nv_event_t ev_flush(int q);
    nv_event_t e;
    e = '0;
    e.kind = EV_QP_CMD;
    e.qpn = qpn_t'(q);
    e.body.qp_cmd.op = QPC_FLUSH;
    return e;
  endfunction

  function automatic nv_event_t ev_post(int q, idx_t idx, len_t length);
    nv_event_t e;
    e = '0;
    e.kind = EV_SEND_WQE;
    e.qpn = qpn_t'(q);
    e.body.send_wqe.sq_idx = idx;
    e.body.send_wqe.length = length;
    return e;
  endfunction

  function automatic nv_event_t ev_ack_high(int q, psn_t cum, msn_t conf, sack_t sack, psn_t high);
    nv_event_t e;
    e = '0;
    e.kind = EV_RX_ACK;
    e.qpn = qpn_t'(q);
    e.body.rx_ack.cum_psn = cum;
    e.body.rx_ack.conf_msn = conf;
    e.body.rx_ack.sack = sack;
    e.body.rx_ack.high_psn = high;
    return e;
  endfunction

  // Highest PSN as a receiver with nothing beyond the SACK map reports it
  function automatic nv_event_t ev_ack(int q, psn_t cum, msn_t conf, sack_t sack);
    return ev_ack_high(q, cum, conf, sack, (sack == 0) ? cum - 1 : cum + 1 + psn_t'(highest(sack)));
  endfunction

  function automatic nv_event_t ev_timeout(int q, gen_t gen);
    nv_event_t e;
    e = '0;
    e.kind = EV_TIMEOUT;
    e.qpn = qpn_t'(q);
    e.body.timeout.gen = gen;
    return e;
  endfunction

  function automatic nv_event_t ev_rx_psn(int q, nv_rx_outcome_e outcome, bit ack_now,
                                          psn_t rcv_nxt, sack_t sack, msn_t conf, psn_t psn);
    nv_event_t e;
    e = '0;
    e.kind = EV_RX_DATA;
    e.qpn = qpn_t'(q);
    e.body.rx_data.psn_low = psn[8:0];
    e.body.rx_data.outcome = outcome;
    e.body.rx_data.ack_now = ack_now;
    e.body.rx_data.rcv_nxt = rcv_nxt;
    e.body.rx_data.sack = sack;
    e.body.rx_data.conf_msn = conf;
    return e;
  endfunction

  // An in-order packet
  function automatic nv_event_t ev_rx(int q, nv_rx_outcome_e outcome, bit ack_now, psn_t rcv_nxt,
                                      sack_t sack, msn_t conf);
    return ev_rx_psn(q, outcome, ack_now, rcv_nxt, sack, conf, rcv_nxt - 1);
  endfunction

  function automatic nv_event_t ev_rx_complete(int q, psn_t rcv_nxt, sack_t sack, msn_t conf);
    nv_event_t e;
    e = '0;
    e.kind = EV_RX_COMPLETE;
    e.qpn = qpn_t'(q);
    e.body.rx_complete.rcv_nxt = rcv_nxt;
    e.body.rx_complete.sack = sack;
    e.body.rx_complete.conf_msn = conf;
    return e;
  endfunction

  // RANDOM TRAFFIC FROM THE MODEL STATE
  function automatic sack_t rand_sack(int span);
    sack_t s;
    int    mode;
    s = '0;
    if (span <= 0) return s;
    mode = $urandom_range(0, 99);
    if (mode < 25) return s;
    if (mode < 30) return {$urandom, $urandom};
    if (span > SB_BITS) span = SB_BITS;
    if (mode < 65) begin
      for (int i = 0; i < span; i++) begin
        if ($urandom_range(0, 3) == 0) s[i] = 1;
      end
    end else begin
      int hole;
      hole = $urandom_range(0, span - 1);
      for (int i = hole; i < span; i++) begin
        if ($urandom_range(0, 4) != 0) s[i] = 1;
      end
    end
    return s;
  endfunction

  function automatic len_t rand_length(int mtu_log);
    int r;
    r = $urandom_range(0, 99);
    if (r < 10) return 0;
    if (r < 20) return len_t'($urandom_range(1, 40)) << mtu_log;
    if (r < 30)
      return (len_t'($urandom_range(1, 40)) << mtu_log) + len_t'($urandom_range(0, 2)) - 1;
    if (r < 34) return MAX_MSG_LEN;
    if (r < 37) return MAX_MSG_LEN + len_t'($urandom_range(1, 3));
    if (r < 39) return len_t'($urandom);
    if (r < 42) return len_t'($urandom_range(0, MAX_MSG_LEN));
    return len_t'($urandom_range(1, 20000));
  endfunction

  function automatic nv_event_t rand_event(int q, output psn_t tx_next, output bit held);
    m_qp_t s;
    int    r;
    int    flight;
    psn_t  cum;
    msn_t  conf;
    s = qp[q];
    tx_next = psn_t'($urandom);
    held = ($urandom_range(0, 3) == 0);
    r = $urandom_range(0, 99);
    if (s.state == M_NOT_READY && r < 85) begin
      return ev_open(
          q,
          ($urandom_range(
              0, 3
          ) == 0) ? psn_t'(32'hFFFF00 + $urandom_range(
              0, 255
          )) : psn_t'($urandom),
          $urandom_range(
              8, 12)
      );
    end
    if (s.state == M_FAILED && r < 70) return ev_flush(q);
    r = $urandom_range(0, 99);
    flight = int'(psn_t'(s.snd_nxt - s.snd_una));
    if (r < 22 && idx_t'(s.sq_next - s.sq_una) < 16) begin
      return ev_post(q, s.sq_next, rand_length(s.mtu_log));
    end
    if (r < 55) begin
      int pick;
      pick = $urandom_range(0, 99);
      if (pick < 4) cum = s.snd_una - psn_t'($urandom_range(1, 300));
      else if (pick < 8) cum = s.snd_nxt + psn_t'($urandom_range(1, 300));
      else if (pick < 35) cum = s.snd_una;
      else if (pick < 50) cum = s.snd_nxt;
      else cum = s.snd_una + psn_t'($urandom_range(0, flight));
      pick = $urandom_range(0, 99);
      if (pick < 55) conf = s.msn_una;
      else if (pick < 92)
        conf = s.msn_una + msn_t'($urandom_range(0, int'(msn_t'(s.msn_next - s.msn_una))));
      else conf = msn_t'($urandom);
      pick = $urandom_range(0, 99);
      if (pick < 60) tx_next = s.snd_nxt;
      else tx_next = s.snd_una + psn_t'($urandom_range(0, flight));
      pick = $urandom_range(0, 99);
      if (pick < 40) return ev_ack(q, cum, conf, rand_sack(int'(psn_t'(s.snd_nxt - cum)) - 1));
      return ev_ack_high(q, cum, conf, rand_sack(int'(psn_t'(s.snd_nxt - cum)) - 1),
                         (pick < 90) ? cum + psn_t'($urandom_range(0, 300)) : psn_t'($urandom));
    end
    if (r < 72) begin
      int pick;
      pick = $urandom_range(0, 99);
      if (pick < 20) tx_next = s.snd_una;
      else if (pick < 40) tx_next = s.snd_una + psn_t'($urandom_range(1, (flight > 0) ? flight : 1));
      else tx_next = s.snd_nxt;
      return ev_timeout(
          q, ($urandom_range(0, 4) == 0) ? s.gen - gen_t'($urandom_range(1, 3)) : s.gen
      );
    end
    if (r < 88) begin
      bit accepted;
      nv_event_t rx;
      accepted = ($urandom_range(0, 9) < 7);
      rx = ev_rx_psn(
          q,
          accepted ? RXO_ACCEPTED : nv_rx_outcome_e'($urandom_range(
              1, 4
          )),
          accepted ? ($urandom_range(
              0, 3
          ) == 0) : ($urandom_range(
              0, 19
          ) != 0),
          psn_t'($urandom),
          {
            $urandom, $urandom
          },
          msn_t'($urandom),
          psn_t'($urandom)
      );
      // as merged by the event buffer
      if ($urandom_range(0, 3) == 0) rx.body.rx_data.folded = 8'($urandom_range(0, 255));
      if ($urandom_range(0, 5) == 0) rx.body.rx_data.kept = 1'b1;
      return rx;
    end
    if (r < 94) return ev_rx_complete(q, psn_t'($urandom), {$urandom, $urandom}, msn_t'($urandom));
    if (r < 96) return ev_flush(q);
    if (r < 97) return ev_open(q, psn_t'($urandom), $urandom_range(8, 12));
    return ev_ack(q, s.snd_una, s.msn_una, '0);
  endfunction

  // DISPATCH INTO S1
  function automatic bit qp_pending_after(int skip, qpn_t qpn);
    for (int i = skip + 1; i < pending.size(); i++) begin
      if (pending[i].ev.qpn == qpn) return 1;
    end
    return 0;
  endfunction

  task automatic present(input nv_event_t e, input psn_t tx_next, input bit held, input bit last,
                         input int id);
    m_out_t   o;
    ret_exp_t r;
    int       q;
    q = int'(e.qpn);
    if (e.kind == EV_TIMEOUT || e.kind == EV_RX_ACK) begin
      txn_table[q]  = tx_next;
      held_table[q] = held;
    end
    o = m_step(e, tx_next, held);
    if (!m_timer_consistent(q)) fail($sformatf("model: timer state of QP %0d inconsistent", q));
    if (o.gi_valid) exp_gi.push_back(o.gi);
    if (o.tc_valid) exp_tc.push_back(o.tc);
    r.qpn  = e.qpn;
    r.last = last;
    r.cnt  = o.cnt;
    r.due  = 32'(cycle + 3);
    r.cr_valid = o.cr_valid;
    r.cr = o.cr;
    exp_ret.push_back(r);
    if (id >= 0) dir_out[id] = o;
    if (trace) begin
      $display("%0d present %s QP %0d body %h tx_next %h held %0d", cycle, e.kind.name(), e.qpn,
               e.body, tx_next, held);
      $display("    gi %0d %s a %h b %h c %h mask %h msn %0d slot %0d", o.gi_valid, o.gi.op.name(),
               o.gi.psn_a, o.gi.psn_b, o.gi.psn_c, o.gi.mask, o.gi.msn, o.gi.slot);
      $display("    tc %0d %s gen %0d delay %0d cr %0d %s upto %0d lenerr %h cnt %h", o.tc_valid,
               o.tc.op.name(), o.tc.gen, o.tc.delay, o.cr_valid, o.cr.kind.name(), o.cr.upto_idx,
               o.cr.lenerr_mask, o.cnt);
      $display("    una %h nxt %h end %h msn %0d/%0d sq %0d/%0d sb %h rec %0d %h burst %0d %h",
               qp[q].snd_una, qp[q].snd_nxt, qp[q].snd_end, qp[q].msn_una, qp[q].msn_next,
               qp[q].sq_una, qp[q].sq_next, qp[q].sb, qp[q].rec_valid, qp[q].rec_psn,
               qp[q].burst_valid, qp[q].burst_psn);
      $display("    retries %0d stalls %0d rto %0d gen %0d timer %0d", qp[q].retries, qp[q].stalls,
               qp[q].rto, qp[q].gen, qp[q].timer_on);
    end
    if (last_ret_cycle[q] == cycle) same_qp_tight++;
    busy[q] = 1;
    events_sent++;
    ev_valid <= 1'b1;
    ev.ev <= e;
    ev.last <= last;
  endtask

  // COMPLETION BUFFER MODEL
  // A send-done joins its QP's youngest entry while that is a send-done with answers
  // outstanding, below the count's maximum, as seen before the answer of the same cycle.
  localparam int WAIT_MAX = 2 ** CONFIRM_CNT_W - 1;

  function automatic void cq_push(nv_cq_req_t cr);
    int        q;
    int        id;
    cq_entry_t e;
    q = int'(cr.qpn);
    if (cr.kind == CR_SEND_DONE) send_done_pushes++;
    if (cr.kind == CR_SEND_DONE && cq_chain[q].size() != 0) begin
      id = cq_chain[q][$];
      if (cq_entry[id].req.kind != CR_SEND_DONE) begin
        new_behind_other++;
      end else if (cq_entry[id].waiting > 0 && cq_entry[id].waiting < WAIT_MAX) begin
        cq_entry[id].req.upto_idx = cr.upto_idx;
        cq_entry[id].req.lenerr_mask |= cr.lenerr_mask;
        cq_entry[id].waiting++;
        cq_entry[id].confirms++;
        if (cr.lenerr_mask != 0) cq_entry[id].lenerr_pushes++;
        if (answer_sent && cq_entry[id].tag == int'(answer.tag)) merge_with_answer++;
        cq_confirm_id.push_back(id);
        cq_merges++;
        return;
      end else if (cq_entry[id].waiting >= WAIT_MAX) begin
        new_at_max++;
      end else if (cq_chain[q].size() > 1) begin
        // behind its QP's oldest entry, so still inside the buffer
        new_behind_ready++;
      end
    end
    id = next_entry++;
    e.req = cr;
    e.waiting = (cr.kind == CR_SEND_DONE) ? 1 : 0;
    e.confirms = e.waiting;
    e.lenerr_pushes = (cr.lenerr_mask != 0) ? 1 : 0;
    e.tag = -1;
    e.push_cycle = cycle;
    e.zero_cycle = -1;
    e.left_cycle = -1;
    e.head_cycle = cycle;
    e.stuck = 0;
    cq_entry[id] = e;
    cq_chain[q].push_back(id);
    if (cr.kind == CR_SEND_DONE) cq_confirm_id.push_back(id);
  endfunction

  // A GI_CONFIRM names its entry by tag. A new entry may take a tag only once the tag's last
  // holder has left the buffer.
  function automatic void cq_confirm_taken(nv_gen_instr_t gi);
    int id;
    int t;
    int owner;
    t = int'(gi.tag);
    confirms_taken++;
    if (cq_confirm_id.size() == 0) begin
      fail($sformatf("GI_CONFIRM of QP %0d without a send-done", gi.qpn));
      return;
    end
    id = cq_confirm_id.pop_front();
    if (t >= CQ_REQ_DEPTH) fail($sformatf("GI_CONFIRM tag %0d beyond the buffer", t));
    if (cq_entry[id].tag < 0) begin
      if (tag_owner.exists(t) && cq_entry.exists(tag_owner[t])) begin
        owner = tag_owner[t];
        if (cq_entry[owner].waiting != 0 || cq_entry[owner].left_cycle < 0 ||
            cq_entry[owner].left_cycle > cq_entry[id].push_cycle) begin
          fail($sformatf("tag %0d given to QP %0d while the entry of QP %0d holds it", t, gi.qpn,
                         cq_entry[owner].req.qpn));
        end
      end
      cq_entry[id].tag = t;
      tag_owner[t] = id;
    end else if (cq_entry[id].tag != t) begin
      fail($sformatf("merged GI_CONFIRM of QP %0d carries tag %0d, its entry has tag %0d", gi.qpn,
                     t, cq_entry[id].tag));
    end
    if (!gen_marks.exists(t) || gen_marks[t] == 0) begin
      int r;
      gen_marks[t] = 0;
      gen_first[t] = cycle;
      gen_hold[t] = hold_qp[int'(gi.qpn)];
      r = $urandom_range(0, 99);
      if (r < answer_slow) gen_due[t] = cycle + $urandom_range(200, 800);
      else if (r < 3 * answer_slow) gen_due[t] = cycle + $urandom_range(40, 200);
      else gen_due[t] = cycle + $urandom_range(0, 40);
    end
    gen_marks[t]++;
  endfunction

  // Requests of one QP leave in push order, a send-done with every answer applied
  function automatic void cq_offer();
    int q;
    int id;
    q = int'(cq_req.qpn);
    if (prev_cr_stalled && cq_req != prev_cr) fail("completion request changed while held");
    prev_cr_stalled = !cq_req_ready;
    prev_cr = cq_req;
    if (q >= NUM_QP || cq_chain[q].size() == 0) begin
      fail($sformatf("unexpected completion request %p", cq_req));
      return;
    end
    id = cq_chain[q][0];
    if (!cr_match(cq_req, cq_entry[id].req))
      fail($sformatf("completion request %p, expected %p", cq_req, cq_entry[id].req));
    if (cq_entry[id].waiting != 0) begin
      fail($sformatf("send-done of QP %0d offered with %0d confirmations unanswered", q,
                     cq_entry[id].waiting));
    end
    if (cq_entry[id].left_cycle < 0) cq_entry[id].left_cycle = cycle;
    if (!cq_req_ready) return;

    cr_seen++;
    if (cq_entry[id].req.kind == CR_SEND_DONE) begin
      if (cq_entry[id].zero_cycle > cq_entry[id].push_cycle &&
          cq_entry[id].left_cycle - cq_entry[id].zero_cycle <= 3)
        send_done_waits++;
      if (cq_entry[id].confirms > 1 && cq_entry[id].lenerr_pushes > 1) merged_lenerr_done++;
    end
    if (watch_id >= 0 && id == watch_id) begin
      watch_wait = cycle - cq_entry[id].push_cycle;
      for (int k = 1; k < cq_chain[q].size(); k++) begin
        behind_kind[int'(cq_entry[cq_chain[q][k]].req.kind)] = 1;
      end
    end else if (watch_id >= 0 && cq_entry.exists(watch_id) &&
                 cq_entry[watch_id].req.qpn != cq_req.qpn &&
                 cq_entry[id].push_cycle > cq_entry[watch_id].push_cycle) begin
      passed_kind[int'(cq_req.kind)]++;
    end
    cq_entry.delete(id);
    void'(cq_chain[q].pop_front());
    if (cq_chain[q].size() != 0) cq_entry[cq_chain[q][0]].head_cycle = cycle;
  endfunction

  // A QP's oldest request, answered, reaches the host within RELEASE_LIMIT cycles
  localparam int RELEASE_LIMIT = 1000;

  function automatic void cq_check_progress();
    for (int q = 0; q < NUM_QP; q++) begin
      int id;
      int since;
      if (cq_chain[q].size() == 0) continue;
      id = cq_chain[q][0];
      if (cq_entry[id].waiting != 0 || cq_entry[id].left_cycle >= 0 || cq_entry[id].stuck)
        continue;
      since = (cq_entry[id].zero_cycle > cq_entry[id].head_cycle) ? cq_entry[id].zero_cycle :
          cq_entry[id].head_cycle;
      if (cycle - since > RELEASE_LIMIT) begin
        cq_entry[id].stuck = 1;
        fail($sformatf("%s of QP %0d ready for %0d cycles and not offered",
                       cq_entry[id].req.kind.name(), q, RELEASE_LIMIT));
      end
    end
  endfunction

  function automatic void cq_answer_applied(nv_confirm_t a);
    int id;
    int t;
    t = int'(a.tag);
    if (!tag_owner.exists(t) || !cq_entry.exists(tag_owner[t])) begin
      fail($sformatf("model: answer for tag %0d without an entry", t));
      return;
    end
    id = tag_owner[t];
    cq_entry[id].waiting -= int'(a.count);
    if (cq_entry[id].waiting < 0) fail($sformatf("model: tag %0d answered too often", t));
    if (cq_entry[id].waiting == 0) cq_entry[id].zero_cycle = cycle;
  endfunction

  // One answer a cycle: a random due tag, all of its confirmations or sometimes a part
  function automatic void gen_answer();
    int due[$];
    int t;
    int count;
    answer_sent = 0;
    foreach (gen_marks[tag]) begin
      if (gen_marks[tag] > 0 && !gen_hold[tag] && gen_due[tag] <= cycle) due.push_back(tag);
    end
    if (due.size() == 0 || $urandom_range(0, 3) == 0) return;
    t = due[$urandom_range(0, due.size() - 1)];
    count = gen_marks[t];
    if (count > 1 && $urandom_range(0, 3) == 0) begin
      count = $urandom_range(1, count - 1);
      partial_answers++;
    end
    if (count > 1) joined_answers++;
    foreach (gen_marks[tag]) begin
      if (tag != t && gen_marks[tag] > 0 && gen_first[tag] < gen_first[t]) begin
        reordered_answers++;
        break;
      end
    end
    gen_marks[t] -= count;
    if (gen_marks[t] > 0) begin
      gen_first[t] = cycle;
      gen_due[t] = cycle + $urandom_range(1, 20);
    end
    answer_sent = 1;
    answer.tag = cq_tag_t'(t);
    answer.count = confirm_cnt_t'(count);
  endfunction

  function automatic void release_holds();
    foreach (gen_hold[tag]) gen_hold[tag] = 0;
    for (int q = 0; q < NUM_QP; q++) hold_qp[q] = 0;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (cycle > WATCHDOG) $fatal(1, "watchdog: %0d cycles", cycle);

      // Returns
      if (ret_valid) begin
        if (exp_ret.size() == 0) begin
          fail($sformatf("unexpected return for QP %0d", ret_qpn));
        end else begin
          ret_exp_t r;
          r = exp_ret.pop_front();
          if (r.qpn != ret_qpn || r.last != ret_last || 32'(cycle - 1) != r.due) begin
            fail($sformatf(
                 "return QP %0d last %0d, expected QP %0d last %0d at cycle %0d",
                 ret_qpn,
                 ret_last,
                 r.qpn,
                 r.last,
                 r.due
                 ));
          end
          if (r.cr_valid) cq_push(r.cr);
          cnt_due   = 1'b1;
          cnt_exp   = r.cnt;
          cnt_qpn   = ret_qpn;
          busy[int'(ret_qpn)] = 0;
          last_ret_cycle[int'(ret_qpn)] = cycle;
        end
      end

      // Counter pulses, registered one cycle after the return
      if (cnt_was_due) begin
        if (cnt_inc != cnt_was_exp) begin
          fail($sformatf("counters %h, expected %h (QP %0d)", cnt_inc, cnt_was_exp, cnt_was_qpn));
        end
      end else if (cnt_inc != '0) begin
        fail("counter pulse without an event");
      end
      cnt_was_due = cnt_due;
      cnt_was_exp = cnt_exp;
      cnt_was_qpn = cnt_qpn;
      cnt_due     = 1'b0;

      // Output entries
      if (gen_instr_valid && gen_instr_ready) begin
        gi_seen++;
        if (exp_gi.size() == 0) fail($sformatf("unexpected instruction %p", gen_instr));
        else begin
          nv_gen_instr_t x;
          x = exp_gi.pop_front();
          if (!gi_match(gen_instr, x)) begin
            fail($sformatf(
                 "instruction %s QP %0d a %h b %h c %h mask %h msn %0d slot %0d, expected %s QP %0d a %h b %h c %h mask %h msn %0d slot %0d",
                 gen_instr.op.name(),
                 gen_instr.qpn,
                 gen_instr.psn_a,
                 gen_instr.psn_b,
                 gen_instr.psn_c,
                 gen_instr.mask,
                 gen_instr.msn,
                 gen_instr.slot,
                 x.op.name(),
                 x.qpn,
                 x.psn_a,
                 x.psn_b,
                 x.psn_c,
                 x.mask,
                 x.msn,
                 x.slot
                 ));
          end
        end
        if (gen_instr.op == GI_CONFIRM) cq_confirm_taken(gen_instr);
        else if (gen_instr.tag != '0)
          fail($sformatf("tag %0d on %s", gen_instr.tag, gen_instr.op.name()));
      end
      if (tmr_cmd_valid && tmr_cmd_ready) begin
        tc_seen++;
        if (exp_tc.size() == 0) fail($sformatf("unexpected timer command %p", tmr_cmd));
        else begin
          nv_tmr_cmd_t x;
          x = exp_tc.pop_front();
          if (!tc_match(tmr_cmd, x)) fail($sformatf("timer command %p, expected %p", tmr_cmd, x));
        end
      end
      // Offers, then the answer given last cycle, which the buffer applies at this edge
      if (cq_req_valid) cq_offer();
      else if (prev_cr_stalled) fail("completion request withdrawn while held");
      if (!cq_req_valid) prev_cr_stalled = 0;
      if (answer_sent) cq_answer_applied(answer);
      cq_check_progress();
      gen_answer();
      confirm_done_valid <= answer_sent;
      confirm_done <= answer_sent ? answer : nv_confirm_t'($urandom);

      // tx_next read for every event, answered one cycle later from the table
      if (txn_exp.valid != txn_rd_valid || (txn_rd_valid && txn_exp.qpn != txn_rd_qpn)) begin
        fail($sformatf(
             "tx_next read %0d QP %0d, expected %0d QP %0d",
             txn_rd_valid,
             txn_rd_qpn,
             txn_exp.valid,
             txn_exp.qpn
             ));
      end
      txn_rd_psn <= txn_rd_valid ? txn_table[int'(txn_rd_qpn)] : psn_t'($urandom);

      // Held data, answered one cycle later for whatever QP is asked
      if (!$isunknown(held_qpn) && (int'(held_qpn) < NUM_QP)) held <= held_table[int'(held_qpn)];
      else held <= 1'($urandom);

      if (!init_done && disp_ok) fail("disp_ok before init_done");
      if (!disp_ok) disp_low_cycles++;

      // Consumer ready
      for (int k = 0; k < 3; k++) begin
        if (stall_left[k] > 0) stall_left[k]--;
        else if (ready_mode == 2 && $urandom_range(0, 29) == 0)
          stall_left[k] = $urandom_range(5, 60);
      end
      gen_instr_ready <= (ready_mode == 0) || (stall_left[0] == 0 && $urandom_range(0, 2) != 0);
      tmr_cmd_ready   <= (ready_mode == 0) || (stall_left[1] == 0 && $urandom_range(0, 2) != 0);
      cq_req_ready    <= (ready_mode == 0) || (stall_left[2] == 0 && $urandom_range(0, 2) != 0);

      // Dispatch permission seen DISP_LAT cycles ago
      disp_hist = {disp_hist[DISP_LAT-2:0], disp_ok};
      ev_valid <= 1'b0;
      ev <= {$urandom, $urandom, $urandom, $urandom, 16'($urandom)};
      txn_exp <= '0;
      if (disp_hist[DISP_LAT-1] && init_done) begin
        int pick;
        pick = -1;
        for (int i = 0; i < pending.size(); i++) begin
          if (!busy[int'(pending[i].ev.qpn)]) begin
            pick = i;
            break;
          end
        end
        if (pick >= 0) begin
          pending_t p;
          p = pending[pick];
          present(p.ev, p.tx_next, p.held, !qp_pending_after(pick, p.ev.qpn), p.id);
          pending.delete(pick);
          txn_exp <= '{valid: 1'b1, qpn: p.ev.qpn};
        end else if (random_on && random_left > 0) begin
          int start;
          start = $urandom_range(0, RANDOM_QPS - 1);
          for (int k = 0; k < RANDOM_QPS; k++) begin
            int q;
            q = (start + k) % RANDOM_QPS;
            if (!busy[q]) begin
              nv_event_t e;
              psn_t      t;
              bit        h;
              e = rand_event(q, t, h);
              present(e, t, h, 1'($urandom_range(0, 1)), -1);
              txn_exp <= '{valid: 1'b1, qpn: e.qpn};
              random_left--;
              break;
            end
          end
        end
      end
    end
  end

  // DIRECTED HELPERS
  task automatic send(input nv_event_t e, input psn_t tx_next, output m_out_t o);
    int id;
    id = next_id++;
    pending.push_back('{ev: e, tx_next: tx_next, held: dir_held, id: id});
    while (!dir_out.exists(id)) @(posedge clk);
    o = dir_out[id];
    dir_out.delete(id);
  endtask

  task automatic drain();
    while (pending.size() != 0 || (random_on && random_left > 0) || exp_gi.size() != 0 ||
           exp_tc.size() != 0 || cq_entry.size() != 0 || exp_ret.size() != 0) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic check(input bit ok, input string what);
    if (!ok) fail({"directed: ", what});
  endtask

  task automatic check_update(input m_out_t o, input psn_t una, input psn_t limit,
                              input sack_t mask, input string what);
    check(
        o.gi_valid && (o.gi.op == (o.cr_valid && o.cr.kind == CR_SEND_DONE ? GI_CONFIRM : GI_UPDATE))
            && o.gi.psn_a == una && o.gi.psn_c == una &&
          o.gi.psn_b == limit && o.gi.mask == mask,
        $sformatf("%s: GI_UPDATE %0d %p", what, o.gi_valid, o.gi));
  endtask

  task automatic check_start(input m_out_t o, input int delay, input string what);
    check(o.tc_valid && o.tc.op == TC_START && o.tc.delay == tick_t'(delay), $sformatf(
          "%s: TC_START %0d %p", what, o.tc_valid, o.tc));
  endtask

  task automatic check_quiet(input m_out_t o, input string what);
    check(!o.gi_valid && !o.tc_valid && !o.cr_valid, {what, ": no output expected"});
  endtask

  // DIRECTED SEQUENCES
  task automatic test_open_and_post();
    m_out_t o;
    localparam int Q = 20;
    send(ev_ack(Q, 0, 0, 0), 0, o);
    check(o.cnt[CNT_PP_NOT_READY] && !o.gi_valid, "event before open is discarded");
    send(ev_open(Q, 24'h000100, 10), 0, o);
    check(o.gi_valid && o.gi.op == GI_OPEN && o.gi.psn_a == 24'h100, "GI_OPEN");
    check(o.tc_valid && o.tc.op == TC_CANCEL && o.cr_valid && o.cr.kind == CR_OPEN_DONE,
          "open cancels the timer and requests CR_OPEN_DONE");
    send(ev_post(Q, 0, 0), 0, o);
    check(o.gi.op == GI_POST && o.gi.psn_a == 24'h100 && o.gi.psn_b == 24'h101 && o.gi.slot == 0,
          "zero length takes one PSN");
    check_start(o, 128, "first post starts the timer");
    send(ev_post(Q, 1, 1024), 0, o);
    check(o.gi.psn_a == 24'h101 && o.gi.psn_b == 24'h102 && o.gi.msn == 1 && !o.tc_valid,
          "one MTU takes one PSN");
    send(ev_post(Q, 2, 1025), 0, o);
    check(o.gi.psn_a == 24'h102 && o.gi.psn_b == 24'h104, "MTU + 1 takes two PSNs");
    send(ev_post(Q, 3, MAX_MSG_LEN), 0, o);
    check(o.gi.psn_a == 24'h104 && o.gi.psn_b == 24'h200, "16 MB is posted, grant capped");
    send(ev_post(Q, 4, MAX_MSG_LEN + 1), 0, o);
    check_quiet(o, "over 16 MB behind a message waits");
    send(ev_post(Q, 5, 300), 0, o);
    check(o.gi.psn_a == 24'h4104 && o.gi.msn == 4 && o.gi.slot == 5 && o.gi.psn_b == 24'h200,
          "post after the lenerr entry");

    // ACK range
    send(ev_ack(Q, 24'h0FF, 0, 0), 0, o);
    check(o.cnt[CNT_PP_ACK_IGNORED] && !o.gi_valid, "ACK below snd_una ignored");
    send(ev_ack(Q, 24'h201, 0, 0), 0, o);
    check(o.cnt[CNT_PP_ACK_IGNORED], "ACK above snd_nxt ignored");
    send(ev_ack(Q, 24'h102, 1, 0), 0, o);
    check_update(o, 24'h102, 24'h202, 0, "ACK moves snd_una");
    check(o.cr_valid && o.cr.kind == CR_SEND_DONE && o.cr.upto_idx == 1 && o.cr.lenerr_mask == 0,
          "first message completes");
    check_start(o, 128, "progress restarts the timer");

    // Holes below and at the threshold (DUP_THRESH 3)
    send(ev_ack(Q, 24'h102, 1, 64'b110), 0, o);
    check_quiet(o, "two SACKed PSNs above a hole are not enough");
    send(ev_ack(Q, 24'h102, 1, 64'b1110), 0, o);
    check_update(o, 24'h102, 24'h202, 64'b11, "three SACKed PSNs resend both holes");
    check(o.cnt[CNT_PP_RETX_REQ], "resend counted");
    send(ev_ack(Q, 24'h102, 1, 64'b11111), 0, o);
    check_quiet(o, "holes resent in the round are not resent again");
    send(ev_ack(Q, 24'h102, 1, 64'b1_0011111), 0, o);
    check_quiet(o, "one SACK above the new hole");
    send(ev_ack(Q, 24'h102, 1, 64'b111_0011111), 0, o);
    check_update(o, 24'h102, 24'h202, 64'b1100_0000, "holes after rec_psn qualify");
    send(ev_ack(Q, 24'h108, 2, 64'b1110), 0, o);
    check_update(o, 24'h108, 24'h208, 0, "ACK inside the round");
    check(o.cr_valid && o.cr.upto_idx == 2, "second message completes");
    send(ev_ack(Q, 24'h10D, 2, 64'b0), 0, o);
    check_update(o, 24'h10D, 24'h20D, 0, "snd_una passes rec_psn");
    send(ev_ack(Q, 24'h10D, 2, 64'b1110), 0, o);
    check_update(o, 24'h10D, 24'h20D, 64'b11, "a new round may resend again");
    drain();
  endtask

  task automatic test_lenerr_walk();
    m_out_t o;
    localparam int Q = 21;
    send(ev_open(Q, 24'h000010, 8), 0, o);
    send(ev_post(Q, 0, 10), 0, o);  // A: PSN 0x10
    send(ev_post(Q, 1, MAX_MSG_LEN + 5), 0, o);
    send(ev_post(Q, 2, 256), 0, o);  // C: PSN 0x11
    send(ev_post(Q, 3, MAX_MSG_LEN + 1), 0, o);
    send(ev_post(Q, 4, 32'hFFFF_FFFF), 0, o);
    send(ev_post(Q, 5, 257), 0, o);  // F: PSN 0x12, 0x13
    check(o.gi.psn_a == 24'h12 && o.gi.msn == 2 && o.gi.psn_b == 24'h14, "F posted");
    send(ev_ack(Q, 24'h11, 1, 0), 0, o);
    check(o.cr_valid && o.cr.upto_idx == 2 && o.cr.lenerr_mask == 16'b10, "A completes, B passed");
    send(ev_ack(Q, 24'h12, 2, 0), 0, o);
    check(o.cr_valid && o.cr.upto_idx == 5 && o.cr.lenerr_mask == 16'b11000,
          "C completes, D and E passed");
    send(ev_ack(Q, 24'h12, 9, 0), 0, o);
    check_quiet(o, "confirmed count beyond msn_next is ignored");
    send(ev_ack(Q, 24'h14, 3, 0), 0, o);
    check(o.cr_valid && o.cr.upto_idx == 6 && o.cr.lenerr_mask == 0, "F completes");
    check(o.tc_valid && o.tc.op == TC_CANCEL, "all confirmed cancels the timer");
    send(ev_post(Q, 6, MAX_MSG_LEN + 1), 0, o);
    check(o.cr_valid && o.cr.upto_idx == 7 && o.cr.lenerr_mask == 16'b100_0000 &&
              o.gi_valid && o.gi.op == GI_CONFIRM, "over 16 MB at sq_una completes at once");
    // Walk across the slot wrap: entries 7 to 18
    for (int i = 7; i < 17; i++) begin
      send(ev_post(Q, idx_t'(i), (i % 3 == 0) ? MAX_MSG_LEN + 1 : 100), 0, o);
    end
    send(ev_ack(Q, 24'h18, 7, 0), 0, o);
    check(o.cr_valid && o.cr.upto_idx == 13 && o.cr.lenerr_mask == 16'h1200,
          "walk stops at an unconfirmed message");
    send(ev_ack(Q, 24'h1B, 10, 0), 0, o);
    check(o.cr_valid && o.cr.upto_idx == 17 && o.cr.lenerr_mask == 16'h8000,
          "walk across the slot wrap");
    drain();
  endtask

  // Everything sent, but not before the period began: the timeout only restarts
  task automatic sent_late(input int q, input psn_t tx_next, input string what);
    m_out_t o;
    send(ev_timeout(q, qp[q].gen), tx_next, o);
    check(!o.cnt[CNT_PP_TIMEOUTS] && !o.gi_valid, what);
    check_start(o, qp[q].rto, {what, ": restart with the same rto"});
  endtask

  task automatic test_timeouts();
    m_out_t o;
    localparam int Q = 22;
    gen_t g;
    // Posts across the PSN wrap
    send(ev_open(Q, 24'hFFFFF0, 8), 0, o);
    send(ev_post(Q, 0, 8 * 256), 0, o);
    send(ev_post(Q, 1, 20 * 256), 0, o);
    check(o.gi.psn_a == 24'hFFFFF8 && o.gi.psn_b == 24'h00000C, "post across the PSN wrap");
    g = qp[Q].gen;
    send(ev_timeout(Q, g - 1), 0, o);
    check(o.cnt[CNT_PP_STALE_TIMEOUT] && !o.tc_valid, "stale generation discarded");
    send(ev_timeout(Q, g), 24'hFFFFF0, o);
    check(!o.cnt[CNT_PP_TIMEOUTS] && !o.gi_valid, "first packet not sent: restart only");
    check_start(o, 128, "restart with the same rto");
    g = qp[Q].gen;
    send(ev_timeout(Q, g), 24'hFFFFF5, o);
    check(!o.cnt[CNT_PP_TIMEOUTS] && !o.gi_valid, "new data still queued: restart only");
    check_start(o, 128, "restart with the same rto while data is queued");
    dir_held = 1;
    sent_late(Q, 24'h00000C, "every PSN issued, a chunk still held");
    dir_held = 0;
    sent_late(Q, 24'h00000C, "last chunk sent during the period");
    g = qp[Q].gen;
    send(ev_timeout(Q, g), 24'h00000C, o);
    check(o.gi_valid && o.gi.op == GI_PROBE && o.gi.psn_a == 24'h00000B && o.cnt[CNT_PP_RETX_REQ],
          "timeout with nothing SACKed probes the last PSN sent");
    check_start(o, 256, "rto doubles");
    g = qp[Q].gen;
    send(ev_timeout(Q, g), 24'h00000C, o);
    check_update(o, 24'hFFFFF0, 24'h00000C, 64'h0FFF_FFFF, "second stall goes back");
    check_start(o, 512, "rto doubles again");
    check(qp[Q].rec_psn == 24'h00000B && qp[Q].burst_psn == 24'h00000C, "round and burst");
    send(ev_ack(Q, 24'hFFFFF2, 0, 64'b100), 0, o);
    check_update(o, 24'hFFFFF2, 24'h00000C, 0, "ACK in go-back round resends nothing");
    check_start(o, 128, "progress resets rto");
    send(ev_ack(Q, 24'h000004, 1, 0), 0, o);
    check_update(o, 24'h000004, 24'h00000C, 0, "ACK across the PSN wrap");
    check(o.cr_valid && o.cr.upto_idx == 1, "message before the wrap completes");
    check(qp[Q].rec_valid && qp[Q].burst_valid, "round and burst open below rec_psn");
    drain();

    // Burst recovery: the tail probe's ACK releases every hole below its highest PSN
    send(ev_open(Q, 24'h001000, 8), 0, o);
    send(ev_post(Q, 0, 40 * 256), 0, o);
    g = qp[Q].gen;
    send(ev_timeout(Q, g), 24'h001028, o);
    check(o.gi_valid && o.gi.op == GI_PROBE && o.gi.psn_a == 24'h001027, "tail probe");
    send(ev_ack_high(Q, 24'h001000, 0, 64'b0, 24'h001027), 0, o);
    check_update(o, 24'h1000, 24'h1028, 64'h7F_FFFF_FFFF, "burst resends below the highest PSN");
    send(ev_ack_high(Q, 24'h001001, 0, 64'b0, 24'h001027), 0, o);
    check_update(o, 24'h1001, 24'h1028, 0, "holes resent in the round wait");
    send(ev_ack(Q, 24'h001020, 0, 64'b10), 0, o);
    check_update(o, 24'h1020, 24'h1028, 0, "nothing below rec_psn again");
    send(ev_ack(Q, 24'h001028, 1, 64'b0), 0, o);
    check(!qp[Q].burst_valid, "burst closed at burst_psn");
    drain();

    // A burst beyond the SACK map: snd_una alone, then releases that slide with snd_una
    send(ev_open(Q, 24'h002000, 8), 0, o);
    send(ev_post(Q, 0, 200 * 256), 0, o);
    send(ev_ack_high(Q, 24'h002000, 0, 64'b1, 24'h0020C7), 0, o);
    check_quiet(o, "one SACK and no timeout: nothing resent");
    g = qp[Q].gen;
    send(ev_timeout(Q, g), 24'h0020C8, o);
    check_update(o, 24'h2000, 24'h20C8, 64'b1, "timeout resends snd_una alone");
    send(ev_ack_high(Q, 24'h002002, 0, 64'b0, 24'h0020C7), 0, o);
    check_update(o, 24'h2002, 24'h20C8, '1, "the scoreboard width below the highest PSN");
    send(ev_ack_high(Q, 24'h002004, 0, 64'b0, 24'h0020C7), 0, o);
    check_update(o, 24'h2004, 24'h20C8, 64'hC000_0000_0000_0000, "release slides with snd_una");
    send(ev_ack_high(Q, 24'h002004, 0, 64'b0, 24'h0020C7), 0, o);
    check_quiet(o, "a repeated ACK releases nothing");
    send(ev_ack_high(Q, 24'h0020A0, 0, 64'b0, 24'h0020C7), 0, o);
    check_update(o, 24'h20A0, 24'h20C8, 64'h7F_FFFF_FFFF, "new round up to the highest PSN");
    send(ev_ack(Q, 24'h0020C8, 1, 64'b0), 0, o);
    drain();

    // Probe and a count-only ACK
    send(ev_open(Q, 24'h7FFFFF, 9), 0, o);
    send(ev_post(Q, 0, 100), 0, o);
    send(ev_ack(Q, 24'h800000, 0, 0), 0, o);
    check_update(o, 24'h800000, 24'h800000, 0, "all PSNs acknowledged");
    g = qp[Q].gen;
    send(ev_timeout(Q, g), 24'h800000, o);
    check(o.gi_valid && o.gi.op == GI_PROBE && o.gi.psn_a == 24'h7FFFFF, "probe snd_nxt - 1");
    check_start(o, 256, "probe doubles rto");
    send(ev_ack(Q, 24'h800000, 1, 0), 0, o);
    check(o.gi_valid && o.gi.op == GI_CONFIRM && o.gi.mask == 0 && o.cr_valid &&
              o.cr.upto_idx == 1 && o.tc.op == TC_CANCEL,
          "count-only ACK confirms, completes and cancels");
    drain();

    // An ACK that finds every PSN sent begins a quiet period, and resends it draws end it
    send(ev_open(Q, 24'h003000, 8), 0, o);
    send(ev_post(Q, 0, 10 * 256), 0, o);
    send(ev_ack(Q, 24'h003002, 0, 0), 24'h00300A, o);
    check(qp[Q].tx_quiet, "ACK with every PSN sent");
    g = qp[Q].gen;
    send(ev_timeout(Q, g), 24'h00300A, o);
    check(o.cnt[CNT_PP_TIMEOUTS] && o.gi_valid && o.gi.op == GI_PROBE && o.gi.psn_a == 24'h003009,
          "quiet since the ACK: the timeout acts");
    send(ev_ack_high(Q, 24'h003003, 0, 64'b0, 24'h003009), 24'h00300A, o);
    check(o.gi_valid && o.gi.mask != '0, "burst resends after the probe");
    sent_late(Q, 24'h00300A, "resends drawn by the ACK leave in the period");
    send(ev_flush(Q), 0, o);
    drain();

    // Retry limit (7): the eighth timeout without progress fails the QP
    send(ev_open(Q, 24'h000000, 12), 0, o);
    send(ev_post(Q, 0, 9000), 0, o);
    for (int i = 1; i <= 8; i++) begin
      g = qp[Q].gen;
      send(ev_timeout(Q, g), 24'h000003, o);
      if (i < 8) begin
        check(o.gi_valid && o.tc.op == TC_START, $sformatf("timeout %0d resends", i));
      end
    end
    check(
        o.cr_valid && o.cr.kind == CR_FATAL && o.cr.status == ST_RETRY_EXCEEDED &&
          o.tc.op == TC_CANCEL && !o.gi_valid,
        "retry limit fails the QP");
    send(ev_post(Q, 1, 10), 0, o);
    check(o.cnt[CNT_PP_NOT_READY] && !o.gi_valid, "post to a failed QP is discarded");
    send(ev_flush(Q), 0, o);
    check(o.gi.op == GI_FLUSH && o.cr.kind == CR_FLUSH_MARK && o.tc.op == TC_CANCEL, "flush");
    send(ev_timeout(Q, qp[Q].gen), 0, o);
    check(o.cnt[CNT_PP_NOT_READY], "timeout after flush discarded");
    drain();
  endtask

  task automatic test_rto_cap();
    m_out_t o;
    localparam int Q = 23;
    gen_t g;
    timeout_base = 20000;
    csr.timeout_base = 20000;
    send(ev_open(Q, 24'h123456, 8), 0, o);
    send(ev_post(Q, 0, 5000), 0, o);
    check_start(o, 20000, "start with TIMEOUT_BASE");
    g = qp[Q].gen;
    send(ev_timeout(Q, g), 24'h12346A, o);
    check_start(o, 32767, "rto capped");
    g = qp[Q].gen;
    send(ev_timeout(Q, g), 24'h12346A, o);
    check_start(o, 32767, "rto stays capped");
    send(ev_flush(Q), 0, o);
    drain();
    timeout_base = 128;
    csr.timeout_base = 128;
  endtask

  task automatic test_receiver();
    m_out_t o;
    nv_event_t e;
    localparam int Q = 24;
    send(ev_open(Q, 24'h000000, 8), 0, o);
    for (int i = 1; i <= 4; i++) begin
      send(ev_rx(Q, RXO_ACCEPTED, 0, psn_t'(i), 0, 0), 0, o);
      if (i < 4) check(!o.gi_valid, "coalesced");
    end
    check(o.gi_valid && o.gi.op == GI_ACK && o.gi.psn_a == 4, "ACK at ACK_COALESCE");
    send(ev_rx(Q, RXO_ACCEPTED, 0, 5, 0, 0), 0, o);
    send(ev_rx(Q, RXO_DUPLICATE, 1, 5, 64'hF0, 3), 0, o);
    check(o.gi_valid && o.gi.mask == 64'hF0 && o.gi.msn == 3, "ack_now sends at once");
    send(ev_rx(Q, RXO_ACCEPTED, 0, 6, 0, 0), 0, o);
    send(ev_rx(Q, RXO_ACCEPTED, 0, 7, 0, 0), 0, o);
    send(ev_rx(Q, RXO_ACCEPTED, 0, 8, 0, 0), 0, o);
    check(!o.gi_valid, "count restarted after the ACK");
    send(ev_rx_complete(Q, 9, 0, 4), 0, o);
    check(o.gi_valid && o.gi.psn_a == 9 && o.gi.psn_b == 8 && o.gi.msn == 4, "RX_COMPLETE sends an ACK");
    send(ev_rx(Q, RXO_NO_BUFFER, 0, 9, 0, 0), 0, o);
    check_quiet(o, "rejected packet without ack_now");
    // Highest PSN received across rcv_nxt moves
    send(ev_rx_psn(Q, RXO_ACCEPTED, 1, 9, 64'h8000, 4, 24'h000019), 0, o);
    check(o.gi_valid && o.gi.psn_b == 24'h19, "a PSN above rcv_nxt is the highest");
    send(ev_rx_psn(Q, RXO_ACCEPTED, 1, 10, 64'h4000, 4, 24'h000009), 0, o);
    check(o.gi_valid && o.gi.psn_b == 24'h19, "an in-order PSN keeps the highest");
    send(ev_rx_psn(Q, RXO_ACCEPTED, 1, 10, 64'hC000, 4, 24'h000018), 0, o);
    check(o.gi_valid && o.gi.psn_b == 24'h19, "a lower PSN above rcv_nxt keeps the highest");
    send(ev_rx_psn(Q, RXO_ACCEPTED, 1, 24'h10A, 0, 4, 24'h000109), 0, o);
    check(o.gi_valid && o.gi.psn_b == 24'h109, "rcv_nxt past the highest");
    send(ev_rx_psn(Q, RXO_DUPLICATE, 1, 24'h10A, 0, 4, 24'h00010B), 0, o);
    check(o.gi_valid && o.gi.psn_b == 24'h109, "a duplicate is not counted as received");
    send(ev_open(Q, 24'h000000, 8), 0, o);
    send(ev_rx_psn(Q, RXO_ACCEPTED, 1, 24'h000050, 0, 0, 24'h00004F), 0, o);
    check(o.gi_valid && o.gi.psn_b == 24'h4F, "open forgets the highest PSN");
    // Merged RX_DATA: folded packets count, a kept PSN raises the highest
    e = ev_rx(Q, RXO_ACCEPTED, 0, 24'h000053, 0, 0);
    e.body.rx_data.folded = 8'd2;
    send(e, 0, o);
    check(!o.gi_valid, "three packets under ACK_COALESCE");
    e = ev_rx(Q, RXO_DUPLICATE, 0, 24'h000054, 0, 0);
    e.body.rx_data.folded = 8'd1;
    send(e, 0, o);
    check(o.gi_valid && o.gi.psn_a == 24'h54, "folded packets reach ACK_COALESCE");
    e = ev_rx(Q, RXO_ACCEPTED, 0, 24'h000055, 0, 0);
    e.body.rx_data.folded = 8'd9;
    send(e, 0, o);
    check(o.gi_valid && o.gi.psn_a == 24'h55, "ten packets send one ACK");
    e = ev_rx_psn(Q, RXO_DUPLICATE, 1, 24'h000056, 0, 0, 24'h000060);
    e.body.rx_data.kept = 1'b1;
    send(e, 0, o);
    check(o.gi_valid && o.gi.psn_b == 24'h60, "a kept PSN is the highest");
    e = ev_rx_psn(Q, RXO_DUPLICATE, 1, 24'h000056, 0, 0, 24'h000070);
    send(e, 0, o);
    check(o.gi_valid && o.gi.psn_b == 24'h60, "a duplicate PSN without kept is not");
    drain();
  endtask

  // HELD SEND-DONES
  task automatic queue_event(input nv_event_t e, input psn_t tx_next);
    pending.push_back('{ev: e, tx_next: tx_next, held: 1'b0, id: -1});
  endtask

  // Every event presented has reached the completion buffer
  task automatic settle();
    while (pending.size() != 0 || exp_ret.size() != 0) @(posedge clk);
    @(posedge clk);
  endtask

  task automatic fail_qp_by_timeouts(input int q);
    m_out_t o;
    o.cr_valid = 0;
    for (int i = 0; i < 20 && !(o.cr_valid && o.cr.kind == CR_FATAL); i++) begin
      send(ev_timeout(q, qp[q].gen), qp[q].snd_nxt, o);
    end
    check(o.cr_valid && o.cr.kind == CR_FATAL, $sformatf("QP %0d reaches its retry limit", q));
  endtask

  function automatic int youngest_waiting(input int q);
    if (cq_chain[q].size() == 0) return -1;
    return cq_entry[cq_chain[q][$]].waiting;
  endfunction

  // A send-done of QP A waits over 1,000 cycles for its answer. Its later send-dones join it,
  // its other requests and send-dones wait behind it in order, and the requests of other QPs
  // pass it and leave.
  task automatic test_held_send_done();
    m_out_t o;
    localparam int A = 19;
    localparam int OTHERS = 12;  // QPs 12 to 18
    int expect_kind[4];
    int guard;
    for (int k = 0; k < 4; k++) begin
      passed_kind[k] = 0;
      behind_kind[k] = 0;
      expect_kind[k] = 0;
    end
    send(ev_open(A, 24'h000000, 12), 0, o);
    send(ev_post(A, 0, 100), 0, o);  // PSN 0
    send(ev_post(A, 1, MAX_MSG_LEN + 1), 0, o);
    send(ev_post(A, 2, 100), 0, o);  // PSN 1
    send(ev_post(A, 3, MAX_MSG_LEN + 1), 0, o);
    send(ev_post(A, 4, 100), 0, o);  // PSN 2
    send(ev_post(A, 5, 100), 0, o);  // PSN 3
    settle();
    hold_qp[A] = 1;
    send(ev_ack(A, 24'h000001, 1, 0), 0, o);
    check(o.cr_valid && o.cr.upto_idx == 2 && o.cr.lenerr_mask == 16'b10, "first send-done of A");
    settle();
    watch_id = cq_chain[A][0];
    send(ev_ack(A, 24'h000002, 2, 0), 0, o);
    send(ev_ack(A, 24'h000003, 3, 0), 0, o);
    settle();
    check(cq_chain[A].size() == 1 && cq_entry[watch_id].confirms == 3 &&
              cq_entry[watch_id].req.upto_idx == 5 &&
              cq_entry[watch_id].req.lenerr_mask == 16'b1010,
          "two later send-dones of A join the waiting one");

    // Requests of every kind of A behind it
    fail_qp_by_timeouts(A);
    send(ev_flush(A), 0, o);
    send(ev_open(A, 24'h000100, 12), 0, o);
    settle();
    hold_qp[A] = 0;
    send(ev_post(A, 0, 100), 0, o);
    send(ev_ack(A, 24'h000101, 1, 0), 0, o);
    settle();
    for (guard = 0; guard < 2000 && youngest_waiting(A) != 0; guard++) @(posedge clk);
    check(youngest_waiting(A) == 0, "second send-done of A answered");
    send(ev_post(A, 1, 100), 0, o);
    send(ev_ack(A, 24'h000102, 2, 0), 0, o);
    settle();
    check(cq_chain[A].size() == 6 && cq_chain[A][0] == watch_id,
          $sformatf("six entries of A wait in order, %0d held", cq_chain[A].size()));

    // Other QPs: open, send-done, retry limit and flush
    for (int q = OTHERS; q < A; q++) begin
      send(ev_open(q, 24'h001000, 12), 0, o);
      send(ev_post(q, 0, 100), 0, o);
      send(ev_ack(q, 24'h001001, 1, 0), 0, o);
      expect_kind[CR_OPEN_DONE]++;
      expect_kind[CR_SEND_DONE]++;
      if (q < OTHERS + 2) begin
        send(ev_post(q, 1, 100), 0, o);
        fail_qp_by_timeouts(q);
        send(ev_flush(q), 0, o);
        expect_kind[CR_FATAL]++;
        expect_kind[CR_FLUSH_MARK]++;
      end
    end
    settle();
    for (guard = 0; guard < 2000; guard++) begin
      bit left;
      left = 0;
      for (int q = OTHERS; q < A; q++) left |= (cq_chain[q].size() != 0);
      if (!left) break;
      @(posedge clk);
    end
    while (cycle < cq_entry[watch_id].push_cycle + 1100) @(posedge clk);
    for (int k = 0; k < 4; k++) begin
      check(passed_kind[k] == expect_kind[k], $sformatf(
            "%0d of %0d %s of other QPs passed the waiting send-done", passed_kind[k],
            expect_kind[k], nv_cq_req_kind_e'(k)));
    end
    check(cq_chain[A].size() == 6 && cq_chain[A][0] == watch_id && cq_entry[watch_id].waiting != 0,
          "A's entries still wait");
    release_holds();
    drain();
    check(watch_wait >= 1000, $sformatf("held send-done waited %0d cycles", watch_wait));
    for (int k = 0; k < 4; k++) begin
      check(behind_kind[k], $sformatf("a %s of A waited behind its send-done",
                                      nv_cq_req_kind_e'(k)));
    end
    check(new_behind_other > 0, "a send-done behind another kind took a new entry");
    check(new_behind_ready > 0, "a send-done behind a ready one took a new entry");
    check(merged_lenerr_done > 0, "a merged send-done carried the lenerr bits of two pushes");
    $display("held send-done waited %0d cycles, passed by send-done %0d open %0d fatal %0d flush %0d",
             watch_wait, passed_kind[CR_SEND_DONE], passed_kind[CR_OPEN_DONE],
             passed_kind[CR_FATAL], passed_kind[CR_FLUSH_MARK]);
    watch_id = -1;
    for (int q = OTHERS; q <= A; q++) send(ev_flush(q), 0, o);
    drain();
  endtask

  // max_reads + retx_slots send-dones of distinct QPs wait, and dispatch stays open
  task automatic test_many_waiting();
    m_out_t o;
    localparam int FIRST = 26;
    localparam int WAITING = CFG.max_reads + CFG.retx_slots;
    localparam int BUSY_FIRST = FIRST + WAITING;
    int low_before;
    int events_before;
    int waiting_count;
    bit waiting_qp[int];
    for (int q = FIRST; q < FIRST + WAITING; q++) begin
      send(ev_open(q, 24'h002000, 12), 0, o);
      send(ev_post(q, 0, 100), 0, o);
    end
    settle();
    for (int q = FIRST; q < FIRST + WAITING; q++) hold_qp[q] = 1;
    for (int q = FIRST; q < FIRST + WAITING; q++) queue_event(ev_ack(q, 24'h002001, 1, 0), 0);
    settle();
    while (cq_confirm_id.size() != 0) @(posedge clk);
    low_before = disp_low_cycles;
    events_before = events_sent;

    // Other QPs, events back to back. Their requests need no answer, so that the waiting
    // send-dones alone stand against the dispatch limit.
    for (int round = 0; round < 4; round++) begin
      for (int q = BUSY_FIRST; q < NUM_QP; q++) begin
        psn_t base;
        base = psn_t'(24'h003000 + 16 * round);
        queue_event(ev_open(q, base, 12), 0);
        queue_event(ev_post(q, 0, 100), 0);
        queue_event(ev_post(q, 1, 100), 0);
        queue_event(ev_ack(q, base + 1, 0, 0), 0);
        queue_event(ev_flush(q), 0);
      end
      settle();
    end
    foreach (cq_entry[id]) begin
      if (cq_entry[id].req.kind == CR_SEND_DONE && cq_entry[id].waiting != 0)
        waiting_qp[int'(cq_entry[id].req.qpn)] = 1;
    end
    waiting_count = waiting_qp.size();
    check(waiting_count == WAITING,
          $sformatf("%0d send-dones of distinct QPs wait", waiting_count));
    check(disp_low_cycles == low_before, $sformatf(
          "dispatch closed %0d cycles while send-dones waited", disp_low_cycles - low_before));
    check(events_sent - events_before == 4 * 5 * (NUM_QP - BUSY_FIRST),
          "events of other QPs dispatched while send-dones waited");
    $display("%0d send-dones of distinct QPs waited, %0d events passed, dispatch closed %0d cycles",
             waiting_count, events_sent - events_before, disp_low_cycles - low_before);
    release_holds();
    drain();
    for (int q = FIRST; q < FIRST + WAITING; q++) send(ev_flush(q), 0, o);
    drain();
  endtask

  // The count's maximum: the next send-done takes a new entry, later ones join that
  task automatic test_merge_limit();
    m_out_t o;
    localparam int M = 25;
    int first;
    send(ev_open(M, 24'h000000, 12), 0, o);
    hold_qp[M] = 1;
    for (int i = 0; i < WAIT_MAX + 2; i++) begin
      send(ev_post(M, idx_t'(i), 100), 0, o);
      send(ev_ack(M, psn_t'(i + 1), msn_t'(i + 1), 0), 0, o);
      if (i == 0) begin
        settle();
        first = cq_chain[M][0];
      end
    end
    settle();
    check(cq_chain[M].size() == 2 && cq_entry[first].confirms == WAIT_MAX &&
              cq_entry[cq_chain[M][1]].confirms == 2,
          $sformatf("%0d send-dones of one QP in %0d entries", WAIT_MAX + 2, cq_chain[M].size()));
    check(new_at_max > 0, "a send-done at the count's maximum took a new entry");
    $display("%0d send-dones of one QP waited in entries of %0d and %0d confirmations",
             WAIT_MAX + 2, cq_entry[first].confirms, cq_entry[cq_chain[M][1]].confirms);
    release_holds();
    drain();
    send(ev_flush(M), 0, o);
    drain();
  endtask

  // RANDOM PHASES
  task automatic random_phase(input int count, input int thresh, input int coalesce,
                              input int limit, input int base, input int mode);
    m_out_t o;
    // Registers change only while the QPs are closed.
    for (int q = 0; q < RANDOM_QPS; q++) send(ev_flush(q), 0, o);
    drain();
    dup_thresh = thresh;
    ack_coalesce = coalesce;
    retry_limit = limit;
    timeout_base = base;
    csr.dup_thresh = 7'(thresh);
    csr.ack_coalesce = 8'(coalesce);
    csr.retry_limit = 4'(limit);
    csr.timeout_base = tick_t'(base);
    ready_mode = mode;
    random_left = count;
    random_on = 1;
    drain();
    random_on  = 0;
    ready_mode = 0;
  endtask

  initial begin
    int seed_arg;
    m_reset();
    for (int q = 0; q < NUM_QP; q++) begin
      txn_table[q] = '0;
      held_table[q] = 0;
      busy[q] = 0;
      last_ret_cycle[q] = -10;
    end
    if ($value$plusargs("seed=%d", seed_arg)) void'($urandom(seed_arg));
    trace = $test$plusargs("trace");
    csr = '0;
    csr.timer_div = 16'd320;
    csr.timeout_base = tick_t'(timeout_base);
    csr.retry_limit = 4'(retry_limit);
    csr.ack_coalesce = 8'(ack_coalesce);
    csr.dup_thresh = 7'(dup_thresh);
    csr.qp_cap = 16'd1024;
    ev_valid = 0;
    ev = '0;
    gen_instr_ready = 1;
    tmr_cmd_ready = 1;
    cq_req_ready = 1;
    confirm_done_valid = 1'b0;
    confirm_done = '0;
    txn_rd_psn = '0;
    held = 1'b0;
    txn_exp = '0;
    stall_left = '{0, 0, 0};
    repeat (3) @(posedge clk);
    rst_n = 1;
    while (!init_done) @(posedge clk);
    if (cycle < NUM_QP) fail("init_done before the sweep could finish");

    test_open_and_post();
    test_lenerr_walk();
    test_timeouts();
    test_rto_cap();
    test_receiver();
    test_held_send_done();
    test_many_waiting();
    test_merge_limit();

    answer_slow = 3;
    random_phase(30000, 3, 4, 7, 128, 1);
    random_phase(20000, 1, 1, 2, 20000, 2);
    random_phase(20000, 63, 255, 15, 1, 1);
    random_phase(15000, 5, 2, 0, 300, 2);
    random_phase(15000, 2, 3, 4, 64, 0);

    for (int c = 0; c < NUM_COV; c++) begin
      if (cov[c] == 0) fail($sformatf("model situation %s never reached", m_cov_e'(c)));
    end
    if (same_qp_tight == 0) fail("no event followed its QP's return by one cycle");
    if (disp_low_cycles == 0) fail("output FIFOs never closed dispatch");
    if (send_done_waits == 0) fail("no send-done waited for its confirmation");
    if (send_done_pushes != confirms_taken) begin
      fail($sformatf("%0d send-dones for %0d confirmations", send_done_pushes, confirms_taken));
    end
    if (cq_merges == 0) fail("no send-done joined a waiting one");
    if (joined_answers == 0) fail("no answer covered several confirmations");
    if (partial_answers == 0) fail("no answer covered part of a tag's confirmations");
    if (reordered_answers == 0) fail("no answer passed an older tag");
    if (merge_with_answer == 0) fail("no send-done joined an entry in the cycle of its answer");
    $display("events %0d instructions %0d timer commands %0d completion requests %0d", events_sent,
             gi_seen, tc_seen, cr_seen);
    $display("dispatch closed %0d cycles, tight returns %0d", disp_low_cycles, same_qp_tight);
    $display("send-dones %0d, released by their last answer %0d, merged %0d (%0d with an answer)",
             send_done_pushes, send_done_waits, cq_merges, merge_with_answer);
    $display("answers joined %0d, partial %0d, past an older tag %0d", joined_answers,
             partial_answers, reordered_answers);
    if (errors == 0) $display("PASS");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

endmodule
