module tb_evb;
  import nv_pkg::*;

  localparam nv_cfg_t CFG = NV_CFG_LAYOUT;
  localparam int NUM_QP = CFG.num_qp;
  localparam int ENTRIES = CFG.ev_entries;
  localparam int RESERVE = CFG.ev_reserved;
  localparam int MAX_CYCLES = 600000;
  localparam int STALE = 4;  // cycles a per-QP count may lag in the cap check
  localparam int SETTLE = 3;  // cycles a freed entry may take to be allocatable
  localparam int CREDITED_WAIT = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #2 clk = !clk;

  // DUT
  nv_csr_cfg_t    csr;
  logic           init_done;
  logic           cred_req_valid;
  nv_credit_req_t cred_req;
  logic           cred_rsp_valid;
  logic           cred_rsp_ok;
  logic           ack_ev_valid;
  logic           ack_ev_ready;
  nv_event_t      ack_ev;
  logic           rx_ev_valid;
  logic           rx_ev_ready;
  nv_rx_event_t   rx_ev;
  logic           tmr_ev_valid;
  logic           tmr_ev_ready;
  nv_event_t      tmr_ev;
  logic           host_ev_valid;
  logic           host_ev_ready;
  nv_event_t      host_ev;
  logic           notice_valid;
  qpn_t           notice_qpn;
  logic           deq_valid;
  qpn_t           deq_qpn;
  logic           out_valid;
  nv_deq_event_t  out_ev;
  nv_cnt_vec_t    cnt_inc;

  nv_event_buffer #(
      .CFG(CFG)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .csr           (csr),
      .init_done     (init_done),
      .cred_req_valid(cred_req_valid),
      .cred_req      (cred_req),
      .cred_rsp_valid(cred_rsp_valid),
      .cred_rsp_ok   (cred_rsp_ok),
      .ack_ev_valid  (ack_ev_valid),
      .ack_ev_ready  (ack_ev_ready),
      .ack_ev        (ack_ev),
      .rx_ev_valid   (rx_ev_valid),
      .rx_ev_ready   (rx_ev_ready),
      .rx_ev         (rx_ev),
      .tmr_ev_valid  (tmr_ev_valid),
      .tmr_ev_ready  (tmr_ev_ready),
      .tmr_ev        (tmr_ev),
      .host_ev_valid (host_ev_valid),
      .host_ev_ready (host_ev_ready),
      .host_ev       (host_ev),
      .notice_valid  (notice_valid),
      .notice_qpn    (notice_qpn),
      .deq_valid     (deq_valid),
      .deq_qpn       (deq_qpn),
      .out_valid     (out_valid),
      .out_ev        (out_ev),
      .cnt_inc       (cnt_inc)
  );

  // MODEL
  typedef struct {
    int            due;
    nv_deq_event_t ev;
  } out_item_t;

  typedef struct {
    int   cycle;
    qpn_t qpn;
  } notice_item_t;

  typedef struct {
    int cycle;  // response cycle
    qpn_t qpn;
    bit must_grant;
    bit must_refuse;
  } credit_item_t;

  nv_event_t lists[NUM_QP][$];  // events counted by a dequeue
  // what a merge needs of each listed event
  bit tail_rx_data[NUM_QP][$];
  int tail_count[NUM_QP][$];  // ACCEPTED packets merged into the entry
  bit tail_ack_now[NUM_QP][$];
  bit tail_placed[NUM_QP][$];
  psn_t tail_high[NUM_QP][$];  // latest placed PSN merged into the entry
  psn_t rcv_state[NUM_QP];  // rcv_nxt of the next RX_DATA
  int release_at[$];  // cycles a merged enqueue's entry counts free again
  int last_deq_cycle[NUM_QP];
  bit last_deq_rx_data[NUM_QP];
  int granted[NUM_QP];
  int uncredited[NUM_QP];
  int dequeued[NUM_QP];
  int count_changed[NUM_QP];  // last cycle unc or deq moved
  int credits_of[NUM_QP];  // granted, not yet used by an event
  qpn_t credit_pool[$];
  out_item_t outs[$];
  notice_item_t notices[$];
  credit_item_t credit_checks[$];
  int credit_sent[$];  // request cycles
  qpn_t credit_sent_qpn[$];
  bit credit_sent_swept[$];  // requested after the clearing sweep

  int free_entries;  // entries neither listed nor in flight
  int credits_out;
  bit freed_recently[SETTLE];  // an event left in each of the last cycles
  bit free_next;  // an event left in this cycle, its entry is free from the next
  int cycle;
  int errors;
  int unsigned serial;

  // totals
  int enqueued;
  int skipped;
  int wait_must;
  int wait_may;
  int cnt_enqueued;
  int cnt_skipped;
  int cnt_wait;
  int grants;
  int refusals;
  int ambiguous_checks;
  int reserve_used;  // timer and host enqueues with spare at or under the reserve
  int wait_seen;  // cycles a timer or host source waited with no room
  int outs_seen;
  int merges;
  int merges_kept;  // merged entries with an earlier placed PSN kept
  int merges_saturated;  // RX_DATA refused by a tail at 255 packets
  int no_merge_kind;  // RX_DATA behind another kind
  int no_merge_dequeued;  // RX_DATA whose RX_DATA tail left in this cycle or the one before

  // SOURCES
  bit ack_busy;
  bit rx_busy;
  bit tmr_busy;
  bit host_busy;
  int ack_age;
  int rx_age;

  // PHASE KNOBS
  qpn_t qp_set[$];
  int credit_pct;
  int ack_pct;
  int data_pct;
  int complete_pct;
  int tmr_pct;
  int host_pct;
  int deq_pct;

  // ORDER
  // The event due out in this cycle, from the model: each QP's events leave
  // in the order they entered, once, with the last flag of the model.
  logic expect_valid;
  nv_deq_event_t expect_ev;

  a_event_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid == expect_valid && (!out_valid || out_ev == expect_ev))
  else errors++;

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  function automatic nv_event_t make_event(input nv_ev_kind_e kind, input qpn_t qpn);
    nv_event_t ev;
    ev.kind = kind;
    ev.qpn = qpn;
    ev.body = {$urandom(), $urandom(), $urandom(), $urandom()};
    ev.body[31:0] = serial;
    serial++;
    return ev;
  endfunction

  // Placement's RX_DATA of one QP: rcv_nxt never moves back, and a placed
  // PSN lies within 256 of it
  function automatic nv_event_t make_rx_data(input qpn_t qpn);
    nv_event_t ev;
    int        offset;
    int        roll;
    ev = make_event(EV_RX_DATA, qpn);
    rcv_state[qpn] += psn_t'(($urandom_range(7) == 0) ? $urandom_range(256) : $urandom_range(2));
    roll = $urandom_range(99);
    ev.body.rx_data.outcome = (roll < 60) ? RXO_ACCEPTED : (roll < 70) ? RXO_LENGTH_ERROR :
        (roll < 80) ? RXO_DUPLICATE : (roll < 90) ? RXO_OUT_OF_WINDOW : RXO_NO_BUFFER;
    offset = $urandom_range(511) - 256;
    ev.body.rx_data.rcv_nxt = rcv_state[qpn];
    ev.body.rx_data.psn_low = 9'(rcv_state[qpn] + psn_t'(offset));
    ev.body.rx_data.ack_now = ($urandom_range(99) < 25);
    ev.body.rx_data.folded = '0;
    ev.body.rx_data.kept = 1'b0;
    ev.body.rx_data.spare = '0;
    return ev;
  endfunction

  // Placed PSN of an RX_DATA, from its bits 8:0 and rcv_nxt
  function automatic bit placed_psn(input nv_ev_rx_data_t d, output psn_t psn);
    int offset;
    offset = int'(9'(d.psn_low - d.rcv_nxt[8:0]));
    if (offset >= 256) begin
      offset -= 512;
    end
    psn = d.rcv_nxt + psn_t'(offset);
    return d.outcome inside {RXO_ACCEPTED, RXO_LENGTH_ERROR};
  endfunction

  function automatic qpn_t pick_qp();
    return qp_set[$urandom_range(qp_set.size()-1)];
  endfunction

  // DRIVE
  task automatic drive();
    int   pick;
    qpn_t qp;

    // sources hold valid and data until taken
    if (!ack_busy && credit_pool.size() != 0 && $urandom_range(99) < ack_pct) begin
      pick = $urandom_range(credit_pool.size() - 1);
      qp   = credit_pool[pick];
      credit_pool.delete(pick);
      ack_ev   = make_event(EV_RX_ACK, qp);
      ack_busy = 1'b1;
      ack_age  = 0;
    end
    if (!rx_busy && credit_pool.size() != 0 && $urandom_range(99) < data_pct) begin
      pick = $urandom_range(credit_pool.size() - 1);
      qp   = credit_pool[pick];
      credit_pool.delete(pick);
      rx_ev.ev = make_rx_data(qp);
      rx_ev.credited = 1'b1;
      rx_busy = 1'b1;
      rx_age = 0;
    end
    if (!rx_busy && $urandom_range(99) < complete_pct) begin
      rx_ev.ev = make_event(EV_RX_COMPLETE, pick_qp());
      rx_ev.credited = 1'b0;
      rx_busy = 1'b1;
      rx_age = 0;
    end
    if (!tmr_busy && $urandom_range(99) < tmr_pct) begin
      tmr_ev   = make_event(EV_TIMEOUT, pick_qp());
      tmr_busy = 1'b1;
    end
    if (!host_busy && $urandom_range(99) < host_pct) begin
      host_ev   = make_event(($urandom_range(1) == 0) ? EV_SEND_WQE : EV_QP_CMD, pick_qp());
      host_busy = 1'b1;
    end
    ack_ev_valid = ack_busy;
    rx_ev_valid = rx_busy;
    tmr_ev_valid = tmr_busy;
    host_ev_valid = host_busy;

    // dequeue a QP with events of earlier cycles
    deq_valid = 1'b0;
    deq_qpn = '0;
    if (init_done && $urandom_range(99) < deq_pct) begin
      pick = $urandom_range(qp_set.size() - 1);
      for (int i = 0; i < qp_set.size(); i++) begin
        qp = qp_set[(pick+i)%qp_set.size()];
        if (lists[qp].size() != 0) begin
          deq_valid = 1'b1;
          deq_qpn   = qp;
          break;
        end
      end
    end

    // credit request
    cred_req_valid = $urandom_range(99) < credit_pct;
    cred_req.qpn   = pick_qp();

    // expected event out
    expect_valid   = (outs.size() != 0) && (outs[0].due == cycle);
    expect_ev      = expect_valid ? outs[0].ev : '0;
  endtask

  // CHECK AND UPDATE
  // An RX_DATA merges into a tail RX_DATA still queued after this cycle's
  // dequeue, below 255 packets
  function automatic bit merges_now(input nv_event_t ev);
    qpn_t q;
    q = ev.qpn;
    if (ev.kind != EV_RX_DATA) begin
      return 1'b0;
    end
    if (lists[q].size() == 0) begin
      if (last_deq_rx_data[q] && last_deq_cycle[q] >= cycle - 1) begin
        no_merge_dequeued++;
      end
      return 1'b0;
    end
    if (!tail_rx_data[q][$]) begin
      no_merge_kind++;
      return 1'b0;
    end
    if (tail_count[q][$] >= 255) begin
      merges_saturated++;
      return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic enqueue(input nv_event_t ev, input bit credited);
    qpn_t           q;
    nv_event_t      merged;
    nv_ev_rx_data_t d;
    psn_t           own;
    bit             own_placed;
    bit             own_above;
    bit             earlier_above;

    q = ev.qpn;
    d = ev.body.rx_data;
    own_placed = (ev.kind == EV_RX_DATA) && placed_psn(d, own);
    if (merges_now(ev)) begin
      merged = ev;
      merged.body.rx_data.ack_now = d.ack_now || tail_ack_now[q][$];
      merged.body.rx_data.folded = 8'(tail_count[q][$]);
      own_above = own_placed && psn_lt(d.rcv_nxt, own);
      earlier_above = tail_placed[q][$] && psn_lt(d.rcv_nxt, tail_high[q][$]);
      if (earlier_above && (!own_above || psn_lt(own, tail_high[q][$]))) begin
        merged.body.rx_data.psn_low = tail_high[q][$][8:0];
        merged.body.rx_data.kept = 1'b1;
        merges_kept++;
      end
      lists[q][$] = merged;
      tail_count[q][$] += int'(d.outcome == RXO_ACCEPTED);
      tail_ack_now[q][$] = merged.body.rx_data.ack_now;
      if (own_placed && (!tail_placed[q][$] || psn_lt(tail_high[q][$], own))) begin
        tail_high[q][$] = own;
      end
      tail_placed[q][$] |= own_placed;
      merges++;

      // the credit is used, and the entry is free again two cycles later
      free_entries--;
      release_at.push_back(cycle + 2);
      enqueued++;
      credits_out--;
      credits_of[q]--;
      uncredited[q]--;
      count_changed[q] = cycle;
      if (!credited || credits_of[q] < 0) begin
        fail("merged RX_DATA without a credit in the testbench");
      end
      return;
    end
    lists[q].push_back(ev);
    tail_rx_data[q].push_back(ev.kind == EV_RX_DATA);
    tail_count[q].push_back(int'((ev.kind == EV_RX_DATA) && (d.outcome == RXO_ACCEPTED)));
    tail_ack_now[q].push_back((ev.kind == EV_RX_DATA) && d.ack_now);
    tail_placed[q].push_back(own_placed);
    tail_high[q].push_back(own);
    notices.push_back('{cycle: cycle, qpn: ev.qpn});
    free_entries--;
    enqueued++;
    if (credited) begin
      credits_out--;
      credits_of[ev.qpn]--;
      if (credits_of[ev.qpn] < 0) begin
        fail("credited event without a credit in the testbench");
      end
    end else begin
      uncredited[ev.qpn]++;
      count_changed[ev.qpn] = cycle;
    end
  endtask

  task automatic check_cycle();
    int           spare;
    int           settled;
    int           takes;
    bit           uncredited_now;
    bit           network;
    bit           local_ready;
    nv_event_t    ev;
    out_item_t    item;
    notice_item_t note;
    credit_item_t check;
    int           held;
    bit           room;
    bit           ambiguous;
    bit           swept;

    // entries freed and credits granted in the previous cycle count from now
    if (free_next) begin
      free_entries++;
    end
    free_next = 1'b0;
    while (release_at.size() != 0 && release_at[0] <= cycle) begin
      void'(release_at.pop_front());
      free_entries++;
    end
    if (cred_rsp_valid) begin
      if (credit_checks.size() == 0 || credit_checks[0].cycle != cycle) begin
        fail("credit response without a request two cycles before");
      end else begin
        check = credit_checks.pop_front();
        if (cred_rsp_ok && check.must_refuse) begin
          fail($sformatf("credit granted for QP %0d against the rules", check.qpn));
        end
        if (!cred_rsp_ok && check.must_grant) begin
          fail($sformatf("credit refused for QP %0d with room", check.qpn));
        end
        if (cred_rsp_ok) begin
          grants++;
          granted[check.qpn]++;
          credits_of[check.qpn]++;
          credits_out++;
          credit_pool.push_back(check.qpn);
        end else begin
          refusals++;
        end
      end
    end
    if (credit_checks.size() != 0 && credit_checks[0].cycle < cycle) begin
      fail("credit response missing");
      void'(credit_checks.pop_front());
    end
    spare   = free_entries - credits_out;

    // Entries are reused in the order they were freed, so the entries freed
    // in the last few cycles are the ones that may not be allocatable yet.
    settled = free_entries;
    for (int i = 0; i < SETTLE; i++) begin
      settled -= int'(freed_recently[i]);
    end

    // dequeue, ordered before this cycle's enqueue
    if (deq_valid) begin
      ev = lists[deq_qpn].pop_front();
      last_deq_rx_data[deq_qpn] = tail_rx_data[deq_qpn].pop_front();
      last_deq_cycle[deq_qpn] = cycle;
      void'(tail_count[deq_qpn].pop_front());
      void'(tail_ack_now[deq_qpn].pop_front());
      void'(tail_placed[deq_qpn].pop_front());
      void'(tail_high[deq_qpn].pop_front());
      item.due = cycle + 2;
      item.ev.ev = ev;
      item.ev.last = (lists[deq_qpn].size() == 0);
      outs.push_back(item);
      dequeued[deq_qpn]++;
      count_changed[deq_qpn] = cycle;
    end

    // enqueue
    takes = int'(ack_ev_ready) + int'(rx_ev_ready) + int'(tmr_ev_ready) + int'(host_ev_ready);
    if (takes > 1) begin
      fail("two sources taken in one cycle");
    end
    if (takes != 0 && !init_done) begin
      fail("source taken before init_done");
    end
    network = ack_ev_valid || rx_ev_valid;
    uncredited_now = 1'b0;
    if (ack_ev_ready) begin
      enqueue(ack_ev, 1'b1);
      ack_busy = 1'b0;
    end
    if (rx_ev_ready) begin
      rx_busy = 1'b0;
      if (rx_ev.credited) begin
        enqueue(rx_ev.ev, 1'b1);
      end else if (spare > RESERVE) begin
        enqueue(rx_ev.ev, 1'b0);
        uncredited_now = 1'b1;
      end else begin
        skipped++;
      end
    end
    if (tmr_ev_ready || host_ev_ready) begin
      if (network) begin
        fail("timer or host event taken ahead of a network event");
      end
      if (spare <= 0) begin
        fail("timer or host event took an entry held for a credit");
      end
      if (spare <= RESERVE) begin
        reserve_used++;
      end
      enqueue(tmr_ev_ready ? tmr_ev : host_ev, 1'b0);
      uncredited_now = 1'b1;
      if (tmr_ev_ready) begin
        tmr_busy = 1'b0;
      end else begin
        host_busy = 1'b0;
      end
    end

    // admission rules
    if (init_done) begin
      if (network && settled > 0 && !(ack_ev_ready || rx_ev_ready)) begin
        fail("network event not taken with entries free");
      end
      local_ready = tmr_ev_ready || host_ev_ready;
      if ((tmr_ev_valid || host_ev_valid) && !network && spare > 0 && settled > 0 && !local_ready)
      begin
        fail("timer or host event waits with an entry free");
      end
      if (tmr_ev_valid || host_ev_valid) begin
        if (spare <= 0) begin
          wait_must++;
          wait_seen++;
        end
        if (spare <= 0 || settled <= 0) begin
          wait_may++;
        end
      end
    end
    ack_age = ack_busy ? ack_age + 1 : 0;
    rx_age  = (rx_busy && rx_ev.credited) ? rx_age + 1 : 0;
    if (ack_age > CREDITED_WAIT || rx_age > CREDITED_WAIT) begin
      fail("credited event waits too long");
      ack_age = 0;
      rx_age  = 0;
    end

    // credit check of the request from the previous cycle
    if (credit_sent.size() != 0 && credit_sent[0] == cycle - 1) begin
      void'(credit_sent.pop_front());
      check.qpn = credit_sent_qpn.pop_front();
      swept = credit_sent_swept.pop_front();
      check.cycle = cycle + 1;
      held = granted[check.qpn] + uncredited[check.qpn] - dequeued[check.qpn];
      room = (spare - int'(uncredited_now)) > RESERVE;
      ambiguous = (count_changed[check.qpn] > cycle - STALE);
      check.must_grant = swept && room && !ambiguous && (held < int'(csr.qp_cap));
      check.must_refuse = !swept || !room || (!ambiguous && held >= int'(csr.qp_cap));
      if (!check.must_grant && !check.must_refuse) begin
        ambiguous_checks++;
      end
      credit_checks.push_back(check);
    end
    if (cred_req_valid) begin
      credit_sent.push_back(cycle);
      credit_sent_qpn.push_back(cred_req.qpn);
      credit_sent_swept.push_back(init_done);
    end

    // events out two cycles after their dequeue
    if (out_valid) begin
      if (outs.size() == 0 || outs[0].due != cycle) begin
        fail("event out without a dequeue two cycles before");
      end else begin
        item = outs.pop_front();
        outs_seen++;
        if (out_ev.ev !== item.ev.ev) begin
          fail($sformatf(
               "QP %0d: event %0d out, expected %0d",
               item.ev.ev.qpn,
               out_ev.ev.body[31:0],
               item.ev.ev.body[31:0]
               ));
        end
        if (out_ev.last !== item.ev.last) begin
          fail($sformatf("QP %0d: last %0b, expected %0b", item.ev.ev.qpn, out_ev.last, item.ev.last
               ));
        end
      end
      free_next = 1'b1;
    end
    for (int i = SETTLE - 1; i > 0; i--) begin
      freed_recently[i] = freed_recently[i-1];
    end
    freed_recently[0] = out_valid;
    if (outs.size() != 0 && outs[0].due < cycle) begin
      fail("event missing after a dequeue");
      void'(outs.pop_front());
    end

    // notices two cycles after an enqueue that took an entry
    if (notice_valid) begin
      if (notices.size() == 0) begin
        fail("notice without an enqueue");
      end else begin
        note = notices.pop_front();
        if (note.qpn != notice_qpn) begin
          fail($sformatf("notice for QP %0d, expected %0d", notice_qpn, note.qpn));
        end
      end
    end
    if (notices.size() != 0 && notices[0].cycle < cycle - 2) begin
      fail("notice later than two cycles after the enqueue");
      void'(notices.pop_front());
    end

    // counters
    cnt_enqueued += int'(cnt_inc[CNT_EV_ENQUEUED]);
    cnt_skipped += int'(cnt_inc[CNT_PL_COMPLETE_SKIPPED]);
    cnt_wait += int'(cnt_inc[CNT_EV_WAIT_FULL]);
    for (int i = 0; i < NUM_CNT; i++) begin
      if (cnt_inc[i] && !(i inside {CNT_EV_ENQUEUED, CNT_PL_COMPLETE_SKIPPED, CNT_EV_WAIT_FULL}))
      begin
        fail($sformatf("counter %0d counted by the event buffer", i));
      end
    end
  endtask

  task automatic step();
    @(negedge clk);
    cycle++;
    if (cycle > MAX_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
    drive();
    #1;
    check_cycle();
  endtask

  task automatic set_knobs(input int credit, input int ack, input int data, input int complete,
                           input int tmr, input int host, input int deq);
    credit_pct   = credit;
    ack_pct      = ack;
    data_pct     = data;
    complete_pct = complete;
    tmr_pct      = tmr;
    host_pct     = host;
    deq_pct      = deq;
  endtask

  task automatic random_qp_set(input int size);
    qp_set.delete();
    qp_set.push_back('0);
    qp_set.push_back(qpn_t'(NUM_QP - 1));
    while (qp_set.size() < size) begin
      qp_set.push_back(qpn_t'($urandom_range(NUM_QP - 1)));
    end
  endtask

  function automatic int total_listed();
    int total;
    total = 0;
    for (int q = 0; q < NUM_QP; q++) begin
      total += lists[q].size();
    end
    return total;
  endfunction

  // Use up the credits held, dequeue everything, and wait for the sources
  task automatic drain(input string name);
    int guard;
    set_knobs(0, 100, 100, 0, 0, 0, 100);
    for (int q = 0; q < NUM_QP; q++) begin
      if (lists[q].size() != 0) begin
        qp_set.push_back(qpn_t'(q));
      end
    end
    guard = 0;
    while (credit_pool.size() != 0 || ack_busy || rx_busy || tmr_busy || host_busy ||
           total_listed() != 0 || outs.size() != 0 || notices.size() != 0 ||
           credit_checks.size() != 0 || credit_sent.size() != 0 || release_at.size() != 0) begin
      step();
      guard++;
      if (guard > 20 * ENTRIES) begin
        fail($sformatf("%s: drain does not finish", name));
        break;
      end
    end
    repeat (8) step();
    if (free_entries != ENTRIES || credits_out != 0) begin
      fail($sformatf(
           "%s: %0d entries free and %0d credits out after drain", name, free_entries, credits_out
           ));
    end
    if (u_dut.u_free.free_count + u_dut.reuse_count != ENTRIES) begin
      fail($sformatf(
           "%s: buffer reports %0d free entries after drain",
           name,
           u_dut.u_free.free_count + u_dut.reuse_count
           ));
    end
  endtask

  // FILL
  // Credits are taken up to the reserve while few of their events are sent,
  // RX_COMPLETE is then dropped, and timer and host events take the reserve
  // but none of the entries held for the outstanding credits. The credited
  // events then find their entries, RX_DATA merging on the full buffer, and
  // the buffer churns for a while.
  task automatic fill(input string name, input int tmr, input int host);
    int refused_run;
    int start;

    qp_set.delete();
    for (int i = 0; i < 8; i++) begin
      qp_set.push_back(qpn_t'(i * 31 + 1));
    end
    csr.qp_cap = 16'(ENTRIES / 4);
    set_knobs(100, 30, 0, 0, 0, 0, 0);
    refused_run = 0;
    while (refused_run < 40) begin
      step();
      if (cred_rsp_valid) begin
        refused_run = cred_rsp_ok ? 0 : refused_run + 1;
      end
    end
    set_knobs(0, 0, 0, 0, 0, 0, 0);
    while (ack_busy || rx_busy || credit_checks.size() != 0) begin
      step();
    end
    repeat (4) step();
    if (free_entries - credits_out != RESERVE || total_listed() + credits_out != ENTRIES - RESERVE)
    begin
      fail($sformatf(
           "%s: network events and credits hold %0d entries, %0d spare",
           name,
           total_listed() + credits_out,
           free_entries - credits_out
           ));
    end
    if (credits_out < 100) begin
      fail($sformatf("%s: only %0d credits held for the reserve check", name, credits_out));
    end

    start = skipped;
    set_knobs(0, 0, 0, 100, 0, 0, 0);
    repeat (50) step();
    set_knobs(0, 0, 0, 0, 0, 0, 0);
    while (rx_busy) begin
      step();
    end
    if (skipped - start < 40) begin
      fail($sformatf("%s: only %0d RX_COMPLETE dropped on a full buffer", name, skipped - start));
    end

    start = reserve_used;
    set_knobs(0, 0, 0, 0, tmr, host, 0);
    repeat (RESERVE * 3) step();
    if (reserve_used - start != RESERVE || total_listed() + credits_out != ENTRIES) begin
      fail($sformatf(
           "%s: %0d timer and host events in the reserve, %0d entries held",
           name,
           reserve_used - start,
           total_listed() + credits_out
           ));
    end
    start = wait_seen;
    repeat (30) step();
    if (wait_seen - start < 30) begin
      fail($sformatf("%s: timer and host sources did not wait on a full buffer", name));
    end

    start = merges;
    set_knobs(0, 100, 100, 0, 0, 0, 0);
    while (credit_pool.size() != 0 || ack_busy || rx_busy) begin
      step();
    end
    repeat (4) step();
    if (total_listed() + free_entries != ENTRIES ||
        u_dut.u_free.free_count + u_dut.reuse_count != free_entries) begin
      fail($sformatf(
           "%s: %0d entries listed and %0d free after %0d merges on a full buffer, buffer has %0d",
           name,
           total_listed(),
           free_entries,
           merges - start,
           u_dut.u_free.free_count + u_dut.reuse_count
           ));
    end
    if (merges - start < 20) begin
      fail($sformatf("%s: only %0d merges on a full buffer", name, merges - start));
    end

    set_knobs(50, 100, 100, 20, 100, 100, 70);
    repeat (3000) step();
    set_knobs(0, 0, 0, 0, 0, 0, 100);
    drain(name);
  endtask

  // CAP
  task automatic cap_case();
    qpn_t qp;
    int   start;

    qp = qpn_t'(9);
    qp_set.delete();
    qp_set.push_back(qp);
    csr.qp_cap = 16'd6;
    set_knobs(100, 0, 0, 0, 0, 0, 0);
    start = grants;
    repeat (60) step();
    if (grants - start != 6) begin
      fail($sformatf("cap: %0d credits granted to one QP under a cap of 6", grants - start));
    end
    set_knobs(0, 100, 100, 0, 30, 0, 0);
    repeat (60) step();
    set_knobs(100, 100, 100, 0, 0, 0, 40);
    repeat (400) step();
    drain("cap");
  endtask

  // MERGE
  // RX_DATA of one QP with no dequeue fold into one entry: each uses its
  // credit and gives the entry back, so grants go on past the cap.
  task automatic merge_case();
    qpn_t qp;
    int   start_grants;
    int   start_merges;

    qp = qpn_t'(17);
    qp_set.delete();
    qp_set.push_back(qp);
    csr.qp_cap = 16'd4;
    set_knobs(100, 0, 100, 0, 0, 0, 0);
    start_grants = grants;
    start_merges = merges;
    repeat (800) step();
    set_knobs(0, 0, 100, 0, 0, 0, 0);
    while (credit_pool.size() != 0 || rx_busy || credit_checks.size() != 0) begin
      step();
    end
    repeat (4) step();
    if (lists[qp].size() > 2 || merges - start_merges < 60 || grants - start_grants < 60) begin
      fail($sformatf(
           "merge: %0d entries listed, %0d merges and %0d grants under a cap of 4",
           lists[qp].size(),
           merges - start_merges,
           grants - start_grants
           ));
    end
    if (u_dut.u_free.free_count + u_dut.reuse_count != free_entries ||
        int'(u_dut.spare) != free_entries - credits_out) begin
      fail($sformatf(
           "merge: buffer has %0d free and %0d spare, expected %0d and %0d",
           u_dut.u_free.free_count + u_dut.reuse_count,
           u_dut.spare,
           free_entries,
           free_entries - credits_out
           ));
    end

    // the tail leaving in the enqueue cycle or the one before takes no merge
    set_knobs(100, 0, 60, 0, 20, 20, 70);
    repeat (3000) step();
    drain("merge");
  endtask

  initial begin
    csr = '0;
    csr.qp_cap = 16'(CFG.ev_cap_default);
    cred_req_valid = 1'b0;
    cred_req = '0;
    ack_ev_valid = 1'b0;
    ack_ev = '0;
    rx_ev_valid = 1'b0;
    rx_ev = '0;
    tmr_ev_valid = 1'b0;
    tmr_ev = '0;
    host_ev_valid = 1'b0;
    host_ev = '0;
    deq_valid = 1'b0;
    deq_qpn = '0;
    expect_valid = 1'b0;
    expect_ev = '0;
    cycle = 0;
    errors = 0;
    serial = 1;
    free_entries = ENTRIES;
    credits_out = 0;
    free_next = 1'b0;
    for (int i = 0; i < SETTLE; i++) begin
      freed_recently[i] = 1'b0;
    end
    for (int q = 0; q < NUM_QP; q++) begin
      granted[q] = 0;
      uncredited[q] = 0;
      dequeued[q] = 0;
      count_changed[q] = 0;
      credits_of[q] = 0;
      rcv_state[q] = psn_t'(q * 40503);
      last_deq_cycle[q] = -10;
      last_deq_rx_data[q] = 1'b0;
    end
    {merges, merges_kept, merges_saturated, no_merge_kind, no_merge_dequeued} = '0;
    {ack_busy, rx_busy, tmr_busy, host_busy} = '0;
    {enqueued, skipped, wait_must, wait_may, cnt_enqueued, cnt_skipped, cnt_wait} = '0;
    {grants, refusals, ambiguous_checks, reserve_used, wait_seen, outs_seen, ack_age, rx_age} = '0;
    random_qp_set(8);
    set_knobs(0, 0, 0, 0, 0, 0, 0);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // requests and sources during the clearing sweep are refused or held
    set_knobs(20, 0, 0, 0, 50, 50, 0);
    while (!init_done) begin
      step();
    end
    drain("init");

    // mixed traffic over many QPs
    random_qp_set(40);
    csr.qp_cap = 16'd48;
    set_knobs(70, 60, 60, 15, 15, 15, 85);
    repeat (20000) step();
    drain("random");

    // one and two QPs: one-entry lists, enqueue and dequeue of one QP in one
    // cycle, dequeues of one QP in consecutive cycles
    qp_set.delete();
    qp_set.push_back(qpn_t'(3));
    csr.qp_cap = 16'd8;
    set_knobs(80, 70, 70, 20, 30, 30, 90);
    repeat (6000) step();
    qp_set.push_back(qpn_t'(200));
    set_knobs(90, 90, 90, 10, 20, 20, 60);
    repeat (6000) step();
    drain("one QP");

    // sustained rate: one enqueue and one dequeue every cycle
    random_qp_set(16);
    csr.qp_cap = 16'(CFG.ev_cap_default);
    set_knobs(100, 100, 100, 0, 100, 100, 100);
    repeat (200) step();
    begin
      int start_enq;
      int start_out;
      start_enq = enqueued;
      start_out = outs_seen;
      repeat (5000) step();
      $display("sustained: %0d enqueues and %0d events out in 5000 cycles", enqueued - start_enq,
               outs_seen - start_out);
      if (enqueued - start_enq < 5000 || outs_seen - start_out < 5000) begin
        fail("sustained: less than one enqueue and one dequeue a cycle");
      end
    end
    drain("sustained");

    fill("fill", 0, 60);
    fill("refill", 60, 0);
    fill("refill both", 60, 60);
    cap_case();
    merge_case();

    // mixed traffic at a tight cap
    random_qp_set(12);
    csr.qp_cap = 16'd20;
    set_knobs(90, 50, 50, 30, 25, 25, 50);
    repeat (20000) step();
    drain("tight cap");

    if (cnt_enqueued != enqueued) begin
      fail($sformatf("EV_ENQUEUED counted %0d, expected %0d", cnt_enqueued, enqueued));
    end
    if (cnt_skipped != skipped) begin
      fail($sformatf("PL_COMPLETE_SKIPPED counted %0d, expected %0d", cnt_skipped, skipped));
    end
    if (cnt_wait < wait_must || cnt_wait > wait_may) begin
      fail($sformatf("EV_WAIT_FULL counted %0d, expected %0d to %0d", cnt_wait, wait_must, wait_may
           ));
    end
    $display("events %0d enqueued, %0d RX_COMPLETE dropped, %0d in the reserve", enqueued, skipped,
             reserve_used);
    $display("merges %0d, %0d keeping an earlier PSN; no merge: %0d behind another kind, ",
             merges, merges_kept, no_merge_kind,
             "%0d with the tail just dequeued, %0d at 255 packets", no_merge_dequeued,
             merges_saturated);
    if (merges_kept == 0 || no_merge_kind == 0 || no_merge_dequeued == 0 || merges_saturated == 0)
    begin
      fail("a merge case was not reached");
    end
    $display("credits %0d granted, %0d refused, %0d checks inside the stale-count window", grants,
             refusals, ambiguous_checks);
    $display("timer and host waits: %0d cycles counted", cnt_wait);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
