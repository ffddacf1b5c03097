package nv_tb_tests_pkg;
  import nv_tb_pkg::*;
  import nv_tb_model_pkg::*;
  import nv_tb_host_pkg::*;
  import nv_tb_link_pkg::*;

  localparam logic [47:0] MAC_A = 48'h02_00_00_00_00_0A;
  localparam logic [47:0] MAC_B = 48'h02_00_00_00_00_0B;
  localparam logic [47:0] GW_MAC_A = 48'h02_00_00_00_01_0A;
  localparam logic [47:0] GW_MAC_B = 48'h02_00_00_00_01_0B;
  localparam logic [31:0] IP_A = 32'h0A00_0001;
  localparam logic [31:0] IP_B = 32'h0A00_0002;
  localparam logic [15:0] UDP_PORT = 16'h4E56;

  // QPs of each engine, set by the testbench top
  int qp_count = 4096;

  // Tests of two engines joined by the link, run by name
  class nv_tb_tests;
    string test_name = "one_message";
    int timer_div = 64;
    int timeout_base = 128;
    int retry_limit = 7;
    int ack_coalesce = 4;
    int dup_thresh = 3;
    int quiet_cycles = 3000;
    int settle_cycles = 500;
    int verbose = 0;
    real max_retx_ratio = 1.5;

    nv_tb_model model;
    nv_tb_host hosts[2];
    nv_tb_link_dir links[2];
    longint unsigned wr_id_serial;
    int cmd_refused_expected[2];
    int pl_length_error_min[2];
    int hi_cq_error_expected[2];
    bit check_packet_count = 1;
    bit check_retx_ratio = 0;

    function new();
      void'($value$plusargs("TEST=%s", test_name));
      void'($value$plusargs("TIMER_DIV=%d", timer_div));
      void'($value$plusargs("TIMEOUT_BASE=%d", timeout_base));
      void'($value$plusargs("RETRY_LIMIT=%d", retry_limit));
      void'($value$plusargs("ACK_COALESCE=%d", ack_coalesce));
      void'($value$plusargs("DUP_THRESH=%d", dup_thresh));
      void'($value$plusargs("QUIET_CYCLES=%d", quiet_cycles));
      void'($value$plusargs("SETTLE_CYCLES=%d", settle_cycles));
      void'($value$plusargs("VERBOSE=%d", verbose));
      void'($value$plusargs("MAX_RETX_RATIO=%f", max_retx_ratio));
      model = get_model();
      model.verbose = verbose;
      for (int e = 0; e < 2; e++) begin
        hosts[e] = new(e);
        links[e] = get_link(e);
      end
    endfunction

    // ENGINE DISPATCH
    task host_qp_open(input int e, input int qpn, input int peer_qpn, input int mtu_log, input int sq_log,
                      input int rq_log, input logic [23:0] sq_psn, input logic [23:0] rq_psn,
                      input int scq, input int rcq, input bit expect_accept = 1,
                      input int early_sends = 0, input longint unsigned early_addr = 0,
                      input longint unsigned early_length = 0);
      bit accepted;
      logic [31:0] peer_ip = e == 0 ? IP_B : IP_A;
      hosts[e].qp_open(qpn, peer_qpn, peer_ip, mtu_log, sq_log, rq_log, sq_psn, rq_psn, scq, rcq,
                       expect_accept, accepted, early_sends, early_addr, early_length);
      if (!expect_accept) cmd_refused_expected[e]++;
      if (accepted) links[1 - e].clear_seen(qpn);
    endtask

    task host_qp_reset(input int e, input int qpn, input bit expect_accept = 1);
      bit accepted;
      if (expect_accept) model.expect_drain(e, qpn, ST_FLUSHED);
      hosts[e].qp_reset(qpn, expect_accept, accepted);
      if (!expect_accept) cmd_refused_expected[e]++;
    endtask

    task host_qp_state(input int e, input int qpn, output int state, output int status);
      hosts[e].qp_state(qpn, state, status);
    endtask

    task host_cq_setup(input int e, input int cq, input int log_size);
      hosts[e].cq_setup(cq, log_size);
    endtask

    task send(input int e, input int qpn, input longint unsigned length, input int offset = -1);
      longint unsigned addr;
      longint unsigned wr_id = {8'(e), 24'(qpn), 32'(wr_id_serial++)};
      if (offset < 0) offset = $urandom % 128;
      addr = get_store(e).alloc(length, 128, offset);
      hosts[e].post_send(qpn, wr_id, addr, length);
    endtask

    task recv(input int e, input int qpn, input longint unsigned length, input int offset = -1);
      longint unsigned addr;
      longint unsigned wr_id = {8'(e), 24'(qpn), 32'(wr_id_serial++)} | 64'h8000_0000_0000_0000;
      if (offset < 0) offset = $urandom % 128;
      addr = get_store(e).alloc(length, 128, offset);
      hosts[e].post_recv(qpn, wr_id, addr, length);
    endtask

    // A connection: QP qpn_a on A and qpn_b on B, PSNs per direction
    task open_pair(input int qpn_a, input int qpn_b, input int mtu_log, input logic [23:0] psn_ab,
                   input logic [23:0] psn_ba, input int cq_a = 0, input int cq_b = 0,
                   input int ring_log = 6);
      host_qp_open(1, qpn_b, qpn_a, mtu_log, ring_log, ring_log, psn_ba, psn_ab, cq_b, cq_b);
      host_qp_open(0, qpn_a, qpn_b, mtu_log, ring_log, ring_log, psn_ab, psn_ba, cq_a, cq_a);
    endtask

    // Receive entries are fetched before the first data arrives, so a test that
    // is not about NO_BUFFER does not wait out a retransmission timeout.
    task settle();
      repeat (settle_cycles) @(tick);
    endtask

    task wait_idle(input string what);
      while (model.pending(0) + model.pending(1) != 0) @(tick);
      if (verbose) $display("[%0t] %s: every entry completed", $time, what);
    endtask

    task wait_qp_idle(input int e, input int qpn);
      while (model.pending_qp(e, qpn) != 0) @(tick);
    endtask

    task expect_qp_state(input int e, input int qpn, input int state, input int status = -1);
      int seen_state;
      int seen_status;
      host_qp_state(e, qpn, seen_state, seen_status);
      if (seen_state != state || (status >= 0 && seen_status != status))
        tb_error($sformatf("engine %0d QP %0d is in state %0d with status %0d, expected state %0d%s", e, qpn,
                           seen_state, seen_status, state, status >= 0 ? $sformatf(" status %0d", status) : ""));
    endtask

    // Wait for the drain to end in the given state
    task wait_qp_state(input int e, input int qpn, input int state, input int limit = 200000);
      int seen_state;
      int seen_status;
      for (int i = 0; i < limit; i += 64) begin
        host_qp_state(e, qpn, seen_state, seen_status);
        if (seen_state == state) return;
        repeat (64) @(tick);
      end
      tb_error($sformatf("engine %0d QP %0d stayed in state %0d, expected %0d", e, qpn, seen_state, state));
    endtask

    function int rand_range(int lo, int hi);
      return lo + int'($urandom % (hi - lo + 1));
    endfunction

    // A test's QP number folded into the engines' QP count, unchanged at 4,096 QPs
    function int qp_number(int number);
      return number % qp_count;
    endfunction

    // TESTS
    task test_one_message();
      host_cq_setup(0, 0, 8);
      host_cq_setup(1, 0, 8);
      open_pair(5, 9, 12, 24'h000000, 24'h000000);
      recv(0, 5, 65536);
      recv(1, 9, 65536);
      settle();
      send(0, 5, 65536);
      send(1, 9, 65536);
      wait_idle("one_message");
    endtask

    task test_msgs_in_flight();
      int qpn_b = qp_number(300);
      host_cq_setup(0, 1, 8);
      host_cq_setup(1, 2, 8);
      open_pair(17, qpn_b, 12, 24'h000100, 24'h000200, 1, 2, 5);
      for (int i = 0; i < 16; i++) begin
        recv(1, qpn_b, 65536);
        recv(0, 17, 65536);
      end
      settle();
      for (int i = 0; i < 16; i++) begin
        send(0, 17, 65536);
        send(1, qpn_b, 65536);
      end
      wait_idle("msgs_in_flight");
    endtask

    task test_many_qps();
      int qpn_a[$];
      int qpn_b[$];
      int used_a[int];
      int used_b[int];
      int mtu[$];
      int length_ab[$];
      int length_ba[$];
      for (int cq = 0; cq < 4; cq++) begin
        host_cq_setup(0, cq, 10);
        host_cq_setup(1, cq, 10);
      end
      for (int i = 0; i < 64; i++) begin
        int a;
        int b;
        do a = $urandom % qp_count; while (used_a.exists(a));
        do b = $urandom % qp_count; while (used_b.exists(b));
        used_a[a] = 1;
        used_b[b] = 1;
        qpn_a.push_back(a);
        qpn_b.push_back(b);
        mtu.push_back(rand_range(8, 12));
      end
      for (int i = 0; i < 64; i++) begin
        int scq_a = $urandom % 4;
        int rcq_a = $urandom % 4;
        int scq_b = $urandom % 4;
        int rcq_b = $urandom % 4;
        logic [23:0] psn_ab = $urandom;
        logic [23:0] psn_ba = $urandom;
        host_qp_open(1, qpn_b[i], qpn_a[i], mtu[i], 4, 4, psn_ba, psn_ab, scq_b, rcq_b);
        host_qp_open(0, qpn_a[i], qpn_b[i], mtu[i], 4, 4, psn_ab, psn_ba, scq_a, rcq_a);
      end
      for (int m = 0; m < 4; m++)
        for (int i = 0; i < 64; i++) begin
          length_ab.push_back(rand_range(0, 3 * (1 << mtu[i])));
          length_ba.push_back(rand_range(0, 3 * (1 << mtu[i])));
          recv(1, qpn_b[i], length_ab[$] + rand_range(0, 300));
          recv(0, qpn_a[i], length_ba[$] + rand_range(0, 300));
        end
      settle();
      for (int m = 0; m < 4; m++)
        for (int i = 0; i < 64; i++) begin
          send(0, qpn_a[i], length_ab[m * 64 + i]);
          send(1, qpn_b[i], length_ba[m * 64 + i]);
        end
      wait_idle("many_qps");
    endtask

    task exchange(input int qpn_a, input int qpn_b, input int count, input int length);
      for (int i = 0; i < count; i++) begin
        recv(1, qpn_b, length);
        recv(0, qpn_a, length);
      end
      settle();
      for (int i = 0; i < count; i++) begin
        send(0, qpn_a, length);
        send(1, qpn_b, length);
      end
    endtask

    task test_psn_reopen();
      logic [23:0] psn_ab = 24'h123456;
      logic [23:0] psn_ba = 24'hABCDEF;
      host_cq_setup(0, 3, 8);
      host_cq_setup(1, 4, 8);
      open_pair(40, 41, 11, psn_ab, psn_ba, 3, 4);
      exchange(40, 41, 4, 10000);
      wait_idle("first incarnation");

      // Command rules: open of an open QP and reset of a QP in reset are refused
      host_qp_open(0, 40, 41, 11, 6, 6, psn_ab, psn_ba, 3, 3, 0);
      host_qp_reset(0, 99, 0);

      // Receive entries left over are flushed by the reset
      recv(0, 40, 5000);
      recv(0, 40, 5000);
      recv(1, 41, 5000);
      repeat (200) @(tick);
      host_qp_reset(0, 40);
      host_qp_reset(1, 41);
      wait_idle("reset");
      wait_qp_state(0, 40, QP_STATE_RESET);
      wait_qp_state(1, 41, QP_STATE_RESET);
      host_qp_reset(1, 41, 0);
      repeat (2000) @(tick);

      open_pair(40, 41, 11, psn_ab, psn_ba, 3, 4);
      expect_qp_state(0, 40, QP_STATE_READY);
      exchange(40, 41, 4, 10000);
      wait_idle("second incarnation");
    endtask

    task test_doorbell_after_open();
      longint unsigned early_addr;
      host_cq_setup(0, 0, 8);
      host_cq_setup(1, 0, 8);
      host_qp_open(1, 77, 66, 12, 6, 6, 24'h000010, 24'h000020, 0, 0);
      recv(1, 77, 20000);
      recv(1, 77, 20000);
      settle();
      early_addr = get_store(0).alloc(2 * 20000, 128, 5);
      host_qp_open(0, 66, 77, 12, 6, 6, 24'h000020, 24'h000010, 0, 0, 1, 2, early_addr, 20000);
      recv(0, 66, 3000);
      settle();
      send(1, 77, 3000);
      wait_idle("doorbell_after_open");
    endtask

    task test_zero_length();
      host_cq_setup(0, 0, 8);
      host_cq_setup(1, 0, 8);
      open_pair(3, 4, 10, 24'h00FFF0, 24'h000FF0);
      recv(1, 4, 0);
      recv(1, 4, 100);
      recv(1, 4, 4096);
      recv(1, 4, 0);
      recv(1, 4, 1);
      recv(0, 3, 0);
      settle();
      send(0, 3, 0);
      send(0, 3, 0);
      send(0, 3, 4096);
      send(0, 3, 0);
      send(0, 3, 1);
      send(1, 4, 0);
      wait_idle("zero_length");
    endtask

    task test_max_length();
      int qpn_a = qp_number(1000);
      int qpn_b = qp_number(2000);
      host_cq_setup(0, 0, 8);
      host_cq_setup(1, 0, 8);
      open_pair(qpn_a, qpn_b, 12, 24'h00A000, 24'h00B000);
      recv(1, qpn_b, MAX_MSG_BYTES, 0);
      recv(1, qpn_b, 4096);
      settle();
      send(0, qpn_a, MAX_MSG_BYTES, 3);
      send(0, qpn_a, 4096);
      wait_idle("max_length");
    endtask

    task test_over_length();
      host_cq_setup(0, 0, 8);
      host_cq_setup(1, 0, 8);
      open_pair(12, 13, 12, 24'h000000, 24'h000000);
      recv(1, 13, 8192);
      recv(1, 13, 8192);
      settle();
      send(0, 12, MAX_MSG_BYTES + 1);
      send(0, 12, 8000);
      send(0, 12, MAX_MSG_BYTES + 1);
      send(0, 12, MAX_MSG_BYTES + 1);
      send(0, 12, 5000);
      send(0, 12, MAX_MSG_BYTES + 1);
      wait_idle("over_length");
    endtask

    // A message longer than its receive buffer: LENGTH_ERROR at the receiver, OK at the sender
    task test_recv_too_long();
      host_cq_setup(0, 0, 8);
      host_cq_setup(1, 0, 8);
      open_pair(20, 21, 10, 24'h000500, 24'h000600);
      recv(1, 21, 4000);
      recv(1, 21, 2048);
      recv(1, 21, 3000);
      settle();
      send(0, 20, 4000);
      send(0, 20, 5000);
      send(0, 20, 3000);
      pl_length_error_min[1] = 1;
      wait_idle("recv_too_long");
    endtask

    task test_psn_wrap();
      host_cq_setup(0, 0, 8);
      host_cq_setup(1, 0, 8);
      open_pair(8, 8, 12, 24'hFFFFF6, 24'hFFFFFD);
      exchange(8, 8, 4, 65536);
      wait_idle("psn_wrap");
    endtask

    task test_backpressure();
      host_cq_setup(0, 0, 10);
      host_cq_setup(1, 0, 10);
      for (int i = 0; i < 8; i++) open_pair(100 + i, 200 + i, rand_range(9, 12), $urandom, $urandom);
      exchange_pairs(8);
      wait_idle("backpressure");
    endtask

    // Messages of random length both ways on QP pairs 100 + i and 200 + i
    task exchange_pairs(input int messages);
      int lengths[$];
      for (int m = 0; m < messages; m++)
        for (int i = 0; i < 8; i++) begin
          lengths.push_back(rand_range(0, 20000));
          recv(1, 200 + i, lengths[$]);
          recv(0, 100 + i, lengths[$]);
        end
      settle();
      for (int m = 0; m < messages; m++)
        for (int i = 0; i < 8; i++) begin
          send(0, 100 + i, lengths[m * 8 + i]);
          send(1, 200 + i, lengths[m * 8 + i]);
        end
    endtask

    task test_loss();
      int qps = 16;
      int messages = 16;
      void'($value$plusargs("LOSS_QPS=%d", qps));
      void'($value$plusargs("LOSS_MESSAGES=%d", messages));
      host_cq_setup(0, 0, 12);
      host_cq_setup(1, 0, 12);
      check_retx_ratio = 1;
      for (int i = 0; i < qps; i++) open_pair(i, qp_number(2048 + i), 12, $urandom, $urandom);
      for (int m = 0; m < messages; m++)
        for (int i = 0; i < qps; i++) recv(1, qp_number(2048 + i), 65536);
      settle();
      for (int m = 0; m < messages; m++)
        for (int i = 0; i < qps; i++) send(0, i, 65536);
      wait_idle("loss");
    endtask

    task test_loss_mixed();
      host_cq_setup(0, 0, 11);
      host_cq_setup(1, 0, 11);
      for (int i = 0; i < 8; i++) open_pair(i * 3, i * 5 + 1, rand_range(10, 12), $urandom, $urandom);
      for (int m = 0; m < 8; m++)
        for (int i = 0; i < 8; i++) begin
          recv(1, i * 5 + 1, 65536);
          recv(0, i * 3, 40000);
        end
      settle();
      for (int m = 0; m < 8; m++)
        for (int i = 0; i < 8; i++) begin
          send(0, i * 3, rand_range(1, 65536));
          send(1, i * 5 + 1, rand_range(1, 40000));
        end
      wait_idle("loss_mixed");
    endtask

    // The peer is never opened, so the sender runs out of retries
    task test_retry_exceeded();
      host_cq_setup(0, 0, 8);
      host_cq_setup(1, 0, 8);
      check_packet_count = 0;
      host_qp_open(0, 30, 31, 12, 6, 6, 24'h000100, 24'h000200, 0, 0);
      model.expect_drain(0, 30, ST_RETRY_EXCEEDED);
      recv(0, 30, 1000);
      send(0, 30, 10000);
      send(0, 30, 100);
      send(0, 30, MAX_MSG_BYTES + 1);
      wait_idle("retry_exceeded");
      wait_qp_state(0, 30, QP_STATE_ERROR);
      expect_qp_state(0, 30, QP_STATE_ERROR, ST_RETRY_EXCEEDED);
      host_qp_reset(0, 30);
      wait_qp_state(0, 30, QP_STATE_RESET);
    endtask

    // One connection with every parameter from plusargs, for narrowing down a failure
    task test_single();
      int qpn_a = 1;
      int qpn_b = 2;
      int mtu_log = 12;
      int psn_ab = 0;
      int psn_ba = 0;
      int cq = 0;
      int length = 65536;
      int count = 1;
      int extra_recv = 0;
      void'($value$plusargs("EXTRA_RECV=%d", extra_recv));
      void'($value$plusargs("QPN_A=%d", qpn_a));
      void'($value$plusargs("QPN_B=%d", qpn_b));
      void'($value$plusargs("MTU_LOG=%d", mtu_log));
      void'($value$plusargs("PSN_AB=%h", psn_ab));
      void'($value$plusargs("PSN_BA=%h", psn_ba));
      void'($value$plusargs("CQ=%d", cq));
      void'($value$plusargs("LENGTH=%d", length));
      void'($value$plusargs("COUNT=%d", count));
      host_cq_setup(0, cq, 8);
      host_cq_setup(1, cq, 8);
      open_pair(qpn_a, qpn_b, mtu_log, psn_ab, psn_ba, cq, cq);
      for (int i = 0; i < extra_recv; i++) begin
        recv(0, qpn_a, length);
        recv(1, qpn_b, length);
      end
      exchange(qpn_a, qpn_b, count, length);

      // Receive entries beyond the messages are flushed by a reset of both QPs
      if (extra_recv > 0) begin
        while (model.pending(0) + model.pending(1) != 2 * extra_recv) @(tick);
        host_qp_reset(0, qpn_a);
        host_qp_reset(1, qpn_b);
      end
      wait_idle("single");
    endtask

    virtual task run_test();
      case (test_name)
        "one_message":         test_one_message();
        "msgs_in_flight":      test_msgs_in_flight();
        "many_qps":            test_many_qps();
        "psn_reopen":          test_psn_reopen();
        "doorbell_after_open": test_doorbell_after_open();
        "zero_length":         test_zero_length();
        "max_length":          test_max_length();
        "over_length":         test_over_length();
        "recv_too_long":       test_recv_too_long();
        "psn_wrap":            test_psn_wrap();
        "backpressure":        test_backpressure();
        "loss":                test_loss();
        "loss_mixed":          test_loss_mixed();
        "retry_exceeded":      test_retry_exceeded();
        "single":              test_single();
        default: tb_error($sformatf("unknown test %s", test_name));
      endcase
    endtask

    // END OF TEST CHECKS
    virtual task check_engine(input int e, input int unsigned counters[NUM_COUNTERS]);
      longint unsigned unique_sent;
      longint unsigned retransmitted;
      longint unsigned bad_frames;
      string line;
      unique_sent = links[e].data_frames - links[e].retransmitted;
      retransmitted = links[e].retransmitted;
      bad_frames = links[1 - e].bad_frames;
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        line = {line, $sformatf(" %s=%0d", counter_name(i), counters[i])};
        if (i % 6 == 5 || i == NUM_COUNTERS - 1) begin
          $display("engine %s counters:%s", e == 0 ? "A" : "B", line);
          line = "";
        end
      end
      if (check_packet_count && unique_sent != model.packets_expected[e])
        tb_error($sformatf("engine %0d sent %0d distinct data packets, the posted messages take %0d", e, unique_sent,
                           model.packets_expected[e]));
      if (!check_packet_count && unique_sent > model.packets_expected[e])
        tb_error($sformatf("engine %0d sent %0d distinct data packets, more than the %0d posted", e, unique_sent,
                           model.packets_expected[e]));
      if (counters[counter_index("TX_DATA_PKTS")] != unique_sent)
        tb_error($sformatf("engine %0d TX_DATA_PKTS is %0d, the link saw %0d new data packets", e,
                           counters[counter_index("TX_DATA_PKTS")], unique_sent));
      if (counters[counter_index("TX_RETX_PKTS")] != retransmitted)
        tb_error($sformatf("engine %0d TX_RETX_PKTS is %0d, the link saw %0d resent data packets", e,
                           counters[counter_index("TX_RETX_PKTS")], retransmitted));
      if (counters[counter_index("RX_MALFORMED")] != 0)
        tb_error($sformatf("engine %0d counted %0d malformed frames, the link sends none", e,
                           counters[counter_index("RX_MALFORMED")]));
      if (counters[counter_index("RX_BAD_FLAG")] > bad_frames ||
          counters[counter_index("RX_BAD_FLAG")] + counters[counter_index("RX_FIFO_FULL")] < bad_frames)
        tb_error($sformatf("engine %0d RX_BAD_FLAG is %0d, the link flagged %0d frames", e,
                           counters[counter_index("RX_BAD_FLAG")], bad_frames));
      if (counters[counter_index("TX_DATA_PKTS")] + counters[counter_index("TX_RETX_PKTS")] +
          counters[counter_index("TX_ACK_PKTS")] != links[e].frames)
        tb_error($sformatf("engine %0d TX_DATA_PKTS + TX_RETX_PKTS + TX_ACK_PKTS is %0d, the link saw %0d frames", e,
                           counters[counter_index("TX_DATA_PKTS")] + counters[counter_index("TX_RETX_PKTS")] +
                           counters[counter_index("TX_ACK_PKTS")], links[e].frames));
      if (!model.left_ready[e] && counters[counter_index("TX_NOT_READY")] != 0)
        tb_error($sformatf("engine %0d TX_NOT_READY is %0d, and no QP of it left ready", e,
                           counters[counter_index("TX_NOT_READY")]));
      if (counters[counter_index("HI_CQ_ERROR")] != hi_cq_error_expected[e])
        tb_error($sformatf("engine %0d HI_CQ_ERROR is %0d, expected %0d", e, counters[counter_index("HI_CQ_ERROR")],
                           hi_cq_error_expected[e]));
      if (counters[counter_index("HI_CQ_OVERRUN")] != 0)
        tb_error($sformatf("engine %0d counted %0d CQ overruns, the host never let a ring fill", e,
                           counters[counter_index("HI_CQ_OVERRUN")]));
      if (counters[counter_index("HI_AXI_ERROR")] != 0)
        tb_error($sformatf("engine %0d counted %0d AXI errors, none injected", e, counters[counter_index("HI_AXI_ERROR")]));
      if (counters[counter_index("HI_CMD_REFUSED")] != cmd_refused_expected[e])
        tb_error($sformatf("engine %0d HI_CMD_REFUSED is %0d, the test had %0d commands refused", e,
                           counters[counter_index("HI_CMD_REFUSED")], cmd_refused_expected[e]));
      if (counters[counter_index("PL_LENGTH_ERROR")] < pl_length_error_min[e])
        tb_error($sformatf("engine %0d PL_LENGTH_ERROR is %0d, expected at least %0d", e,
                           counters[counter_index("PL_LENGTH_ERROR")], pl_length_error_min[e]));
    endtask

    task check_cqs(input int e);
      int cq_list[$];
      bit overrun;
      bit error;
      int unsigned producer;
      int unsigned consumer;
      int unsigned error_index;
      foreach (hosts[e].cqs[cq]) cq_list.push_back(cq);
      foreach (cq_list[i]) begin
        hosts[e].cq_state(cq_list[i], overrun, error, producer, error_index);
        consumer = hosts[e].cq_consumer(cq_list[i]);
        if (overrun || error || error_index != 0 || producer != consumer)
          tb_error($sformatf("engine %0d CQ %0d: overrun %0d, error %0d at index %0d, producer %0d, host consumed %0d",
                             e, cq_list[i], overrun, error, error_index, producer, consumer));
      end
    endtask

    task check_pcap();
      string prefix;
      string script = "dv/check_pcap.py";
      string command;
      int rc;
      if (!$value$plusargs("PCAP=%s", prefix)) return;
      void'($value$plusargs("PCAP_CHECKER=%s", script));
      links[0].close_pcap();
      links[1].close_pcap();
      command = $sformatf("python3 %s %s_a2b.pcap --frames %0d --src-mac %012h --dst-mac %012h --src-ip %08h --dst-ip %08h --udp-port %0d",
                          script, prefix, links[0].frames, MAC_A, GW_MAC_A, IP_A, IP_B, UDP_PORT);
      rc = $system(command);
      if (rc != 0) tb_error($sformatf("pcap check of A->B failed (exit %0d): %s", rc, command));
      command = $sformatf("python3 %s %s_b2a.pcap --frames %0d --src-mac %012h --dst-mac %012h --src-ip %08h --dst-ip %08h --udp-port %0d",
                          script, prefix, links[1].frames, MAC_B, GW_MAC_B, IP_B, IP_A, UDP_PORT);
      rc = $system(command);
      if (rc != 0) tb_error($sformatf("pcap check of B->A failed (exit %0d): %s", rc, command));
    endtask

    task end_checks();
      int unsigned counters_a[NUM_COUNTERS];
      int unsigned counters_b[NUM_COUNTERS];
      longint unsigned seen_before = model.completions_seen[0] + model.completions_seen[1];

      // Extra completions show up in the poller during the quiet time
      repeat (quiet_cycles) @(tick);
      if (model.completions_seen[0] + model.completions_seen[1] != seen_before)
        tb_error("completions arrived after every posted entry had completed");
      hosts[0].poll_enable = 0;
      hosts[1].poll_enable = 0;
      model.final_check();
      check_cqs(0);
      check_cqs(1);
      hosts[0].read_counters(counters_a);
      hosts[1].read_counters(counters_b);
      check_engine(0, counters_a);
      check_engine(1, counters_b);
      $display("%s", links[0].summary());
      $display("%s", links[1].summary());
      $display("%s", get_store(0).summary());
      $display("%s", get_store(1).summary());
      $display("model: %0d + %0d completions checked, %0d receive bytes compared, %0d + %0d frames checked",
               model.completions_seen[0], model.completions_seen[1], model.bytes_checked, model.frames_checked[0],
               model.frames_checked[1]);
      if (check_retx_ratio) begin
        longint unsigned lost = links[0].lost + links[1].lost;
        longint unsigned resent = links[0].retransmitted + links[1].retransmitted;
        real ratio = lost == 0 ? 0.0 : real'(resent) / real'(lost);
        $display("retransmission: %0d data packets lost, %0d retransmitted, ratio %0.3f (limit %0.2f)", lost, resent,
                 ratio, max_retx_ratio);
        if (lost == 0) tb_error("loss test lost no data packet, so the ratio says nothing");
        else if (ratio > max_retx_ratio)
          tb_error($sformatf("retransmitted / lost is %0.3f, above %0.2f", ratio, max_retx_ratio));
      end
      check_pcap();
    endtask

    // Bring-up, the test, then the end checks
    task run();
      fork
        hosts[0].wait_init_done();
        hosts[1].wait_init_done();
      join
      $display("[%0t] init_done after %0d cycles", $time, cycle);
      hosts[0].check_register_errors();
      hosts[1].check_register_errors();
      hosts[0].configure(MAC_A, GW_MAC_A, IP_A, UDP_PORT, timer_div, timeout_base, retry_limit, ack_coalesce,
                         dup_thresh);
      hosts[1].configure(MAC_B, GW_MAC_B, IP_B, UDP_PORT, timer_div, timeout_base, retry_limit, ack_coalesce,
                         dup_thresh);
      fork
        hosts[0].run_poller();
        hosts[1].run_poller();
      join_none
      run_test();
      $display("[%0t] traffic done after %0d cycles", $time, cycle);
      end_checks();
    endtask
  endclass

endpackage
