module tb_loop;
  import nv_pkg::*;

  localparam nv_cfg_t CFG = NV_CFG_LAYOUT;
  localparam int NUM_QP = CFG.num_qp;
  localparam int STAGES = 4;  // S1 to S4
  localparam int MAX_CYCLES = 300000;
  localparam real DISPATCH_TARGET = 0.95;
  localparam int HOT_GAP_TARGET = 12;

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
  logic           disp_valid;
  nv_deq_event_t  disp_ev;
  logic           ret_valid;
  qpn_t           ret_qpn;
  logic           ret_last;
  logic           disp_ok;
  nv_cnt_vec_t    cnt_inc;

  nv_event_buffer #(
      .CFG(CFG)
  ) u_event_buffer (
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
      .out_valid     (disp_valid),
      .out_ev        (disp_ev),
      .cnt_inc       (cnt_inc)
  );

  nv_scheduler #(
      .CFG(CFG)
  ) u_scheduler (
      .clk         (clk),
      .rst_n       (rst_n),
      .notice_valid(notice_valid),
      .notice_qpn  (notice_qpn),
      .ret_valid   (ret_valid),
      .ret_qpn     (ret_qpn),
      .ret_last    (ret_last),
      .disp_ok     (disp_ok),
      .deq_valid   (deq_valid),
      .deq_qpn     (deq_qpn)
  );

  // PIPELINE MODEL
  // S1 takes the event from the buffer, S4 returns the QP with its last flag.
  logic stage_valid[STAGES];
  qpn_t stage_qpn  [STAGES];
  logic stage_last [STAGES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < STAGES; i++) begin
        stage_valid[i] <= 1'b0;
        stage_qpn[i]   <= '0;
        stage_last[i]  <= 1'b0;
      end
    end else begin
      stage_valid[0] <= disp_valid;
      stage_qpn[0]   <= disp_ev.ev.qpn;
      stage_last[0]  <= disp_ev.last;
      for (int i = 1; i < STAGES; i++) begin
        stage_valid[i] <= stage_valid[i-1];
        stage_qpn[i]   <= stage_qpn[i-1];
        stage_last[i]  <= stage_last[i-1];
      end
    end
  end

  // S1 is the cycle the event arrives, so the return leaves three cycles later
  assign ret_valid = stage_valid[STAGES-2];
  assign ret_qpn   = stage_qpn[STAGES-2];
  assign ret_last  = stage_last[STAGES-2];

  // MODEL
  nv_event_t   lists             [NUM_QP]                    [$];
  bit          in_flight         [NUM_QP];
  qpn_t        credit_pool       [     $];
  int          credit_wait       [     $];  // request cycles
  qpn_t        credit_qpn        [     $];
  int          cycle;
  int          errors;
  int unsigned serial;
  int          enqueued;
  int          processed;
  bit          ack_busy;
  bit          tmr_busy;
  bit          host_busy;

  // knobs
  qpn_t        qp_set            [     $];
  int          credit_pct;
  int          ack_pct;
  int          tmr_pct;
  int          host_pct;
  int          ok_pct;

  // measurement
  bit          window_on;
  int          window_cycles;
  int          window_dispatches;
  bit          watch_on;
  qpn_t        watch_qp;
  int          watch_last;
  int          watch_gap;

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

  function automatic qpn_t pick_qp();
    return qp_set[$urandom_range(qp_set.size()-1)];
  endfunction

  task automatic step();
    int pick;

    @(negedge clk);
    cycle++;
    if (cycle > MAX_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end

    // drive
    if (!ack_busy && credit_pool.size() != 0 && $urandom_range(99) < ack_pct) begin
      pick   = $urandom_range(credit_pool.size() - 1);
      ack_ev = make_event(EV_RX_ACK, credit_pool[pick]);
      credit_pool.delete(pick);
      ack_busy = 1'b1;
    end
    if (!tmr_busy && $urandom_range(99) < tmr_pct) begin
      tmr_ev   = make_event(EV_TIMEOUT, pick_qp());
      tmr_busy = 1'b1;
    end
    if (!host_busy && $urandom_range(99) < host_pct) begin
      host_ev   = make_event(EV_SEND_WQE, pick_qp());
      host_busy = 1'b1;
    end
    ack_ev_valid = ack_busy;
    tmr_ev_valid = tmr_busy;
    host_ev_valid = host_busy;
    cred_req_valid = $urandom_range(99) < credit_pct;
    cred_req.qpn = pick_qp();
    disp_ok = $urandom_range(99) < ok_pct;

    #1;

    // returns leave the pipeline
    if (ret_valid) begin
      in_flight[ret_qpn] = 1'b0;
    end

    // dispatch
    if (deq_valid) begin
      if (in_flight[deq_qpn]) begin
        fail($sformatf("QP %0d dispatched while in the pipeline", deq_qpn));
      end
      in_flight[deq_qpn] = 1'b1;
      if (window_on) begin
        window_dispatches++;
      end
      if (watch_on && deq_qpn == watch_qp) begin
        if (watch_last != 0 && cycle - watch_last > watch_gap) begin
          watch_gap = cycle - watch_last;
        end
        watch_last = cycle;
      end
    end
    if (window_on) begin
      window_cycles++;
    end

    // event reaching S1, in order per QP
    if (disp_valid) begin
      if (lists[disp_ev.ev.qpn].size() == 0) begin
        fail($sformatf("event for QP %0d with none queued", disp_ev.ev.qpn));
      end else if (disp_ev.ev !== lists[disp_ev.ev.qpn][0]) begin
        fail($sformatf(
             "QP %0d: event %0d at S1, expected %0d",
             disp_ev.ev.qpn,
             disp_ev.ev.body[31:0],
             lists[disp_ev.ev.qpn][0].body[31:0]
             ));
        void'(lists[disp_ev.ev.qpn].pop_front());
      end else begin
        void'(lists[disp_ev.ev.qpn].pop_front());
      end
      processed++;
    end

    // enqueues
    if (ack_ev_ready) begin
      lists[ack_ev.qpn].push_back(ack_ev);
      ack_busy = 1'b0;
      enqueued++;
    end
    if (tmr_ev_ready) begin
      lists[tmr_ev.qpn].push_back(tmr_ev);
      tmr_busy = 1'b0;
      enqueued++;
    end
    if (host_ev_ready) begin
      lists[host_ev.qpn].push_back(host_ev);
      host_busy = 1'b0;
      enqueued++;
    end

    // credits
    if (cred_rsp_valid) begin
      if (cred_rsp_ok) begin
        credit_pool.push_back(credit_qpn[0]);
      end
      void'(credit_wait.pop_front());
      void'(credit_qpn.pop_front());
    end
    if (cred_req_valid) begin
      credit_wait.push_back(cycle);
      credit_qpn.push_back(cred_req.qpn);
    end
  endtask

  task automatic set_knobs(input int credit, input int ack, input int tmr, input int host,
                           input int ok);
    credit_pct = credit;
    ack_pct    = ack;
    tmr_pct    = tmr;
    host_pct   = host;
    ok_pct     = ok;
  endtask

  function automatic int total_listed();
    int total;
    total = 0;
    for (int q = 0; q < NUM_QP; q++) begin
      total += lists[q].size();
    end
    return total;
  endfunction

  task automatic drain(input string name);
    int guard;
    set_knobs(0, 100, 0, 0, 100);
    guard = 0;
    while (credit_pool.size() != 0 || credit_wait.size() != 0 || ack_busy || tmr_busy ||
           host_busy || total_listed() != 0) begin
      step();
      guard++;
      if (guard > 50000) begin
        fail($sformatf("%s: events left after drain: %0d", name, total_listed()));
        break;
      end
    end
    repeat (20) step();
    for (int q = 0; q < NUM_QP; q++) begin
      if (in_flight[q]) begin
        fail($sformatf("%s: QP %0d still in the pipeline", name, q));
      end
    end
    if (u_scheduler.is_active != '0) begin
      fail($sformatf("%s: scheduler not idle after drain", name));
    end
  endtask

  task automatic spread_qp_set(input int size);
    qp_set.delete();
    for (int i = 0; i < size; i++) begin
      qp_set.push_back(qpn_t'(i * (NUM_QP / size)));
    end
  endtask

  real rate;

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
    disp_ok = 1'b0;
    {cycle, errors, enqueued, processed, window_cycles, window_dispatches} = '0;
    {watch_last, watch_gap} = '0;
    {ack_busy, tmr_busy, host_busy, window_on, watch_on} = '0;
    serial = 1;
    for (int q = 0; q < NUM_QP; q++) begin
      in_flight[q] = 1'b0;
    end
    spread_qp_set(16);
    set_knobs(0, 0, 0, 0, 0);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while (!init_done) begin
      step();
    end

    // random traffic with dispatch stalls
    qp_set.delete();
    repeat (40) qp_set.push_back(qpn_t'($urandom_range(NUM_QP - 1)));
    set_knobs(60, 70, 20, 20, 80);
    repeat (20000) step();
    drain("random");

    // few QPs: the loop turns on the same QPs all the time
    spread_qp_set(3);
    set_knobs(80, 90, 40, 40, 95);
    repeat (10000) step();
    drain("few QPs");

    // dispatch rate with 64 QPs and the buffer loaded
    spread_qp_set(64);
    set_knobs(0, 0, 100, 100, 0);
    while (total_listed() < 64 * 8) begin
      step();
    end
    set_knobs(100, 100, 100, 100, 100);
    repeat (2000) step();
    window_on = 1'b1;
    repeat (20000) step();
    window_on = 1'b0;
    rate = real'(window_dispatches) / real'(window_cycles);
    drain("dispatch rate");

    // one hot QP
    qp_set.delete();
    qp_set.push_back(qpn_t'(77));
    set_knobs(0, 0, 100, 100, 100);
    watch_qp = qpn_t'(77);
    watch_on = 1'b1;
    repeat (3000) step();
    watch_on = 1'b0;
    drain("hot QP");

    $display("loop: %0d events enqueued, %0d reached S1", enqueued, processed);
    $display("loop: dispatch rate with 64 loaded QPs %0.4f (target %0.2f)", rate, DISPATCH_TARGET);
    $display("loop: hot QP largest gap %0d cycles (target %0d)", watch_gap, HOT_GAP_TARGET);
    if (enqueued != processed) begin
      fail("events enqueued and processed differ");
    end
    if (rate < DISPATCH_TARGET) begin
      fail("dispatch rate below target");
    end
    if (watch_gap == 0 || watch_gap > HOT_GAP_TARGET) begin
      fail("hot QP gap over target");
    end
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
