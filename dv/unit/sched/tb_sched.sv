module tb_sched;
  import nv_pkg::*;

  localparam nv_cfg_t CFG = NV_CFG_DEFAULT;
  localparam int unsigned NUM_QP = CFG.num_qp;
  localparam int unsigned PIPE_DELAY = 5;  // dispatch to S4 return
  localparam int unsigned MAX_CYCLES = 400000;
  localparam real DISPATCH_TARGET = 0.95;
  localparam int unsigned HOT_GAP_TARGET = 12;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #2 clk = !clk;

  // DUT
  logic notice_valid;
  qpn_t notice_qpn;
  logic ret_valid;
  qpn_t ret_qpn;
  logic ret_last;
  logic disp_ok;
  logic deq_valid;
  qpn_t deq_qpn;

  nv_scheduler #(
      .CFG(CFG)
  ) u_dut (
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

  // MODEL OF THE BUFFER AND THE PIPELINE
  // queued: events counted by a dequeue, that is enqueued in an earlier cycle
  int unsigned queued                                                   [    NUM_QP];
  bit          in_pipe                                                  [    NUM_QP];
  int unsigned dispatches                                               [    NUM_QP];
  bit          pipe_valid                                               [PIPE_DELAY];
  qpn_t        pipe_qpn                                                 [PIPE_DELAY];
  bit          pipe_last                                                [PIPE_DELAY];
  bit          notice_pending;  // notice owed in this cycle
  qpn_t        notice_pending_qpn;
  int unsigned cycle;
  int unsigned errors;
  int unsigned total_enqueued;
  int unsigned total_dispatched;

  // stimulus of the cycle, set by the phase
  bit          enq_now;
  qpn_t        enq_qpn;
  int unsigned disp_ok_pct;
  int unsigned notice_now_pct;  // share of notices in the enqueue cycle

  // observation
  bit          watch_qp_valid;
  qpn_t        watch_qp;
  int unsigned watch_last_cycle;
  int unsigned watch_max_gap;
  int unsigned window_cycles;
  int unsigned window_dispatches;
  bit          window_on;

  // DISPATCH BOUND
  // A QP that enters a queue behind P others is dispatched within 2 * P + 1
  // cycles with disp_ok high, counted from the cycle after it entered.
  int unsigned ok_cycles;  // cycles with disp_ok high before this one
  int unsigned ok_at_push                                               [    NUM_QP];
  int unsigned bound_of                                                 [    NUM_QP];

  function automatic int unsigned occupancy(input bit returning);
    if (returning) begin
      return 32'(u_dut.u_ret_queue.u_head.count) + 32'(u_dut.u_ret_queue.read_pending) +
          32'(u_dut.u_ret_queue.ram_count);
    end
    return 32'(u_dut.u_new_queue.u_head.count) + 32'(u_dut.u_new_queue.read_pending) +
        32'(u_dut.u_new_queue.ram_count);
  endfunction

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.ret_push) begin
        ok_at_push[u_dut.in_ret_idx] <= ok_cycles + 32'(disp_ok);
        bound_of[u_dut.in_ret_idx]   <= 2 * (occupancy(1'b1) - 32'(u_dut.ret_pop)) + 1;
      end
      if (u_dut.new_push) begin
        ok_at_push[u_dut.in_notice_idx] <= ok_cycles + 32'(disp_ok);
        bound_of[u_dut.in_notice_idx]   <= 2 * (occupancy(1'b0) - 32'(u_dut.new_pop)) + 1;
      end
      ok_cycles <= ok_cycles + 32'(disp_ok);
    end
  end

  // Written inline: the same check through a function call did not fire in
  // the simulator on a planted starvation fault.
  a_dispatch_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    deq_valid |-> (ok_cycles - ok_at_push[deq_qpn]) <= bound_of[deq_qpn])
  else errors++;

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  // One cycle: drive, sample after the outputs settle, update the model
  task automatic step();
    bit   notice_drive;
    qpn_t notice_drive_qpn;
    bit   carry;
    qpn_t carry_qpn;
    bit   last;

    @(negedge clk);
    cycle++;
    if (cycle > MAX_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end

    // notice of this or the previous cycle's enqueue
    notice_drive     = notice_pending;
    notice_drive_qpn = notice_pending_qpn;
    carry            = 1'b0;
    carry_qpn        = '0;
    if (enq_now) begin
      if (!notice_pending && ($urandom_range(99) < notice_now_pct)) begin
        notice_drive     = 1'b1;
        notice_drive_qpn = enq_qpn;
      end else begin
        carry     = 1'b1;
        carry_qpn = enq_qpn;
      end
    end
    notice_valid = notice_drive;
    notice_qpn = notice_drive_qpn;

    // return from S4
    ret_valid = pipe_valid[PIPE_DELAY-1];
    ret_qpn = pipe_qpn[PIPE_DELAY-1];
    ret_last = pipe_last[PIPE_DELAY-1];
    disp_ok = $urandom_range(99) < disp_ok_pct;

    #1;
    if (ret_valid) begin
      in_pipe[ret_qpn] = 1'b0;
    end

    // dispatch, counted against enqueues of earlier cycles only
    for (int i = PIPE_DELAY - 1; i > 0; i--) begin
      pipe_valid[i] = pipe_valid[i-1];
      pipe_qpn[i]   = pipe_qpn[i-1];
      pipe_last[i]  = pipe_last[i-1];
    end
    pipe_valid[0] = 1'b0;
    if (deq_valid) begin
      if (!disp_ok) begin
        fail("dispatch with disp_ok low");
      end
      if (32'(deq_qpn) >= NUM_QP) begin
        fail($sformatf("dispatch of QP %0d out of range", deq_qpn));
      end else if (in_pipe[deq_qpn]) begin
        fail($sformatf("QP %0d dispatched while in the pipeline", deq_qpn));
      end else if (queued[deq_qpn] == 0) begin
        fail($sformatf("QP %0d dispatched with no event", deq_qpn));
      end else begin
        queued[deq_qpn]--;
        last = (queued[deq_qpn] == 0);
        in_pipe[deq_qpn] = 1'b1;
        dispatches[deq_qpn]++;
        total_dispatched++;
        pipe_valid[0] = 1'b1;
        pipe_qpn[0]   = deq_qpn;
        pipe_last[0]  = last;
      end
      if (watch_qp_valid && (deq_qpn == watch_qp)) begin
        if (watch_last_cycle != 0 && (cycle - watch_last_cycle) > watch_max_gap) begin
          watch_max_gap = cycle - watch_last_cycle;
        end
        watch_last_cycle = cycle;
      end
    end
    if (window_on) begin
      window_cycles++;
      window_dispatches += 32'(deq_valid);
    end

    // this cycle's enqueue counts from the next cycle on
    if (enq_now) begin
      queued[enq_qpn]++;
      total_enqueued++;
    end
    notice_pending     = carry;
    notice_pending_qpn = carry_qpn;
    enq_now            = 1'b0;
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) step();
  endtask

  // Run without new events until every QP is idle again
  task automatic drain(input string name);
    int unsigned quiet;
    int unsigned left;

    disp_ok_pct = 100;
    quiet = 0;
    while (quiet < 40) begin
      step();
      quiet = deq_valid ? 0 : quiet + 1;
    end
    left = 0;
    for (int q = 0; q < NUM_QP; q++) begin
      if (queued[q] != 0 || in_pipe[q]) begin
        left++;
        if (left <= 4) begin
          fail($sformatf("%s: QP %0d left with %0d events", name, q, queued[q]));
        end
      end
    end
    if (u_dut.is_active != '0) begin
      fail($sformatf("%s: information table not idle after drain", name));
    end
  endtask

  task automatic reset_model();
    for (int q = 0; q < NUM_QP; q++) begin
      queued[q]     = 0;
      in_pipe[q]    = 1'b0;
      dispatches[q] = 0;
    end
    for (int i = 0; i < PIPE_DELAY; i++) begin
      pipe_valid[i] = 1'b0;
      pipe_qpn[i]   = '0;
      pipe_last[i]  = 1'b0;
    end
    notice_pending = 1'b0;
    enq_now        = 1'b0;
  endtask

  // DIRECTED: NOTICE AND RETURN OF ONE QP IN ONE CYCLE
  // The QP's single event is dispatched, and a new event is enqueued so that
  // its notice reaches the scheduler in the return cycle. The QP must be
  // dispatched exactly once more and then stay idle, which needs
  // hasNewEvents clear after the same-cycle case.
  task automatic same_cycle_case(input qpn_t qp, input int unsigned extra_events);
    int unsigned start;
    int unsigned start_cycle;
    int unsigned dispatch_cycle;

    disp_ok_pct    = 100;
    notice_now_pct = 100;
    start          = dispatches[qp];
    start_cycle    = cycle;
    enq_now        = 1'b1;
    enq_qpn        = qp;
    step();
    dispatch_cycle = 0;
    while (dispatch_cycle == 0) begin
      step();
      if (deq_valid && deq_qpn == qp) begin
        dispatch_cycle = cycle;
      end
      if (cycle > start_cycle + 1000) begin
        fail("same-cycle case: no dispatch");
        return;
      end
    end
    // ret_valid comes PIPE_DELAY cycles after the dispatch
    repeat (PIPE_DELAY - 1 - extra_events) step();
    repeat (extra_events) begin
      enq_now = 1'b1;
      enq_qpn = qp;
      step();
    end
    // enqueue whose notice is driven in the return cycle
    enq_now = 1'b1;
    enq_qpn = qp;
    step();
    if (!(ret_valid && ret_qpn == qp && notice_valid && notice_qpn == qp)) begin
      fail("same-cycle case: notice and return not aligned");
    end
    drain("same-cycle case");
    if (dispatches[qp] - start != 2 + extra_events) begin
      fail($sformatf(
           "same-cycle case: %0d dispatches, expected %0d", dispatches[qp] - start, 2 + extra_events
           ));
    end
  endtask

  // RANDOM TRAFFIC
  task automatic random_traffic(input int unsigned cycles, input int unsigned qps,
                                input int unsigned enq_pct, input int unsigned ok_pct);
    qpn_t pool[];

    pool = new[qps];
    pool[0] = '0;
    pool[1] = qpn_t'(NUM_QP - 1);
    for (int i = 2; i < qps; i++) begin
      pool[i] = qpn_t'($urandom_range(NUM_QP - 1));
    end
    for (int c = 0; c < cycles; c++) begin
      disp_ok_pct    = ok_pct;
      notice_now_pct = 50;
      if ($urandom_range(99) < enq_pct) begin
        enq_now = 1'b1;
        enq_qpn = pool[$urandom_range(qps-1)];
      end
      step();
    end
    drain("random traffic");
  endtask

  // DISPATCH RATE
  // Every QP is preloaded and one event a cycle keeps arriving for a QP drawn
  // uniformly, so the buffer stays loaded.
  task automatic measure_rate(input int unsigned qps, output real rate);
    int unsigned preload;

    disp_ok_pct    = 100;
    notice_now_pct = 0;
    preload        = 8;
    for (int q = 0; q < qps; q++) begin
      repeat (preload) begin
        enq_now = 1'b1;
        enq_qpn = qpn_t'(q * (NUM_QP / qps));
        step();
      end
    end
    for (int c = 0; c < 22000; c++) begin
      window_on = (c >= 2000);
      enq_now   = 1'b1;
      enq_qpn   = qpn_t'($urandom_range(qps - 1) * (NUM_QP / qps));
      step();
    end
    window_on = 1'b0;
    rate = real'(window_dispatches) / real'(window_cycles);
    window_cycles = 0;
    window_dispatches = 0;
    drain("dispatch rate");
  endtask

  // HOT QP
  // One QP with events always queued, nothing else active
  task automatic measure_hot(output int unsigned max_gap, output int unsigned served);
    qpn_t qp;
    int unsigned start;

    qp               = qpn_t'(NUM_QP / 3);
    disp_ok_pct      = 100;
    notice_now_pct   = 0;
    watch_qp_valid   = 1'b1;
    watch_qp         = qp;
    watch_last_cycle = 0;
    watch_max_gap    = 0;
    start            = dispatches[qp];
    for (int c = 0; c < 3000; c++) begin
      if (queued[qp] < 4) begin
        enq_now = 1'b1;
        enq_qpn = qp;
      end
      step();
    end
    watch_qp_valid = 1'b0;
    max_gap = watch_max_gap;
    served = dispatches[qp] - start;
    drain("hot QP");
  endtask

  real         rate_64;
  real         rate_256;
  int unsigned hot_gap;
  int unsigned hot_served;

  initial begin
    notice_valid = 1'b0;
    notice_qpn = '0;
    ret_valid = 1'b0;
    ret_qpn = '0;
    ret_last = 1'b0;
    disp_ok = 1'b0;
    cycle = 0;
    errors = 0;
    total_enqueued = 0;
    total_dispatched = 0;
    window_on = 1'b0;
    window_cycles = 0;
    window_dispatches = 0;
    watch_qp_valid = 1'b0;
    reset_model();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    same_cycle_case(qpn_t'(5), 0);
    same_cycle_case(qpn_t'(NUM_QP - 1), 1);
    same_cycle_case(qpn_t'(77), 3);
    random_traffic(20000, 300, 40, 70);
    random_traffic(10000, 6, 90, 90);
    random_traffic(10000, 2000, 100, 100);

    measure_rate(64, rate_64);
    measure_rate(256, rate_256);
    measure_hot(hot_gap, hot_served);

    $display("dispatch rate, 64 active QPs: %0.4f (target %0.2f)", rate_64, DISPATCH_TARGET);
    $display("dispatch rate, 256 active QPs: %0.4f (target %0.2f)", rate_256, DISPATCH_TARGET);
    $display("hot QP: largest gap %0d cycles over %0d dispatches (target %0d)", hot_gap,
             hot_served, HOT_GAP_TARGET);
    $display("events %0d enqueued, %0d dispatched", total_enqueued, total_dispatched);
    if (rate_64 < DISPATCH_TARGET || rate_256 < DISPATCH_TARGET) begin
      fail("dispatch rate below target");
    end
    if (hot_gap > HOT_GAP_TARGET || hot_served < 100) begin
      fail("hot QP served less often than the target");
    end
    if (total_enqueued != total_dispatched) begin
      fail("events enqueued and dispatched differ");
    end
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
