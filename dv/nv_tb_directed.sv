package nv_tb_directed_pkg;
  import nv_tb_pkg::*;
  import nv_tb_model_pkg::*;
  import nv_tb_host_pkg::*;
  import nv_tb_link_pkg::*;
  import nv_tb_tests_pkg::*;

  // FRAME FIELDS
  // Engines send untagged frames with a 20-byte IPv4 header, so the transport
  // header starts at byte 42.
  localparam int TH = 42;

  function automatic longint unsigned field(const ref byte unsigned bytes[$], input int start, input int count);
    longint unsigned value = 0;
    for (int i = 0; i < count; i++) value = (value << 8) | bytes[start + i];
    return value;
  endfunction

  function automatic int ack_count(const ref byte unsigned bytes[$]);
    return int'(field(bytes, TH + 8, 2));
  endfunction

  function automatic int ack_sack_bits(const ref byte unsigned bytes[$]);
    longint unsigned sack = field(bytes, TH + 16, 8);
    int count = 0;
    for (int i = 0; i < 64; i++) count += sack[i];
    return count;
  endfunction

  function automatic int sender_qpn(const ref byte unsigned bytes[$]);
    return int'(field(bytes, 34, 2)) - 16'hC000;
  endfunction

  // PORT OBSERVER
  // Called by the port monitor with the first beat of every frame received by
  // an engine, and with every read address the engine issues.
  class nv_tb_port_observer;
    virtual function void rx_frame(int engine, const ref byte unsigned head[$], input int beats);
    endfunction

    virtual function void read_address(int engine, int id);
    endfunction
  endclass

  nv_tb_port_observer port_observer;

  // LINK FILTERS
  // Drops first transmissions [first, first + count) of data frames to one QP,
  // and the first `resends` resends of each dropped PSN.
  class nv_tb_drop_filter extends nv_tb_link_filter;
    int src = 0;
    int dest_qpn;
    int first;
    int count;
    int resends;
    int fresh;
    int seen[int];
    bit target[int];
    int dropped_new;
    int dropped_resends;

    function new(int dest_qpn, int first, int count, int resends = 0);
      this.dest_qpn = dest_qpn;
      this.first = first;
      this.count = count;
      this.resends = resends;
    endfunction

    virtual function int judge(int src, const ref byte unsigned bytes[$], input bit is_data, input bit is_ack,
                               input int dest_qpn, input int psn);
      int occurrence;
      if (src != this.src || !is_data || dest_qpn != this.dest_qpn) return LINK_PASS;
      occurrence = seen.exists(psn) ? seen[psn] + 1 : 1;
      seen[psn] = occurrence;
      if (occurrence == 1) begin
        fresh++;
        if (fresh > first && fresh <= first + count) begin
          target[psn] = 1;
          dropped_new++;
          return LINK_DROP;
        end
      end else if (target.exists(psn) && occurrence - 1 <= resends) begin
        dropped_resends++;
        return LINK_DROP;
      end
      return LINK_PASS;
    endfunction
  endclass

  // Drops every ACK to the sender that carries the final confirmed count,
  // until the last PSN has been sent a third time (two resends or probes).
  class nv_tb_last_ack_filter extends nv_tb_link_filter;
    int sender_qpn;
    int receiver_qpn;
    int final_count;
    int last_psn;
    int last_sent;
    int dropped_acks;
    int dropped_after_probe;

    virtual function int judge(int src, const ref byte unsigned bytes[$], input bit is_data, input bit is_ack,
                               input int dest_qpn, input int psn);
      if (src == 0 && is_data && dest_qpn == receiver_qpn && psn == last_psn) last_sent++;
      if (src == 1 && is_ack && dest_qpn == sender_qpn && ack_count(bytes) == final_count && last_sent < 3) begin
        dropped_acks++;
        if (last_sent == 2) dropped_after_probe++;
        return LINK_DROP;
      end
      return LINK_PASS;
    endfunction
  endclass

  // Holds ACKs to one QP whose SACK map makes a hole eligible for a resend,
  // and lets them out right behind the next full-size data frame of the same
  // direction. Only the first such group is held.
  class nv_tb_behind_data_filter extends nv_tb_drop_filter;
    int ack_qpn;
    int dup_thresh;
    int full_frame_bytes;
    int holding;
    bit released;
    longint unsigned released_cycle;

    function new(int dest_qpn, int first, int ack_qpn, int dup_thresh, int full_frame_bytes);
      super.new(dest_qpn, first, 1);
      this.ack_qpn = ack_qpn;
      this.dup_thresh = dup_thresh;
      this.full_frame_bytes = full_frame_bytes;
    endfunction

    virtual function int judge(int src, const ref byte unsigned bytes[$], input bit is_data, input bit is_ack,
                               input int dest_qpn, input int psn);
      if (src == 1 && !released) begin
        if (is_ack && dest_qpn == ack_qpn && ack_sack_bits(bytes) >= dup_thresh) begin
          holding++;
          return LINK_HOLD;
        end
        if (is_data && holding > 0 && bytes.size() == full_frame_bytes) begin
          released = 1;
          released_cycle = cycle;
          return LINK_RELEASE;
        end
      end
      return super.judge(src, bytes, is_data, is_ack, dest_qpn, psn);
    endfunction
  endclass

  // Drops every frame to the listed QPs in both directions while down is set,
  // and counts the resends of the other QPs
  class nv_tb_peer_down_filter extends nv_tb_link_filter;
    bit dead[2][int];
    bit down = 1;
    int dropped;
    int dropped_data;
    int healthy_resent;
    bit seen[2][int][int];

    virtual function int judge(int src, const ref byte unsigned bytes[$], input bit is_data, input bit is_ack,
                               input int dest_qpn, input int psn);
      if (down && dead[src].exists(dest_qpn)) begin
        dropped++;
        if (is_data) dropped_data++;
        return LINK_DROP;
      end
      if (is_data && !dead[src].exists(dest_qpn)) begin
        if (seen[src].exists(dest_qpn) && seen[src][dest_qpn].exists(psn)) healthy_resent++;
        else seen[src][dest_qpn][psn] = 1;
      end
      return LINK_PASS;
    endfunction
  endclass

  // RESEND RESPONSE TIME
  // Counts cycles from the last beat of the first ACK at the engine that makes
  // a hole eligible (at least DUP_THRESH SACK bits) to the next resend read
  // address. Only the first such pair is measured.
  class nv_tb_retx_timer extends nv_tb_port_observer;
    int engine = 0;
    int dup_thresh = 3;
    bit armed;
    bit measured;
    longint unsigned start_cycle;
    longint unsigned figure;
    int start_count;

    virtual function void rx_frame(int engine, const ref byte unsigned head[$], input int beats);
      if (engine != this.engine || measured || armed || head.size() < TH + 24 || head[TH] != OP_ACK) return;
      if (ack_sack_bits(head) < dup_thresh) return;
      armed = 1;
      start_cycle = cycle;
      start_count++;
    endfunction

    virtual function void read_address(int engine, int id);
      if (engine != this.engine || !armed || measured || (id != 'h20 && id != 'h21)) return;
      figure = cycle - start_cycle;
      measured = 1;
      armed = 0;
    endfunction
  endclass

  // ORIGINAL AND RESEND ORDER
  // Records when each data PSN of one QP first reaches the receiver, and
  // counts resends that leave the sender after their original has arrived.
  class nv_tb_arrival_log extends nv_tb_port_observer;
    int receiver_qpn;
    longint unsigned arrived[int];

    virtual function void rx_frame(int engine, const ref byte unsigned head[$], input int beats);
      int psn;
      if (engine != 1 || head.size() < TH + 16 || head[TH] < OP_FIRST || head[TH] > OP_ONLY) return;
      if (int'(field(head, TH + 1, 3)) != receiver_qpn) return;
      psn = int'(field(head, TH + 5, 3));
      if (!arrived.exists(psn)) arrived[psn] = cycle;
    endfunction
  endclass

  class nv_tb_late_original_filter extends nv_tb_link_filter;
    int receiver_qpn;
    int delayed_messages;
    int base_delay;
    int step_delay;
    nv_tb_arrival_log log;
    int seen[int];
    bit delayed[int];
    int delayed_count;
    int resends_of_delayed;
    int late_resends;

    virtual function int judge(int src, const ref byte unsigned bytes[$], input bit is_data, input bit is_ack,
                               input int dest_qpn, input int psn);
      int msn;
      if (src != 0 || !is_data || dest_qpn != receiver_qpn) return LINK_PASS;
      seen[psn] = seen.exists(psn) ? seen[psn] + 1 : 1;
      if (seen[psn] > 1) begin
        if (delayed.exists(psn)) begin
          resends_of_delayed++;
          if (log.arrived.exists(psn)) late_resends++;
        end
        return LINK_PASS;
      end
      msn = int'(field(bytes, TH + 8, 2));
      if (bytes[TH] != OP_LAST || msn >= delayed_messages) return LINK_PASS;
      delayed[psn] = 1;
      delayed_count++;
      return base_delay + step_delay * msn;
    endfunction
  endclass

  // Holds back the first transmission of the data PSNs [first, first + count)
  // to one QP by `delay` cycles
  class nv_tb_hold_filter extends nv_tb_link_filter;
    int receiver_qpn;
    int first;
    int count;
    int delay;
    int seen[int];
    int held;

    virtual function int judge(int src, const ref byte unsigned bytes[$], input bit is_data, input bit is_ack,
                               input int dest_qpn, input int psn);
      if (src != 0 || !is_data || dest_qpn != receiver_qpn) return LINK_PASS;
      seen[psn] = seen.exists(psn) ? seen[psn] + 1 : 1;
      if (seen[psn] == 1 && ((psn - first) & 'hFFFFFF) < count) begin
        held++;
        return delay;
      end
      return LINK_PASS;
    endfunction
  endclass

  // DIRECTED TESTS
  class nv_tb_directed extends nv_tb_tests;
    bit axi_error_expected[2];

    function new();
      super.new();
      case (test_name)
        "lost_last_ack", "lost_retx": begin
          timer_defaults(16, 64);
        end
        "rx_write_error": begin
          timer_defaults(8, 32, 3);
        end
        "loss_burst": begin
          timer_defaults(32, 64);
        end
        "peer_down": begin
          timer_defaults(16, 64, 4);
        end
        default: ;
      endcase
    endfunction

    function int setting(string name, int value, int fallback);
      return $test$plusargs({name, "="}) ? value : fallback;
    endfunction

    // A test's timer, timeout and retry settings where no plusarg gives them
    function void timer_defaults(int div, int base, int limit = -1);
      timer_div = setting("TIMER_DIV", timer_div, div);
      timeout_base = setting("TIMEOUT_BASE", timeout_base, base);
      if (limit >= 0) retry_limit = setting("RETRY_LIMIT", retry_limit, limit);
    endfunction

    task counter(input int e, input string name, output int unsigned value);
      int unsigned values[NUM_COUNTERS];
      hosts[e].read_counters(values);
      value = values[counter_index(name)];
    endtask

    task recv_at(input int e, input int qpn, input longint unsigned length, output longint unsigned addr);
      longint unsigned wr_id = {8'(e), 24'(qpn), 32'(wr_id_serial++)} | 64'h8000_0000_0000_0000;
      addr = get_store(e).alloc(length, 128, $urandom % 128);
      hosts[e].post_recv(qpn, wr_id, addr, length);
    endtask

    function void set_filter(nv_tb_link_filter filter);
      links[0].filter = filter;
      links[1].filter = filter;
    endfunction

    // Sends of a full window on one QP, A to B
    task full_window(input int qpn_a, input int qpn_b, input int messages);
      for (int m = 0; m < messages; m++) recv(1, qpn_b, 65536);
      settle();
      for (int m = 0; m < messages; m++) send(0, qpn_a, 65536);
    endtask

    // SELECTIVE RETRANSMISSION
    task test_lost_last_ack();
      nv_tb_last_ack_filter filter = new;
      int unsigned timeouts;
      host_cq_setup(0, 0, 8);
      host_cq_setup(1, 0, 8);
      open_pair(5, 9, 12, 24'h000400, 24'h000000);
      filter.sender_qpn = 5;
      filter.receiver_qpn = 9;
      filter.final_count = 1;
      filter.last_psn = 24'h000400 + 15;
      set_filter(filter);
      recv(1, 9, 65536);
      settle();
      send(0, 5, 65536);
      wait_idle("lost_last_ack");
      counter(0, "PP_TIMEOUTS", timeouts);
      $display("figure: lost_last_ack dropped %0d ACKs with the final count (%0d after the first resend or probe), last PSN sent %0d times, sender timeouts %0d",
               filter.dropped_acks, filter.dropped_after_probe, filter.last_sent, timeouts);
      if (filter.dropped_after_probe == 0 || filter.last_sent < 3)
        tb_error($sformatf("lost_last_ack: the answer to the first probe was never dropped (last PSN sent %0d times)",
                           filter.last_sent));
      if (timeouts < 2) tb_error($sformatf("lost_last_ack: sender took %0d timeouts, at least 2 needed", timeouts));
    endtask

    task test_single_loss_full_window();
      nv_tb_drop_filter filter = new(9, 10, 1);
      int unsigned timeouts;
      int unsigned resent;
      host_cq_setup(0, 0, 8);
      host_cq_setup(1, 0, 8);
      open_pair(5, 9, 12, 24'h7FFF00, 24'h000000);
      set_filter(filter);
      full_window(5, 9, 16);
      wait_idle("single_loss_full_window");
      counter(0, "PP_TIMEOUTS", timeouts);
      counter(0, "TX_RETX_PKTS", resent);
      $display("figure: single_loss_full_window dropped %0d of 256 packets, PP_TIMEOUTS %0d, TX_RETX_PKTS %0d",
               filter.dropped_new, timeouts, resent);
      if (filter.dropped_new != 1) tb_error("single_loss_full_window: the link dropped no data packet");
      if (timeouts != 0) tb_error($sformatf("single_loss_full_window: PP_TIMEOUTS is %0d, expected 0", timeouts));
      if (resent != 1) tb_error($sformatf("single_loss_full_window: TX_RETX_PKTS is %0d, expected 1", resent));
    endtask

    task test_retx_response(input string variant);
      nv_tb_retx_timer timer = new;
      nv_tb_drop_filter filter;
      nv_tb_behind_data_filter behind;
      timer.dup_thresh = dup_thresh;
      port_observer = timer;
      host_cq_setup(0, 0, 11);
      host_cq_setup(1, 0, 11);
      open_pair(1, 2, 12, 24'h000100, 24'h000200);
      if (variant == "behind_data") begin
        behind = new(2, 30, 1, dup_thresh, TH + 16 + 4096);
        filter = behind;
      end else filter = new(2, 30, 1);
      set_filter(filter);
      if (variant == "backlog")
        for (int i = 0; i < 7; i++) open_pair(10 + i, 20 + i, 12, $urandom, $urandom);
      for (int m = 0; m < 16; m++) begin
        recv(1, 2, 65536);
        if (variant == "behind_data") recv(0, 1, 65536);
        if (variant == "backlog") for (int i = 0; i < 7; i++) recv(1, 20 + i, 65536);
      end
      settle();
      for (int m = 0; m < 16; m++) begin
        send(0, 1, 65536);
        if (variant == "behind_data") send(1, 2, 65536);
        if (variant == "backlog") for (int i = 0; i < 7; i++) send(0, 10 + i, 65536);
      end
      wait_idle({"retx_response ", variant});
      port_observer = null;
      if (filter.dropped_new != 1) tb_error("retx_response: the link dropped no data packet");
      if (behind != null && !behind.released)
        tb_error($sformatf("retx_response: %0d SACK ACKs held, never released behind a data frame", behind.holding));
      if (!timer.measured) tb_error("retx_response: no eligible SACK ACK followed by a resend read was seen on engine A");
      else begin
        $display("figure: retx_response%s %0d cycles from the SACK ACK's last beat to the resend read address (limit 40)",
                 variant == "" ? "" : {"_", variant}, timer.figure);
        if (timer.figure > 40)
          tb_error($sformatf("retx_response: resend read %0d cycles after the SACK ACK, limit 40", timer.figure));
      end
    endtask

    task test_lost_retx();
      nv_tb_drop_filter filter = new(9, 20, 1, 1);
      int unsigned timeouts;
      host_cq_setup(0, 0, 8);
      host_cq_setup(1, 0, 8);
      open_pair(5, 9, 12, 24'h000000, 24'h000000);
      set_filter(filter);
      check_retx_ratio = 1;
      full_window(5, 9, 4);
      wait_idle("lost_retx");
      counter(0, "PP_TIMEOUTS", timeouts);
      $display("figure: lost_retx %0d data packets lost (%0d first sends, %0d resends), %0d resent, %0d sender timeouts",
               links[0].lost, filter.dropped_new, filter.dropped_resends, links[0].retransmitted, timeouts);
      if (filter.dropped_new != 1 || filter.dropped_resends != 1)
        tb_error("lost_retx: the packet or its first resend was never sent, so nothing was dropped");
    endtask

    // QP LIFECYCLE
    task test_reset_under_traffic();
      logic [23:0] psn_ab = 24'h00FF00;
      logic [23:0] psn_ba = 24'hFFFFF0;
      longint unsigned start;
      host_cq_setup(0, 0, 8);
      host_cq_setup(1, 0, 8);
      check_packet_count = 0;
      open_pair(7, 8, 12, psn_ab, psn_ba);
      exchange(7, 8, 8, 65536);
      start = links[0].data_frames;
      while (links[0].data_frames < start + 40) @(tick);
      $display("[%0t] reset_under_traffic: resetting A's QP after %0d data packets A to B, %0d B to A", $time,
               links[0].data_frames, links[1].data_frames);
      host_qp_reset(0, 7);
      repeat (200) @(tick);
      host_qp_reset(1, 8);
      wait_idle("reset_under_traffic");
      wait_qp_state(0, 7, QP_STATE_RESET);
      wait_qp_state(1, 8, QP_STATE_RESET);
      begin
        nv_tb_qp qa = model.find(0, 7);
        nv_tb_qp qb = model.find(1, 8);
        $display("figure: reset_under_traffic A: %0d OK, %0d FLUSHED; B: %0d OK, %0d FLUSHED",
                 qa.status_count[ST_OK], qa.status_count[ST_FLUSHED], qb.status_count[ST_OK],
                 qb.status_count[ST_FLUSHED]);
        if (qa.status_count[ST_FLUSHED] + qb.status_count[ST_FLUSHED] == 0)
          tb_error("reset_under_traffic: nothing was in flight at the reset, no entry was flushed");
      end

      // Late writes to flushed buffers show up in the region check
      repeat (3000) @(tick);
      open_pair(7, 8, 12, psn_ab, psn_ba);
      exchange(7, 8, 1, 30000);
      wait_idle("reopened");
    endtask

    task test_rx_write_error();
      longint unsigned addr;
      host_cq_setup(0, 0, 8);
      host_cq_setup(1, 0, 8);
      check_packet_count = 0;
      axi_error_expected[1] = 1;
      open_pair(11, 12, 12, 24'h000000, 24'h000000);
      recv(1, 12, 16384);
      recv_at(1, 12, 16384, addr);
      recv(1, 12, 16384);
      get_store(1).set_error_range((addr & ~64'h7F) + 4096, (addr & ~64'h7F) + 4096 + 128);
      model.expect_drain(1, 12, ST_DMA_ERROR);
      model.expect_drain(0, 11, ST_RETRY_EXCEEDED);
      settle();
      for (int m = 0; m < 3; m++) send(0, 11, 16384);
      wait_idle("rx_write_error");
      wait_qp_state(1, 12, QP_STATE_ERROR);
      wait_qp_state(0, 11, QP_STATE_ERROR);
      expect_qp_state(1, 12, QP_STATE_ERROR, ST_DMA_ERROR);
      begin
        nv_tb_qp qa = model.find(0, 11);
        nv_tb_qp qb = model.find(1, 12);
        int state;
        int status;
        host_qp_state(0, 11, state, status);
        $display("figure: rx_write_error sender %0d OK, %0d RETRY_EXCEEDED, %0d FLUSHED (QP state %0d status %0d); receiver %0d OK, %0d DMA_ERROR, %0d FLUSHED",
                 qa.status_count[ST_OK], qa.status_count[ST_RETRY_EXCEEDED], qa.status_count[ST_FLUSHED], state,
                 status, qb.status_count[ST_OK], qb.status_count[ST_DMA_ERROR], qb.status_count[ST_FLUSHED]);
        if (qb.status_count[ST_OK] > 1)
          tb_error($sformatf("rx_write_error: receiver completed %0d messages OK, only message 0 may be",
                             qb.status_count[ST_OK]));
        if (qa.status_count[ST_OK] > 1)
          tb_error($sformatf("rx_write_error: sender completed %0d messages OK, message 1 hit a write error",
                             qa.status_count[ST_OK]));
      end
    endtask

    // LOSS RECOVERY
    task test_loss_burst();
      nv_tb_drop_filter filter = new(9, 20, 100);
      int unsigned timeouts;
      host_cq_setup(0, 0, 8);
      host_cq_setup(1, 0, 8);
      open_pair(5, 9, 12, 24'hFFFF80, 24'h000000);
      set_filter(filter);
      full_window(5, 9, 16);
      wait_idle("loss_burst");
      counter(0, "PP_TIMEOUTS", timeouts);
      $display("figure: loss_burst %0d consecutive data packets dropped, %0d resent, %0d sender timeouts (limit 2)",
               filter.dropped_new, links[0].retransmitted, timeouts);
      if (filter.dropped_new != 100) tb_error($sformatf("loss_burst: dropped %0d packets, not 100", filter.dropped_new));
      if (timeouts > 2) tb_error($sformatf("loss_burst: %0d timeouts for a burst of 100", timeouts));
      if (links[0].retransmitted > 150)
        tb_error($sformatf("loss_burst: %0d resent for 100 lost, above 1.5 a loss", links[0].retransmitted));
    endtask

    task test_peer_down();
      nv_tb_peer_down_filter filter = new;
      longint unsigned start;
      longint unsigned healthy_cycles;
      longint unsigned bound;
      int healthy_pending;
      longint healthy_lost;
      host_cq_setup(0, 0, 10);
      host_cq_setup(1, 0, 10);
      check_packet_count = 0;
      for (int i = 0; i < 8; i++) begin
        open_pair(100 + i, 200 + i, 12, $urandom, $urandom);
        open_pair(qp_number(300 + i), qp_number(400 + i), 12, $urandom, $urandom);
        filter.dead[0][qp_number(400 + i)] = 1;
        filter.dead[1][qp_number(300 + i)] = 1;
        model.expect_drain(0, qp_number(300 + i), ST_RETRY_EXCEEDED);
        model.expect_drain(1, qp_number(400 + i), ST_RETRY_EXCEEDED);
      end
      set_filter(filter);
      for (int m = 0; m < 8; m++)
        for (int i = 0; i < 8; i++) begin
          recv(1, 200 + i, 65536);
          recv(0, 100 + i, 65536);
          if (m < 2) begin
            recv(1, qp_number(400 + i), 16384);
            recv(0, qp_number(300 + i), 16384);
          end
        end
      settle();
      start = cycle;
      for (int m = 0; m < 8; m++)
        for (int i = 0; i < 8; i++) begin
          send(0, 100 + i, 65536);
          send(1, 200 + i, 65536);
          if (m < 2) begin
            send(0, qp_number(300 + i), 16384);
            send(1, qp_number(400 + i), 16384);
          end
        end

      // Healthy QPs against a bound of twice line rate plus 10,000 cycles
      do begin
        @(tick);
        healthy_pending = 0;
        for (int i = 0; i < 8; i++) healthy_pending += model.pending_qp(0, 100 + i) + model.pending_qp(1, 200 + i);
      end while (healthy_pending != 0);
      healthy_cycles = cycle - start;
      bound = 2 * (8 * 8 * 65536 / LINE_BYTES) + 10000;
      wait_idle("peer_down");
      for (int i = 0; i < 8; i++) begin
        wait_qp_state(0, qp_number(300 + i), QP_STATE_ERROR);
        wait_qp_state(1, qp_number(400 + i), QP_STATE_ERROR);
        expect_qp_state(0, qp_number(300 + i), QP_STATE_ERROR, ST_RETRY_EXCEEDED);
        expect_qp_state(1, qp_number(400 + i), QP_STATE_ERROR, ST_RETRY_EXCEEDED);
      end
      filter.down = 0;
      healthy_lost = links[0].lost + links[1].lost - filter.dropped_data;
      $display("figure: peer_down healthy QPs done in %0d cycles (bound %0d), every entry completed after %0d cycles, %0d frames dropped",
               healthy_cycles, bound, cycle - start, filter.dropped);
      $display("figure: peer_down healthy QPs lost %0d data packets and resent %0d (limit 1.5 a loss)",
               healthy_lost, filter.healthy_resent);
      if (healthy_cycles > bound)
        tb_error($sformatf("peer_down: healthy QPs took %0d cycles, bound %0d", healthy_cycles, bound));
      if (real'(filter.healthy_resent) > 1.5 * real'(healthy_lost))
        tb_error($sformatf("peer_down: healthy QPs resent %0d packets for %0d lost", filter.healthy_resent,
                           healthy_lost));
    endtask

    task test_queued_retx_refill();
      nv_tb_late_original_filter filter = new;
      nv_tb_arrival_log log = new;
      int unsigned dropped_at_issue;
      int unsigned requests;
      host_cq_setup(0, 0, 10);
      host_cq_setup(1, 0, 10);
      host_qp_open(1, 4, 3, 10, 6, 7, 24'h000000, 24'h000050, 0, 0);
      host_qp_open(0, 3, 4, 10, 4, 6, 24'h000050, 24'h000000, 0, 0);
      log.receiver_qpn = 4;
      filter.receiver_qpn = 4;
      filter.delayed_messages = 32;
      filter.base_delay = 40;
      filter.step_delay = 8;
      filter.log = log;
      port_observer = log;
      set_filter(filter);
      for (int m = 0; m < 96; m++) recv(1, 4, 4096);
      settle();
      for (int m = 0; m < 96; m++) send(0, 3, 4096);
      wait_idle("queued_retx_refill");
      port_observer = null;
      counter(0, "TX_RETX_DROPPED", dropped_at_issue);
      counter(0, "PP_RETX_REQ", requests);
      $display("figure: queued_retx_refill %0d originals delayed, %0d resend requests, %0d resends of them sent (%0d after the original arrived), %0d dropped at issue",
               filter.delayed_count, requests, filter.resends_of_delayed, filter.late_resends, dropped_at_issue);
      if (filter.late_resends + dropped_at_issue == 0)
        tb_error("queued_retx_refill: no resend was still queued when its original arrived");
    endtask

    // RESEND DROPPED AT ISSUE
    // Sixteen originals near the start of a long message are held back, so
    // the SACKs of the packets behind them draw resends, which leave one a
    // turn beside the message's new-data turns. The hold is swept until the
    // cumulative ACK of the late originals passes a resend while the resend
    // is still in the generator's table pipeline.
    task test_retx_dropped_at_issue();
      nv_tb_hold_filter filter = new;
      nv_tb_qp qp;
      int qpn_a = 6;
      int qpn_b = 7;
      int length = 128 * 1024;
      int unsigned dropped;
      int unsigned start_dropped;
      int unsigned requests;
      int rounds = 0;
      host_cq_setup(0, 0, 10);
      host_cq_setup(1, 0, 10);
      open_pair(qpn_a, qpn_b, 10, 24'h030000, 24'h040000);
      qp = model.find(0, qpn_a);
      filter.receiver_qpn = qpn_b;
      filter.count = 16;
      set_filter(filter);
      counter(0, "TX_RETX_DROPPED", start_dropped);
      dropped = start_dropped;
      // The drop needs the confirming ACK to meet a resend in the table's last stages, a window
      // of a few cycles, so the hold is swept one cycle at a time.
      for (int delay = 60; delay <= 600 && dropped == start_dropped; delay++) begin
        recv(1, qpn_b, length);
        repeat (200) @(tick);
        filter.first = psn_add(qp.next_psn, 4);
        filter.delay = delay;
        send(0, qpn_a, length);
        wait_qp_idle(0, qpn_a);
        wait_qp_idle(1, qpn_b);
        rounds++;
        counter(0, "TX_RETX_DROPPED", dropped);
      end
      counter(0, "PP_RETX_REQ", requests);
      $display("figure: retx_dropped_at_issue %0d rounds, %0d originals held, %0d resend requests, TX_RETX_DROPPED %0d",
               rounds, filter.held, requests, dropped - start_dropped);
      if (dropped == start_dropped) tb_error("retx_dropped_at_issue: no resend was dropped at issue");
      wait_idle("retx_dropped_at_issue");
    endtask

    virtual task run_test();
      case (test_name)
        "lost_last_ack":             test_lost_last_ack();
        "retx_dropped_at_issue":     test_retx_dropped_at_issue();
        "single_loss_full_window":   test_single_loss_full_window();
        "retx_response":             test_retx_response("");
        "retx_response_backlog":     test_retx_response("backlog");
        "retx_response_behind_data": test_retx_response("behind_data");
        "lost_retx":                 test_lost_retx();
        "reset_under_traffic":       test_reset_under_traffic();
        "rx_write_error":            test_rx_write_error();
        "loss_burst":                test_loss_burst();
        "peer_down":                 test_peer_down();
        "queued_retx_refill":        test_queued_retx_refill();
        default:                     super.run_test();
      endcase
    endtask

    // An injected write error is expected in HI_AXI_ERROR
    virtual task check_engine(input int e, input int unsigned counters[NUM_COUNTERS]);
      int unsigned adjusted[NUM_COUNTERS] = counters;
      if (axi_error_expected[e]) begin
        $display("engine %s HI_AXI_ERROR=%0d (write error injected)", e == 0 ? "A" : "B",
                 counters[counter_index("HI_AXI_ERROR")]);
        if (counters[counter_index("HI_AXI_ERROR")] == 0)
          tb_error($sformatf("engine %0d counted no AXI error, one was injected", e));
        adjusted[counter_index("HI_AXI_ERROR")] = 0;
      end
      super.check_engine(e, adjusted);
    endtask
  endclass

endpackage

// Taps one engine's RX stream and read address channel for the directed tests
module nv_tb_port_monitor
  import nv_tb_pkg::*;
  import nv_tb_directed_pkg::*;
#(
  parameter int ENGINE = 0
) (
  input logic          clk,
  input logic          rst_n,
  input logic          rx_tvalid,
  input logic          rx_tready,
  input logic [1023:0] rx_tdata,
  input logic [127:0]  rx_tkeep,
  input logic          rx_tlast,
  input logic          arvalid,
  input logic          arready,
  input logic [5:0]    arid
);

  byte unsigned head[$];
  int beats;

  always @(posedge clk) begin
    if (!rst_n) begin
      beats = 0;
    end else if (port_observer != null) begin
      if (rx_tvalid && rx_tready) begin
        if (beats == 0) begin
          head.delete();
          for (int i = 0; i < 128; i++)
            if (rx_tkeep[i]) head.push_back(rx_tdata[8*i +: 8]);
        end
        beats++;
        if (rx_tlast) begin
          port_observer.rx_frame(ENGINE, head, beats);
          beats = 0;
        end
      end
      if (arvalid && arready) port_observer.read_address(ENGINE, int'(arid));
    end else begin
      beats = 0;
    end
  end

endmodule
