// Top-level tests of rates and recovery at scale
package nv_tb_scale_pkg;
  import nv_tb_pkg::*;
  import nv_tb_model_pkg::*;
  import nv_tb_host_pkg::*;
  import nv_tb_link_pkg::*;
  import nv_tb_tests_pkg::*;
  import nv_tb_directed_pkg::*;
  import nv_tb_recovery_pkg::*;

  localparam int CYCLES_PER_US = 320;
  localparam real LINE_RATE_BITS = 625.0;    // 200 Gb/s at 320 MHz
  localparam int DATA_HEADER_BYTES = TH + 16;

  function automatic int beats_of(int bytes);
    return (bytes + LINE_BYTES - 1) / LINE_BYTES;
  endfunction

  // PROGRESS MARKS
  // Cumulative bytes against the expected total. The rate is taken between
  // the 10% and 90% marks, which leaves out warm-up and tail.
  class nv_tb_progress;
    longint unsigned total;
    longint unsigned bytes;
    longint unsigned start_cycle;
    longint unsigned end_cycle;
    longint unsigned start_bytes;
    longint unsigned end_bytes;
    bit started;
    bit ended;

    function new(longint unsigned total);
      this.total = total;
    endfunction

    // Returns 1 when this call passed a mark
    function bit add(longint unsigned count);
      bytes += count;
      if (!started && bytes * 10 >= total) begin
        started = 1;
        start_cycle = cycle;
        start_bytes = bytes;
        return 1;
      end
      if (started && !ended && bytes * 10 >= total * 9) begin
        ended = 1;
        end_cycle = cycle;
        end_bytes = bytes;
        return 1;
      end
      return 0;
    endfunction

    function longint unsigned window();
      return ended ? end_cycle - start_cycle : 0;
    endfunction

    function real bits_per_cycle();
      if (!ended || end_cycle <= start_cycle) return 0.0;
      return real'(end_bytes - start_bytes) * 8.0 / real'(end_cycle - start_cycle);
    endfunction
  endclass

  // LINK FILTERS
  // Counts TX payload of A's data frames to the watched QPs (every QP when
  // none is listed), and the frames of both directions at the two marks.
  class nv_tb_rate_filter extends nv_tb_link_filter;
    bit watched[int];
    nv_tb_progress progress;
    longint unsigned data_frames[2];
    longint unsigned ack_frames[2];
    longint unsigned data_frames_at[2][2];    // [mark][src]
    longint unsigned ack_frames_at[2][2];

    virtual function int judge(int src, const ref byte unsigned bytes[$], input bit is_data, input bit is_ack,
                               input int dest_qpn, input int psn);
      if (is_data) data_frames[src]++;
      if (is_ack) ack_frames[src]++;
      if (src == 0 && is_data && (watched.size() == 0 || watched.exists(dest_qpn)) && progress != null)
        if (progress.add(bytes.size() - DATA_HEADER_BYTES)) begin
          int mark = progress.ended ? 1 : 0;
          data_frames_at[mark] = data_frames;
          ack_frames_at[mark] = ack_frames;
        end
      return LINK_PASS;
    endfunction
  endclass

  // Drops first transmissions [first, first + count) of A's data frames to
  // each listed QP, and records when resends of any A data frame leave.
  class nv_tb_hole_filter extends nv_tb_link_filter;
    int first;
    int count;
    bit target_qp[int];
    int fresh[int];
    bit seen[int][int];
    int dropped;
    longint unsigned resends;
    longint unsigned first_resend;
    longint unsigned last_resend;
    longint unsigned resent_payload;

    virtual function int judge(int src, const ref byte unsigned bytes[$], input bit is_data, input bit is_ack,
                               input int dest_qpn, input int psn);
      if (src != 0 || !is_data) return LINK_PASS;
      if (seen.exists(dest_qpn) && seen[dest_qpn].exists(psn)) begin
        if (resends == 0) first_resend = cycle;
        last_resend = cycle;
        resends++;
        resent_payload += bytes.size() - DATA_HEADER_BYTES;
        return LINK_PASS;
      end
      seen[dest_qpn][psn] = 1;
      if (!target_qp.exists(dest_qpn)) return LINK_PASS;
      fresh[dest_qpn] = fresh.exists(dest_qpn) ? fresh[dest_qpn] + 1 : 1;
      if (fresh[dest_qpn] > first && fresh[dest_qpn] <= first + count) begin
        dropped++;
        return LINK_DROP;
      end
      return LINK_PASS;
    endfunction
  endclass

  class nv_tb_scale extends nv_tb_recovery;
    int host_latency = CYCLES_PER_US;
    bit watch_stop;

    function new();
      super.new();
      case (test_name)
        "retx_latency_5us": host_latency = 5 * CYCLES_PER_US;
        "error_burst", "cq_write_error": begin
          timer_defaults(16, 64, 3);
        end
        default: ;
      endcase
      void'($value$plusargs("HOST_LATENCY=%d", host_latency));
    endfunction

    // Fixed host memory latency on both engines, unless the plusargs set one
    function void set_host_latency(int cycles);
      for (int e = 0; e < 2; e++) begin
        nv_tb_store store = get_store(e);
        if (!$test$plusargs("AXI_RD_LAT=")) begin
          store.rd_lat_min = cycles;
          store.rd_lat_max = cycles;
        end
        if (!$test$plusargs("AXI_WR_LAT=")) begin
          store.wr_lat_min = cycles;
          store.wr_lat_max = cycles;
        end
      end
    endfunction

    // batchED POSTS
    // Entries first, then one doorbell, so that posting keeps up with short
    // messages on many QPs.
    task post_sends(input int e, input int qpn, input int count, input int min_length, input int max_length);
      nv_tb_host host = hosts[e];
      host.lock();
      for (int i = 0; i < count; i++) begin
        longint unsigned length = rand_range(min_length, max_length);
        longint unsigned wr_id = {8'(e), 24'(qpn), 32'(wr_id_serial++)};
        longint unsigned addr = get_store(e).alloc(length, 128, $urandom % 128);
        while (host.rings[qpn].sq_outstanding >= (1 << host.rings[qpn].sq_log)) @(tick);
        host.write_send_entry(qpn, wr_id, addr, length);
      end
      host.reg_write(REG_SQ_DOORBELL, {4'd0, 12'(qpn), 16'(host.rings[qpn].sq_producer)});
      host.unlock();
    endtask

    task post_recvs(input int e, input int qpn, input int count, input longint unsigned length);
      nv_tb_host host = hosts[e];
      host.lock();
      for (int i = 0; i < count; i++) begin
        longint unsigned wr_id = {8'(e), 24'(qpn), 32'(wr_id_serial++)} | 64'h8000_0000_0000_0000;
        longint unsigned addr = get_store(e).alloc(length, 128, $urandom % 128);
        longint unsigned slot;
        while (host.rings[qpn].rq_outstanding >= (1 << host.rings[qpn].rq_log)) @(tick);
        slot = host.rings[qpn].rq_producer & ((1 << host.rings[qpn].rq_log) - 1);
        host.write_entry(host.rings[qpn].rq_base + slot * WQE_BYTES, wr_id, addr, length);
        void'(model.post_recv(e, qpn, wr_id, addr, length));
        host.rings[qpn].rq_producer = (host.rings[qpn].rq_producer + 1) & 16'hFFFF;
        host.rings[qpn].rq_outstanding++;
      end
      host.reg_write(REG_RQ_DOORBELL, {4'd0, 12'(qpn), 16'(host.rings[qpn].rq_producer)});
      host.unlock();
    endtask

    // Payload bytes that reach B's memory, sampled every cycle
    task watch_placement(nv_tb_progress progress);
      longint unsigned last = get_store(1).placed_bytes;
      while (!watch_stop && !progress.ended) begin
        @(tick);
        void'(progress.add(get_store(1).placed_bytes - last));
        last = get_store(1).placed_bytes;
      end
    endtask

    // LINE RATE
    // A sends 64 KB messages to B, and the payload rate is taken on A's TX
    // stream and on B's memory writes.
    task test_line_rate(input int qps, input int mtu_log);
      nv_tb_rate_filter filter = new;
      nv_tb_progress placed;
      int messages = qps == 1 ? 16 : 2;
      longint unsigned total = longint'(qps) * messages * 65536;
      string name = $sformatf("line_rate %0d QP%s at %0d B MTU", qps, qps == 1 ? "" : "s", 1 << mtu_log);
      set_host_latency(host_latency);
      filter.progress = new(total);
      placed = new(total);
      set_filter(filter);
      host_cq_setup(0, 0, 10);
      host_cq_setup(1, 0, 10);
      for (int i = 0; i < qps; i++) open_pair(10 + i, 100 + i, mtu_log, $urandom, $urandom, 0, 0, 5);
      for (int m = 0; m < messages; m++)
        for (int i = 0; i < qps; i++) recv(1, 100 + i, 65536);
      settle();
      fork
        watch_placement(placed);
      join_none
      for (int m = 0; m < messages; m++)
        for (int i = 0; i < qps; i++) send(0, 10 + i, 65536);
      wait_idle(name);
      watch_stop = 1;
      $display("figure: %s, host latency %0d cycles: TX payload %0.1f bits/cycle over %0d cycles, placed at B %0.1f bits/cycle over %0d cycles (target %0.0f)",
               name, host_latency, filter.progress.bits_per_cycle(), filter.progress.window(),
               placed.bits_per_cycle(), placed.window(), LINE_RATE_BITS);
      if (!filter.progress.ended) tb_error($sformatf("%s: A's TX never carried 90%% of the payload", name));
      else if (filter.progress.bits_per_cycle() < LINE_RATE_BITS)
        tb_error($sformatf("%s: TX payload %0.1f bits/cycle, below %0.0f", name, filter.progress.bits_per_cycle(),
                           LINE_RATE_BITS));
      if (!placed.ended) tb_error($sformatf("%s: B's memory never took 90%% of the payload", name));
      else if (placed.bits_per_cycle() < LINE_RATE_BITS)
        tb_error($sformatf("%s: payload placed at %0.1f bits/cycle, below %0.0f", name, placed.bits_per_cycle(),
                           LINE_RATE_BITS));
    endtask

    // DATA UNDER ACK LOAD
    // A sends 64 KB messages on one QP at 4 KB MTU while B sends single-packet
    // messages on 64 QPs to A, one every `interval` cycles on average. A owes
    // at most two ACK frames a message (its ONLY packet and its RX_COMPLETE),
    // one beat each. In the window the QP must carry at least 90% of the
    // payload that the TX beats left over by those ACKs could hold, and never
    // more than 200 Gb/s is asked.
    task test_data_under_acks();
      int small_qps = 64;
      int batch = 4;
      nv_tb_rate_filter filter = new;
      int interval = 4;
      // Past the small QPs of A, which fold onto 0 to 7 at 256 QPs
      int big_a = 200 + small_qps <= qp_count ? 1 : qp_number(200 + small_qps);
      int big_b = 2;
      longint unsigned total = 16 * 65536;
      longint unsigned start;
      longint unsigned posted;
      real full_frame_bits = 4096.0 * 8.0 / beats_of(DATA_HEADER_BYTES + 4096);
      void'($value$plusargs("SMALL_INTERVAL=%d", interval));
      filter.watched[big_b] = 1;
      filter.progress = new(total);
      set_filter(filter);
      host_cq_setup(0, 0, 15);
      host_cq_setup(1, 0, 15);
      open_pair(big_a, big_b, 12, $urandom, $urandom, 0, 0, 5);
      for (int i = 0; i < small_qps; i++)
        open_pair(qp_number(200 + i), qp_number(300 + i), 12, $urandom, $urandom, 0, 0, 9);
      for (int m = 0; m < 16; m++) recv(1, big_b, 65536);
      for (int i = 0; i < small_qps; i++) post_recvs(0, qp_number(200 + i), 2 * batch, 64);
      settle();

      // The small messages run until the big QP has passed its 90% mark
      start = cycle;
      fork
        for (int m = 0; m < 16; m++) send(0, big_a, 65536);
        begin
          int round = 0;
          while (!filter.progress.ended && round < 400) begin
            for (int i = 0; i < small_qps; i++) begin
              post_recvs(0, qp_number(200 + i), batch, 64);
              post_sends(1, qp_number(300 + i), batch, 0, 64);
              posted += batch;
              while (cycle < start + posted * interval) @(tick);
            end
            round++;
          end

          // Sends for the receive entries posted ahead
          for (int i = 0; i < small_qps; i++) post_sends(1, qp_number(300 + i), 2 * batch, 0, 64);
        end
      join
      wait_idle("data_under_acks");

      begin
        longint unsigned window = filter.progress.window();
        longint unsigned small_frames = filter.data_frames_at[1][1] - filter.data_frames_at[0][1];
        longint unsigned acks = filter.ack_frames_at[1][0] - filter.ack_frames_at[0][0];
        longint unsigned ack_beats = acks < 2 * small_frames ? acks : 2 * small_frames;
        real rate = filter.progress.bits_per_cycle();
        real free_share = window == 0 ? 0.0 : 1.0 - real'(ack_beats) / real'(window);
        real required = 0.9 * free_share * full_frame_bits;
        if (required > LINE_RATE_BITS) required = LINE_RATE_BITS;
        $display("figure: data_under_acks one QP %0.1f bits/cycle over %0d cycles while B sent %0d single-packet frames (%0.3f a cycle) and A sent %0d ACK frames; required %0.1f bits/cycle",
                 rate, window, small_frames, window == 0 ? 0.0 : real'(small_frames) / real'(window), acks,
                 required);
        if (!filter.progress.ended) tb_error("data_under_acks: the one QP never carried 90% of its payload");
        else if (small_frames < window / (4 * interval))
          tb_error($sformatf("data_under_acks: B sent only %0d frames in the %0d-cycle window", small_frames, window));
        else if (rate < required)
          tb_error($sformatf("data_under_acks: the one QP sent %0.1f bits/cycle, below %0.1f", rate, required));
      end
    endtask

    // RESENDS AT HOST LATENCY
    // 16 QPs lose 64 data frames each in a row and recover together. The
    // duration from the first to the last resend is compared with the same
    // packets at 200 Gb/s plus one host latency.
    task test_retx_latency();
      nv_tb_hole_filter filter = new;
      int qps = 16;
      int messages = 8;
      int mtu_log = 12;
      longint unsigned reference_cycles;
      longint unsigned duration;
      int unsigned timeouts;
      void'($value$plusargs("RETX_MTU_LOG=%d", mtu_log));
      messages = 128 / (65536 >> mtu_log);
      if (messages < 2) messages = 2;
      set_host_latency(host_latency);
      filter.first = 32;
      filter.count = 64;
      host_cq_setup(0, 0, 11);
      host_cq_setup(1, 0, 11);
      for (int i = 0; i < qps; i++) begin
        open_pair(10 + i, 100 + i, mtu_log, $urandom, $urandom, 0, 0, 5);
        filter.target_qp[100 + i] = 1;
      end
      set_filter(filter);
      for (int m = 0; m < messages; m++)
        for (int i = 0; i < qps; i++) recv(1, 100 + i, 65536);
      settle();
      for (int m = 0; m < messages; m++)
        for (int i = 0; i < qps; i++) send(0, 10 + i, 65536);
      wait_idle("retx_latency");
      counter(0, "PP_TIMEOUTS", timeouts);
      reference_cycles = longint'(real'(qps) * filter.count * (64'd1 << mtu_log) * 8.0 / LINE_RATE_BITS) + host_latency;
      duration = filter.resends == 0 ? 0 : filter.last_resend - filter.first_resend;
      $display("figure: retx_latency host latency %0d cycles: %0d frames dropped, %0d resent from cycle %0d to %0d, %0d cycles against %0d at 200 Gb/s plus one latency (%0.2f times), %0d sender timeouts",
               host_latency, filter.dropped, filter.resends, filter.first_resend, filter.last_resend, duration,
               reference_cycles, real'(duration) / real'(reference_cycles), timeouts);
      if (filter.dropped != qps * filter.count)
        tb_error($sformatf("retx_latency: dropped %0d frames, not %0d", filter.dropped, qps * filter.count));
      if (filter.resends < filter.dropped)
        tb_error($sformatf("retx_latency: %0d resends for %0d lost frames", filter.resends, filter.dropped));
    endtask

    // ERROR INTAKE
    // In one burst, 32 QPs of A fail their first payload read and 32 QPs of A
    // fail the first payload write of their first received message. Every one
    // of them drains with exactly one DMA_ERROR completion and ends in error.
    task test_error_burst();
      int group = 32;
      longint unsigned addr;
      bit burst_on_a = 1;
      axi_error_expected[0] = 1;
      check_packet_count = 0;
      host_cq_setup(0, 0, 11);
      host_cq_setup(1, 0, 11);
      for (int i = 0; i < group; i++) begin
        open_pair(qp_number(400 + i), qp_number(500 + i), 12, $urandom, $urandom, 0, 0, 4);
        open_pair(qp_number(600 + i), qp_number(700 + i), 10, $urandom, $urandom, 0, 0, 4);
      end

      // Read group: A sends, its first message's first line fails
      // Write group: B sends, A's first receive buffer's first line fails
      for (int i = 0; i < group; i++) begin
        for (int m = 0; m < 3; m++) recv(1, qp_number(500 + i), 8192);
        recv(0, qp_number(400 + i), 8192);
        recv_at(0, qp_number(600 + i), 4096, addr);
        get_store(0).add_error_range(addr & ~64'h7F, (addr & ~64'h7F) + LINE_BYTES, 1, 0);
        for (int m = 1; m < 3; m++) recv(0, qp_number(600 + i), 4096);
        recv(1, qp_number(700 + i), 4096);
        model.expect_drain(0, qp_number(400 + i), ST_DMA_ERROR);
        model.expect_drain(0, qp_number(600 + i), ST_DMA_ERROR);
        model.expect_drain(1, qp_number(700 + i), ST_RETRY_EXCEEDED);
      end
      settle();
      // One doorbell a QP, since doorbells after the drain starts are ignored
      for (int i = 0; i < group; i++) begin
        int qpn = qp_number(400 + i);
        hosts[0].lock();
        for (int m = 0; m < 3; m++) begin
          longint unsigned wr_id = {8'(0), 24'(qpn), 32'(wr_id_serial++)};
          addr = get_store(0).alloc(8192, 128, $urandom % 128);
          if (m == 0) get_store(0).add_error_range(addr & ~64'h7F, (addr & ~64'h7F) + LINE_BYTES, 0, -1);
          hosts[0].write_send_entry(qpn, wr_id, addr, 8192);
        end
        hosts[0].reg_write(REG_SQ_DOORBELL, {4'd0, 12'(qpn), 16'(hosts[0].rings[qpn].sq_producer)});
        hosts[0].unlock();
      end
      for (int m = 0; m < 3; m++)
        for (int i = 0; i < group; i++) send(1, qp_number(700 + i), 4096);

      // Every failing QP of A in error, then the readers' peers reset
      for (int i = 0; i < group; i++) begin
        wait_qp_state(0, qp_number(400 + i), QP_STATE_ERROR);
        wait_qp_state(0, qp_number(600 + i), QP_STATE_ERROR);
      end
      for (int i = 0; i < group; i++) host_qp_reset(1, qp_number(500 + i));
      wait_idle("error_burst");
      for (int i = 0; i < group; i++) begin
        wait_qp_state(1, qp_number(500 + i), QP_STATE_RESET);
        wait_qp_state(1, qp_number(700 + i), QP_STATE_ERROR);
        expect_qp_state(0, qp_number(400 + i), QP_STATE_ERROR, ST_DMA_ERROR);
        expect_qp_state(0, qp_number(600 + i), QP_STATE_ERROR, ST_DMA_ERROR);
        expect_qp_state(1, qp_number(700 + i), QP_STATE_ERROR, ST_RETRY_EXCEEDED);
      end
      begin
        int errors[2];
        int flushed[2];
        for (int g = 0; g < 2; g++)
          for (int i = 0; i < group; i++) begin
            nv_tb_qp qp = model.find(0, qp_number((g == 0 ? 400 : 600) + i));
            errors[g] += qp.status_count[ST_DMA_ERROR];
            flushed[g] += qp.status_count[ST_FLUSHED];
            if (qp.status_count[ST_DMA_ERROR] != 1)
              tb_error($sformatf("error_burst: engine 0 QP %0d wrote %0d DMA_ERROR completions, expected 1", qp.qpn,
                                 qp.status_count[ST_DMA_ERROR]));
          end
        $display("figure: error_burst 64 QPs of A drained: read group %0d DMA_ERROR and %0d FLUSHED, write group %0d DMA_ERROR and %0d FLUSHED; %0d read and %0d write bursts answered SLVERR",
                 errors[0], flushed[0], errors[1], flushed[1], get_store(0).rd_errors, get_store(0).wr_errors);
      end
    endtask

    // DRAINS AMID ERROR REPORTS
    // Every payload read of 48 QPs of A answers SLVERR. The QPs turn to
    // draining one after another while the reads still queued for the others
    // keep reporting errors, so error reports meet the drain's own steps in
    // the QP pipeline. Every QP drains with exactly one DMA_ERROR completion.
    task test_drain_error_storm();
      int group = 48;
      int messages = 4;
      int length = 16384;
      axi_error_expected[0] = 1;
      check_packet_count = 0;
      host_cq_setup(0, 0, 11);
      host_cq_setup(1, 0, 11);
      for (int i = 0; i < group; i++) begin
        open_pair(130 + i, 190 + i, 12, $urandom, $urandom, 0, 0, 4);
        model.expect_drain(0, 130 + i, ST_DMA_ERROR);
      end
      settle();

      // One doorbell a QP, since doorbells after the drain starts are ignored
      for (int i = 0; i < group; i++) begin
        hosts[0].lock();
        for (int m = 0; m < messages; m++) begin
          longint unsigned wr_id = {8'(0), 24'(130 + i), 32'(wr_id_serial++)};
          longint unsigned addr = get_store(0).alloc(length, 128, $urandom % 128);
          get_store(0).add_error_range(addr & ~64'h7F, addr + length, 0);
          hosts[0].write_send_entry(130 + i, wr_id, addr, length);
        end
        hosts[0].reg_write(REG_SQ_DOORBELL, {4'd0, 12'(130 + i), 16'(hosts[0].rings[130 + i].sq_producer)});
        hosts[0].unlock();
      end

      wait_idle("drain_error_storm");
      for (int i = 0; i < group; i++) begin
        nv_tb_qp qp = model.find(0, 130 + i);
        wait_qp_state(0, 130 + i, QP_STATE_ERROR);
        expect_qp_state(0, 130 + i, QP_STATE_ERROR, ST_DMA_ERROR);
        if (qp.status_count[ST_DMA_ERROR] != 1)
          tb_error($sformatf("drain_error_storm: engine 0 QP %0d wrote %0d DMA_ERROR completions, expected 1", qp.qpn,
                             qp.status_count[ST_DMA_ERROR]));
      end
      $display("figure: drain_error_storm %0d QPs of A drained after %0d payload reads answered SLVERR",
               group, get_store(0).rd_errors);
    endtask

    // A completion write of QP 5 on its own CQ answers SLVERR once. The QP
    // drains with DMA_ERROR, and the entry whose completion was lost is
    // written again, since the phase-bit protocol cannot skip a slot.
    task test_cq_write_error();
      nv_tb_error_range range;
      host_cq_setup(0, 0, 8);
      host_cq_setup(0, 7, 8);
      host_cq_setup(1, 0, 8);
      axi_error_expected[0] = 1;
      check_packet_count = 0;
      open_pair(5, 9, 12, 24'h000100, 24'h000200, 7, 0);
      open_pair(6, 10, 12, 24'h000300, 24'h000400, 0, 0);
      get_store(0).add_error_range(hosts[0].cqs[7].base, hosts[0].cqs[7].base + (64'd1 << 8) * CQE_BYTES, 1, 'h30, 1);
      range = get_store(0).err_ranges[$];
      model.expect_drain(0, 5, ST_DMA_ERROR);
      for (int m = 0; m < 4; m++) begin
        recv(1, 9, 16384);
        recv(1, 10, 16384);
      end
      settle();
      for (int m = 0; m < 4; m++) begin
        send(0, 5, 16384);
        send(0, 6, 16384);
      end
      wait_qp_state(0, 5, QP_STATE_ERROR);
      wait_qp_idle(0, 6);
      wait_qp_idle(0, 5);
      host_qp_reset(1, 9);
      wait_idle("cq_write_error");
      wait_qp_state(1, 9, QP_STATE_RESET);
      expect_qp_state(0, 5, QP_STATE_ERROR, ST_DMA_ERROR);
      expect_qp_state(0, 6, QP_STATE_READY);
      begin
        nv_tb_qp qp = model.find(0, 5);
        $display("figure: cq_write_error %0d completion write answered SLVERR; QP 5: %0d OK, %0d DMA_ERROR, %0d FLUSHED",
                 range.hits, qp.status_count[ST_OK], qp.status_count[ST_DMA_ERROR], qp.status_count[ST_FLUSHED]);
        if (range.hits != 1) tb_error("cq_write_error: no completion write of CQ 7 was made to fail");
        if (qp.status_count[ST_DMA_ERROR] != 1)
          tb_error($sformatf("cq_write_error: QP 5 wrote %0d DMA_ERROR completions, expected 1",
                             qp.status_count[ST_DMA_ERROR]));
      end
    endtask

    virtual task run_test();
      case (test_name)
        "line_rate_1qp_4k":  test_line_rate(1, 12);
        "line_rate_1qp_1k":  test_line_rate(1, 10);
        "line_rate_16qp_4k": test_line_rate(16, 12);
        "line_rate_16qp_1k": test_line_rate(16, 10);
        "data_under_acks":   test_data_under_acks();
        "retx_latency_1us":  test_retx_latency();
        "retx_latency_5us":  test_retx_latency();
        "error_burst":       test_error_burst();
        "cq_write_error":    test_cq_write_error();
        "drain_error_storm": test_drain_error_storm();
        default: super.run_test();
      endcase
    endtask
  endclass

endpackage
