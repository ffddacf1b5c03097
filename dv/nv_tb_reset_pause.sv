// Top-level tests of a payload write failure reported once, a MAC pause at a message's last frame and register accesses held through reset
package nv_tb_reset_pause_pkg;
  import nv_tb_pkg::*;
  import nv_tb_model_pkg::*;
  import nv_tb_axil_pkg::*;
  import nv_tb_host_pkg::*;
  import nv_tb_link_pkg::*;
  import nv_tb_tests_pkg::*;
  import nv_tb_directed_pkg::*;
  import nv_tb_errors_pkg::*;
  import nv_tb_recovery_pkg::*;
  import nv_tb_completions_pkg::*;
  import nv_tb_confirm_pkg::*;

  // Raised by a test to keep an engine's register master running through the engine's reset
  bit register_master_live[2];

  // First error response of engine B's writes inside one range
  class nv_tb_error_time extends nv_tb_write_listener;
    longint unsigned lo;
    longint unsigned hi;
    realtime         first;

    virtual function void response(int engine, nv_tb_burst_t burst, logic [1:0] resp);
      if (engine == 1 && resp != 2'b00 && first == 0 && burst.addr < hi && burst.addr + 128 * burst.beats > lo)
        first = $realtime;
    endfunction
  endclass

  // Frames from A to one QP of B: the watch of first beats on A's stream, and arrival of each
  // last beat at B
  class nv_tb_frame_times extends nv_tb_qp_tx_watch;
    realtime arrivals[$];
    int      arrival_psns[$];

    function new(int dest_qpn, logic [31:0] dest_ip);
      super.new(dest_qpn, dest_ip);
    endfunction

    virtual function void rx_last(int src, const ref byte unsigned bytes[$]);
      if (src != 0 || bytes.size() < 50) return;
      if ({bytes[30], bytes[31], bytes[32], bytes[33]} != dest_ip) return;
      if ({bytes[43], bytes[44], bytes[45]} != 24'(dest_qpn)) return;
      arrivals.push_back($realtime);
      arrival_psns.push_back({bytes[47], bytes[48], bytes[49]});
    endfunction
  endclass

  class nv_tb_reset_pause extends nv_tb_confirm;
    realtime period;

    function new();
      super.new();
      case (test_name)
        "dma_error_once":      timer_defaults(8, 32, 3);
        "tx_pause_last_frame": timer_defaults(16, 40, 0);
        default: ;
      endcase
    endfunction

    task measure_period();
      realtime start;
      @(tick);
      start = $realtime;
      @(tick);
      period = $realtime - start;
    endtask

    function int cycles_between(realtime from, realtime to);
      return $rtoi((to - from) / period + (to >= from ? 0.5 : -0.5));
    endfunction

    // WRITE FAILURE REPORTED ONCE
    // Two single-packet messages reach B's QP before the error response of
    // message 0's first payload write, so placement asks for a completion of
    // each. The QP drains from the first one, and the second entry must be
    // FLUSHED. Writes answer after 64 cycles to keep message 1 ahead of the
    // error response at every size.
    task test_dma_error_once();
      int sizes[2] = '{256, 4096};
      check_packet_count = 0;
      axi_error_expected[1] = 1;
      host_cq_setup(0, 0, 8);
      host_cq_setup(1, 0, 8);
      foreach (sizes[trial]) begin
        int qpn_a = qp_number(40 + 2 * trial);
        int qpn_b = qp_number(41 + 2 * trial);
        logic [23:0] psn = 24'h010000 * (trial + 1);
        longint unsigned addr;
        nv_tb_error_time error_time = new;
        nv_tb_frame_times frames = new(qpn_b, IP_B);
        nv_tb_qp qb;
        realtime second_in = 0;
        string what = $sformatf("dma_error_once %0d-byte messages", sizes[trial]);

        open_pair(qpn_a, qpn_b, 12, psn, 24'h000000);
        recv_at(1, qpn_b, sizes[trial], addr);
        recv(1, qpn_b, sizes[trial]);
        error_time.lo = addr & ~64'h7F;
        error_time.hi = (addr & ~64'h7F) + 128;
        get_store(1).set_error_range(error_time.lo, error_time.hi);
        write_listeners.push_back(error_time);
        links[0].watches.push_back(frames);
        model.expect_drain(1, qpn_b, ST_DMA_ERROR);
        model.expect_drain(0, qpn_a, ST_RETRY_EXCEEDED);
        settle();
        send(0, qpn_a, sizes[trial]);
        send(0, qpn_a, sizes[trial]);
        wait_qp_idle(1, qpn_b);
        wait_qp_idle(0, qpn_a);
        wait_qp_state(1, qpn_b, QP_STATE_ERROR);
        wait_qp_state(0, qpn_a, QP_STATE_ERROR);
        expect_qp_state(1, qpn_b, QP_STATE_ERROR, ST_DMA_ERROR);
        get_store(1).set_error_range(0, 0);
        links[0].watches.pop_back();
        write_listeners.pop_back();

        // Case reached: message 1 was taken by B before the error response
        foreach (frames.arrivals[i])
          if (frames.arrival_psns[i] == 24'(psn + 1) && second_in == 0) second_in = frames.arrivals[i];
        qb = model.find(1, qpn_b);
        $display("figure: %s error response at %0t, message 1 taken by B at %0t; receive completions %0d DMA_ERROR, %0d FLUSHED, %0d OK",
                 what, error_time.first, second_in, qb.status_count[ST_DMA_ERROR], qb.status_count[ST_FLUSHED],
                 qb.status_count[ST_OK]);
        if (error_time.first == 0)
          tb_error($sformatf("%s: no write into receive buffer 0 was answered with an error", what));
        else if (second_in == 0 || second_in >= error_time.first)
          tb_error($sformatf("%s: message 1 did not reach B before the error response, so its completion was never requested",
                             what));
        if (qb.status_count[ST_DMA_ERROR] != 1 || qb.status_count[ST_FLUSHED] != 1)
          tb_error($sformatf("%s: receive queue completed %0d DMA_ERROR and %0d FLUSHED, expected one of each", what,
                             qb.status_count[ST_DMA_ERROR], qb.status_count[ST_FLUSHED]));
      end
    endtask

    // MAC PAUSE AT THE LAST FRAME
    // A two-packet message whose second frame meets a pause of 1,000 cycles,
    // longer than the timeout, at offsets -4 to +15 cycles from that frame's
    // first offer, three times each. The peer acknowledges everything, so
    // with a retry limit of 0 any timeout that acts fails the QP. A trial
    // predicts the second offer from the first frame's offer and the gap of
    // the trials whose second frame the pause could not move, and is run
    // again on a fresh QP pair when the pause landed elsewhere. Each send
    // waits 0 to 15 cycles more to vary the timer's phase.
    task test_tx_pause_last_frame();
      localparam int PAUSE_CYCLES = 1000;
      localparam int ATTEMPTS = 4;
      int gap = -1;
      int pair = 0;
      int trials = 0;
      int failed = 0;
      int missed = 0;
      int caught = 0;
      host_cq_setup(0, 0, 8);
      host_cq_setup(1, 0, 8);
      measure_period();

      for (int offset = -4; offset <= 15; offset++)
        for (int repeat_index = 0; repeat_index < 3; repeat_index++) begin
          bit hit = 0;
          for (int attempt = 0; attempt < ATTEMPTS && !hit; attempt++) begin
            int state;
            int status;
            int seen;
            int length = rand_range(4097, 8192);
            int qpn = qp_number(16 + pair);
            nv_tb_frame_times frames = new(qpn, IP_B);
            realtime start;
            string what;
            pair++;

            open_pair(qpn, qpn, 12, $urandom, $urandom);
            recv(1, qpn, 8192);
            settle();
            repeat (rand_range(0, 15)) @(tick);
            links[0].watches.push_back(frames);
            send(0, qpn, length);

            // The first trial runs without a pause to learn the gap
            while (frames.offers.size() == 0) @(tick);
            if (gap >= 0) begin
              start = frames.offers[0] + (gap + offset) * period;
              links[0].pause_from = start - 1.25 * period;
              links[0].pause_until = links[0].pause_from + PAUSE_CYCLES * period;
            end
            for (int waited = 0; waited < 20000 && model.pending_qp(0, qpn) + model.pending_qp(1, qpn) != 0;
                 waited++)
              @(tick);
            links[0].pause_from = 0;
            links[0].pause_until = 0;
            links[0].watches.pop_back();

            if (frames.offers.size() < 2 || frames.arrivals.size() < 2) begin
              tb_error($sformatf("tx_pause_last_frame: QP %0d sent %0d frames, %0d arrived, expected two", qpn,
                                 frames.offers.size(), frames.arrivals.size()));
              return;
            end
            if (gap < 0) begin
              gap = cycles_between(frames.offers[0], frames.offers[1]);
              $display("figure: tx_pause_last_frame second frame offered %0d cycles after the first", gap);
              hit = 0;
            end else begin
              seen = cycles_between(frames.offers[1], start);
              // The gap is predicted from earlier trials and can differ by a cycle
              hit = seen >= offset - 1 && seen <= offset + 1;
              if (hit && frames.arrivals[1] > start + PAUSE_CYCLES * period) caught++;

              // Frames leave back to back, so a pause that starts before the second offer holds the first frame's
              // tail and moves the second offer behind the pause
              if (offset < 0)
                hit = seen <= offset - PAUSE_CYCLES + 2 && seen >= offset - PAUSE_CYCLES - 1;
              if (seen > 0) gap = cycles_between(frames.offers[0], frames.offers[1]);
            end
            what = $sformatf("tx_pause_last_frame offset %0d, QP %0d, %0d bytes", offset, qpn, length);

            // An unfinished QP is reset so that the trials go on
            if (model.pending_qp(0, qpn) + model.pending_qp(1, qpn) != 0) begin
              tb_error($sformatf("%s: entries still open 20,000 cycles after the send", what));
              check_packet_count = 0;
              if (model.pending_qp(1, qpn) != 0) host_qp_reset(1, qpn);
            end
            host_qp_state(0, qpn, state, status);
            if (state != QP_STATE_READY) begin
              failed++;
              tb_error($sformatf("%s: QP in state %0d with status %0d after the pause, nothing was lost", what, state,
                                 status));
            end
            if (gap >= 0 && start != 0) begin
              if (hit) trials++;
              else missed++;
              if (verbose || !hit)
                $display("[%0t] %s: pause started %0d cycles after the second frame's offer%s", $time, what, seen,
                         hit ? "" : ", trial run again");
            end
          end
          if (!hit)
            tb_error($sformatf("tx_pause_last_frame: offset %0d not reached in %0d attempts", offset, ATTEMPTS));
        end
      wait_idle("tx_pause_last_frame");
      $display("figure: tx_pause_last_frame %0d trials at their offset, %0d run again, %0d QPs failed", trials, missed,
               failed);
      if (trials != 60) tb_error($sformatf("tx_pause_last_frame: %0d of 60 trials reached their offset", trials));
      // A short last frame can leave before a late pause starts, so only part of the trials at
      // offsets from 0 catch it
      $display("figure: tx_pause_last_frame %0d trials from offset 0 held the last frame under the pause", caught);
      if (caught < 20)
        tb_error($sformatf("tx_pause_last_frame: only %0d trials held the last frame under the pause, expected 20 or more",
                           caught));
    endtask

    // REGISTER ACCESS HELD THROUGH RESET
    // Engine A alone is reset for 3 to 12 cycles with its register master
    // kept running. The access is queued in the cycle the reset is requested,
    // so its valid is high by the first rising edge in reset and stays high
    // until the engine takes it.
    task reset_with_access(input int cycles, input nv_tb_axil_req request, input string what);
      hosts[0].lock();
      register_master_live[0] = 1;
      axil_queue[0].push_back(request);
      engine_reset_request[0] = 1;
      repeat (cycles - 1) @(tick);
      engine_reset_request[0] = 0;
      for (int waited = 0; waited < 2000 && !request.done; waited++) @(tick);
      if (!request.done) begin
        tb_error($sformatf("%s: no response 2,000 cycles after reset", what));

        // A second reset with the master in it clears the lost access
        register_master_live[0] = 0;
        engine_reset_request[0] = 1;
        repeat (4) @(tick);
        engine_reset_request[0] = 0;
        repeat (4) @(tick);
      end
      register_master_live[0] = 0;
      hosts[0].unlock();
    endtask

    task test_reset_access_held();
      int accesses = 0;
      hosts[0].poll_enable = 0;
      for (int cycles = 3; cycles <= 12; cycles++) begin
        nv_tb_axil_req read_id = new;
        nv_tb_axil_req write_div = new;
        nv_tb_axil_req read_div = new;
        logic [31:0] value = 32'h0000_0100 + cycles;
        string what;

        read_id.addr = REG_ID;
        read_id.no_delay = 1;
        what = $sformatf("reset_access_held ID read through %0d reset cycles", cycles);
        reset_with_access(cycles, read_id, what);
        if (read_id.done) begin
          accesses++;
          if (read_id.resp != RESP_OKAY || read_id.data != ID_VALUE)
            tb_error($sformatf("%s: answered %0d with 0x%08h, expected OKAY with 0x%08h", what, read_id.resp,
                               read_id.data, ID_VALUE));
        end
        repeat (20) @(tick);

        write_div.write = 1;
        write_div.addr = REG_TIMER_DIV;
        write_div.data = value;
        write_div.no_delay = 1;
        what = $sformatf("reset_access_held TIMER_DIV write through %0d reset cycles", cycles);
        reset_with_access(cycles, write_div, what);
        if (write_div.done) begin
          accesses++;
          if (write_div.resp != RESP_OKAY)
            tb_error($sformatf("%s: answered %0d, expected OKAY", what, write_div.resp));
          read_div.addr = REG_TIMER_DIV;
          hosts[0].axil.access(read_div);
          if (read_div.resp != RESP_OKAY || read_div.data != value)
            tb_error($sformatf("%s: TIMER_DIV reads back 0x%08h (response %0d), expected 0x%08h", what, read_div.data,
                               read_div.resp, value));
        end
        repeat (20) @(tick);
      end
      $display("figure: reset_access_held %0d of 20 accesses held through reset were answered after it", accesses);

      // Engine A set up again and a short exchange
      hosts[0].wait_init_done();
      hosts[0].configure(MAC_A, GW_MAC_A, IP_A, UDP_PORT, timer_div, timeout_base, retry_limit, ack_coalesce,
                         dup_thresh);
      fork
        hosts[0].run_poller();
      join_none
      host_cq_setup(0, 0, 8);
      host_cq_setup(1, 0, 8);
      open_pair(qp_number(90), qp_number(91), 12, 24'h000500, 24'h000600);
      exchange(qp_number(90), qp_number(91), 2, 5000);
      wait_idle("reset_access_held");
    endtask

    virtual task run_test();
      case (test_name)
        "dma_error_once":      test_dma_error_once();
        "tx_pause_last_frame": test_tx_pause_last_frame();
        "reset_access_held":   test_reset_access_held();
        default:               super.run_test();
      endcase
    endtask
  endclass

endpackage
