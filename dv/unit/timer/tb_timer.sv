module tb_timer;
  import nv_pkg::*;

  localparam int NQ = 16;
  localparam nv_cfg_t CFG = '{
      num_qp: NQ,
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
  localparam longint WATCHDOG = 64'd3_000_000;

  // DUT
  logic        clk;
  logic        rst_n;
  nv_csr_cfg_t csr;
  logic        init_done;
  logic        cmd_valid;
  logic        cmd_ready;
  nv_tmr_cmd_t cmd;
  logic        ev_valid;
  logic        ev_ready;
  nv_event_t   ev;

  nv_timer #(
      .CFG(CFG)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .csr      (csr),
      .init_done(init_done),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .cmd      (cmd),
      .ev_valid (ev_valid),
      .ev_ready (ev_ready),
      .ev       (ev)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // MODEL
  // Ticks are counted from the first cycle init_done is high: tick n begins
  // n * timer_div cycles later. A start in tick n with delay d is due in tick
  // n + d and must be delivered in that tick or the next.
  longint cyc;
  longint init_cyc;
  int div;
  bit armed[NQ];
  longint due[NQ];
  int cur_gen[NQ];
  int next_gen[NQ];
  bit maybe[NQ][256];  // superseded after its due tick: may still fire
  longint maybe_due[NQ][256];
  bit strict;  // ev_ready has been high long enough to check lateness
  longint strict_from;  // lateness is checked for timers due from this tick
  longint due_override;  // due tick of the next start, when it is cut
  int errors;
  bit verbose;
  int fired;
  int stale_fired;
  int commands;
  longint burst_first;
  longint burst_last;
  int burst_count;

  function automatic longint tick_of(input longint c);
    return (c < init_cyc) ? 0 : (c - init_cyc) / div;
  endfunction

  task automatic fail(input string msg);
    errors++;
    $error("[%0d] %s", cyc, msg);
  endtask

  always @(posedge clk) begin
    cyc <= cyc + 1;
  end

  // Monitor: runs on the values of the cycle that ends at this edge
  always @(posedge clk) begin
    if (rst_n) begin
      if (init_done && (init_cyc < 0)) begin
        init_cyc = cyc;
      end

      if (cmd_valid && cmd_ready) begin
        automatic int     q = int'(cmd.qpn);
        automatic longint now = tick_of(cyc);
        commands++;
        if (verbose) begin
          $display("[%0d] tick %0d cmd %s QP %0d gen %0d delay %0d", cyc, now, cmd.op.name(), q,
                   cmd.gen, cmd.delay);
        end
        if (armed[q]) begin
          if (now >= due[q]) begin
            maybe[q][cur_gen[q]]     = 1'b1;
            maybe_due[q][cur_gen[q]] = due[q];
          end
          armed[q] = 1'b0;
        end
        if (cmd.op == TC_START) begin
          armed[q]             = 1'b1;
          due[q]               = (due_override >= 0) ? due_override : now + longint'(cmd.delay);
          cur_gen[q]           = int'(cmd.gen);
          maybe[q][cur_gen[q]] = 1'b0;
        end
      end

      if (ev_valid && ev_ready) begin
        automatic int     q = int'(ev.qpn);
        automatic int     g = int'(ev.body.timeout.gen);
        automatic longint now = tick_of(cyc);
        if (verbose) begin
          $display("[%0d] tick %0d expiry QP %0d gen %0d", cyc, now, q, g);
        end
        if (ev.kind != EV_TIMEOUT) begin
          fail($sformatf("event kind %0d", ev.kind));
        end
        if (q >= NQ) begin
          fail($sformatf("expiry for QPN %0d", q));
        end else if (armed[q] && (cur_gen[q] == g)) begin
          if (now < due[q]) begin
            fail($sformatf("QP %0d gen %0d fired in tick %0d, due %0d", q, g, now, due[q]));
          end
          if (strict && (due[q] >= strict_from) && (now > due[q] + 1)) begin
            fail($sformatf("QP %0d gen %0d late: tick %0d, due %0d", q, g, now, due[q]));
          end
          armed[q] = 1'b0;
          fired++;
          if (burst_count == 0) begin
            burst_first = cyc;
          end
          burst_last = cyc;
          burst_count++;
        end else if (maybe[q][g]) begin
          if (now < maybe_due[q][g]) begin
            fail($sformatf("superseded QP %0d gen %0d fired early", q, g));
          end
          maybe[q][g] = 1'b0;
          stale_fired++;
        end else begin
          fail($sformatf("unexpected expiry QP %0d gen %0d in tick %0d", q, g, now));
        end
      end

      if (strict && (init_cyc >= 0)) begin
        for (int q = 0; q < NQ; q++) begin
          if (armed[q] && (due[q] >= strict_from) && (tick_of(cyc) >= due[q] + 2)) begin
            fail($sformatf(
                 "QP %0d gen %0d due %0d not fired by tick %0d", q, cur_gen[q], due[q], tick_of(cyc)
                 ));
            armed[q] = 1'b0;
          end
        end
      end

      if (errors > 20) begin
        $fatal(1, "too many errors");
      end
    end
  end

  always @(posedge clk) begin
    if (cyc > WATCHDOG) begin
      $fatal(1, "watchdog: %0d cycles", cyc);
    end
  end

  // DRIVERS
  function automatic longint accept_tick();
    return tick_of(cyc);
  endfunction

  // Drivers act at the falling edge with blocking assignments, so a command
  // driven in cycle c is accepted at the end of cycle c.
  task automatic send(input nv_tmr_op_e op, input int q, input int delay);
    cmd_valid = 1'b1;
    cmd.op    = op;
    cmd.qpn   = qpn_t'(q);
    cmd.gen   = gen_t'(next_gen[q]);
    cmd.delay = tick_t'(delay);
    next_gen[q] = (next_gen[q] + 1) % 256;
    while (!cmd_ready) begin
      @(negedge clk);
    end
    @(negedge clk);
    cmd_valid = 1'b0;
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic idle_ticks(input int ticks);
    idle(ticks * div);
  endtask

  function automatic int armed_count();
    int n = 0;
    for (int q = 0; q < NQ; q++) begin
      n += int'(armed[q]);
    end
    return n;
  endfunction

  // Wait for every armed timer, at most until the latest due tick has passed
  task automatic drain();
    longint last = tick_of(cyc);
    for (int q = 0; q < NQ; q++) begin
      if (armed[q] && (due[q] > last)) begin
        last = due[q];
      end
    end
    while ((armed_count() != 0) && (tick_of(
        cyc
    ) <= last + 2)) begin
      @(negedge clk);
    end
    idle(4 * div);
    if (armed_count() != 0) begin
      fail($sformatf("%0d timers never fired", armed_count()));
    end
  endtask

  function automatic int random_delay();
    int pick = $urandom_range(99);
    if (pick < 40) return $urandom_range(16, 1);
    if (pick < 70) return $urandom_range(300, 1);
    if (pick < 80) return $urandom_range(260, 250);
    if (pick < 95) return $urandom_range(3000, 256);
    return $urandom_range(255, 1) + 256 * $urandom_range(12, 1);
  endfunction

  task automatic random_phase(input int cycles, input int cmd_pct, input int qps);
    repeat (cycles) begin
      if ($urandom_range(99) < cmd_pct) begin
        automatic int q = $urandom_range(qps - 1);
        if ($urandom_range(99) < 78) begin
          send(TC_START, q, random_delay());
        end else begin
          send(TC_CANCEL, q, 0);
        end
      end else begin
        @(negedge clk);
      end
    end
  endtask

  // Backpressure: lateness is not checked while ev_ready toggles, and only for
  // timers due well after it ends, once the walker has caught up.
  task automatic set_backpressure(input bit on);
    strict = !on;
    if (!on) begin
      strict_from = tick_of(cyc) + 64;
    end
  endtask

  bit hold;  // ev_ready low throughout

  always @(posedge clk) begin
    if (hold) begin
      ev_ready <= 1'b0;
    end else if (!strict) begin
      ev_ready <= ($urandom_range(99) < 40);
    end else begin
      ev_ready <= 1'b1;
    end
  end

  task automatic same_deadline(input int ahead, input int qps);
    longint target = accept_tick() + ahead;
    for (int q = 0; q < qps; q++) begin
      send(TC_START, q, int'(target - accept_tick()));
    end
  endtask

  // TEST
  int     seed;
  longint long_ticks;

  initial begin
    errors       = 0;
    fired        = 0;
    stale_fired  = 0;
    commands     = 0;
    cyc          = 0;
    init_cyc     = -1;
    strict       = 1'b1;
    hold         = 1'b0;
    due_override = -1;
    strict_from  = 0;
    burst_count  = 0;
    for (int q = 0; q < NQ; q++) begin
      armed[q]    = 1'b0;
      next_gen[q] = q * 17;
      for (int g = 0; g < 256; g++) begin
        maybe[q][g] = 1'b0;
      end
    end
    verbose = $test$plusargs("verbose");
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    div = 16 + 8 * $urandom_range(3);
    if ($value$plusargs("div=%d", div)) begin
    end
    csr           = '0;
    csr.timer_div = 16'(div);
    cmd_valid     = 1'b0;
    cmd           = '0;
    rst_n         = 1'b0;
    $display("tb_timer: timer_div %0d", div);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    if (cmd_ready) begin
      fail("cmd_ready before init_done");
    end
    while (!init_done) begin
      @(negedge clk);
    end
    @(negedge clk);

    // One per QP, successive ticks
    for (int q = 0; q < NQ; q++) begin
      send(TC_START, q, q + 1);
    end
    drain();

    // Every QP due in one fine tick: one expiry a cycle
    burst_count = 0;
    same_deadline(6, NQ);
    drain();
    if (burst_count != NQ) begin
      fail($sformatf("burst of %0d expiries, expected %0d", burst_count, NQ));
    end else if (burst_last - burst_first > NQ + 6) begin
      fail($sformatf("burst took %0d cycles", burst_last - burst_first + 1));
    end
    $display("tb_timer: %0d expiries of one tick in %0d cycles", burst_count,
             burst_last - burst_first + 1);

    // Every QP due in one tick through the coarse wheel
    burst_count = 0;
    same_deadline(300, NQ);
    drain();
    if (burst_count != NQ) begin
      fail($sformatf("coarse burst of %0d expiries, expected %0d", burst_count, NQ));
    end

    // Expiries held back: commands still flow and nothing is lost
    set_backpressure(1'b1);
    hold = 1'b1;
    same_deadline(3, NQ);
    same_deadline(300, NQ / 2);
    for (int i = 0; i < 40 * div; i++) begin
      if (!cmd_ready) begin
        fail("cmd_ready low while expiries are held");
      end
      if (i % 7 == 0) begin
        send(TC_START, NQ / 2 + $urandom_range(NQ / 2 - 1), $urandom_range(20, 1));
      end else begin
        idle(1);
      end
    end
    hold = 1'b0;
    set_backpressure(1'b0);
    drain();

    // Deadlines moved later, earlier, between wheels, and cancelled
    send(TC_START, 0, 2000);
    send(TC_START, 1, 5);
    send(TC_START, 2, 700);
    send(TC_START, 3, 40);
    send(TC_START, 4, 300);
    idle(3);
    send(TC_START, 0, 7);  // coarse to fine, earlier
    send(TC_START, 1, 600);  // fine to coarse, later
    send(TC_START, 2, 900);  // coarse to coarse, later
    send(TC_START, 3, 2);  // fine to fine, earlier
    send(TC_CANCEL, 4, 0);
    idle_ticks(4);
    send(TC_START, 0, 3);  // restart inside its own tick window
    send(TC_START, 5, 255);
    send(TC_START, 6, 256);
    send(TC_START, 7, 511);
    send(TC_START, 8, 512);
    drain();

    // Restart and cancel racing the due tick
    for (int i = 0; i < 200; i++) begin
      automatic int q = $urandom_range(NQ - 1);
      send(TC_START, q, $urandom_range(3, 1));
      idle($urandom_range(3 * div));
      if ($urandom_range(1) == 1) begin
        send(TC_START, q, $urandom_range(4, 1));
      end else begin
        send(TC_CANCEL, q, 0);
      end
    end
    drain();

    // Random traffic
    random_phase(60000, 20, NQ);
    random_phase(20000, 60, 4);
    set_backpressure(1'b1);
    random_phase(30000, 25, NQ);
    set_backpressure(1'b0);
    random_phase(30000, 35, NQ);
    drain();

    // Tick counter wrap and the longest delays
    if ($value$plusargs("long=%d", long_ticks)) begin
      // Stall the walker on tick t with held expiries, so it lags by a known
      // number of ticks. A delay reaching past one coarse turn from the
      // walker's tick is cut to that turn.
      longint stall_tick;
      set_backpressure(1'b1);
      hold       = 1'b1;
      stall_tick = accept_tick() + 3;
      same_deadline(3, NQ - 3);
      while (tick_of(
          cyc
      ) < stall_tick + 5) begin
        idle(1);
      end
      due_override = stall_tick + 65535;
      send(TC_START, NQ - 1, 65535);
      due_override = -1;
      send(TC_START, NQ - 2, int'(stall_tick + 65535 - accept_tick()));
      send(TC_START, NQ - 3, int'(stall_tick + 65534 - accept_tick()));
      hold = 1'b0;
      set_backpressure(1'b0);
      for (int q = NQ / 2; q < NQ - 3; q++) begin
        send(TC_START, q, 65535 - 2 * q);
      end
      while (tick_of(
          cyc
      ) < long_ticks) begin
        random_phase(5000, 10, NQ / 2);
      end
      drain();
    end

    $display("tb_timer: %0d commands, %0d expiries, %0d from superseded starts", commands, fired,
             stale_fired);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $error("FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
