// Top-level tests of loss recovery corners
package nv_tb_recovery_pkg;
  import nv_tb_pkg::*;
  import nv_tb_model_pkg::*;
  import nv_tb_host_pkg::*;
  import nv_tb_link_pkg::*;
  import nv_tb_tests_pkg::*;
  import nv_tb_directed_pkg::*;
  import nv_tb_errors_pkg::*;
  import nv_tb_corner_pkg::*;

  function automatic int ack_psn(const ref byte unsigned bytes[$]);
    return int'(field(bytes, TH + 5, 3));
  endfunction

  // LINK FILTERS
  // Delays every ACK to the sender whose cumulative PSN is end_psn, so the ACK
  // that empties the window and the one that confirms the message keep their
  // order. Counts the transmissions of every data PSN.
  class nv_tb_race_filter extends nv_tb_link_filter;
    int sender_qpn;
    int receiver_qpn;
    int end_psn = -1;
    int delay;
    int sends[int];

    virtual function int judge(int src, const ref byte unsigned bytes[$], input bit is_data, input bit is_ack,
                               input int dest_qpn, input int psn);
      if (src == 0 && is_data && dest_qpn == receiver_qpn) sends[psn] = sends.exists(psn) ? sends[psn] + 1 : 1;
      if (src == 1 && is_ack && dest_qpn == sender_qpn && ack_psn(bytes) == end_psn) return delay;
      return LINK_PASS;
    endfunction
  endclass

  // Drops the first transmission of chosen PSNs and keeps a copy of their
  // resend. Records the ACKs to the sender.
  class nv_tb_copy_filter extends nv_tb_link_filter;
    int sender_qpn;
    int receiver_qpn;
    bit drop_psn[int];
    int sends[int];
    byte unsigned copy[int][$];
    int acks;
    int last_ack_psn;
    int last_ack_count;
    longint unsigned last_ack_sack;

    virtual function int judge(int src, const ref byte unsigned bytes[$], input bit is_data, input bit is_ack,
                               input int dest_qpn, input int psn);
      if (src == 0 && is_data && dest_qpn == receiver_qpn) begin
        sends[psn] = sends.exists(psn) ? sends[psn] + 1 : 1;
        if (drop_psn.exists(psn) && sends[psn] == 1) return LINK_DROP;
        if (drop_psn.exists(psn) && sends[psn] == 2) copy[psn] = bytes;
      end
      if (src == 1 && is_ack && dest_qpn == sender_qpn) begin
        acks++;
        last_ack_psn = ack_psn(bytes);
        last_ack_count = ack_count(bytes);
        last_ack_sack = field(bytes, TH + 16, 8);
      end
      return LINK_PASS;
    endfunction
  endclass

  // Keeps the first ACK to one QP of engine A for replay, notes when the first
  // data frame to another QP of A is sent, and drops the first transmission
  // of every data PSN to one QP of engine B.
  class nv_tb_flood_filter extends nv_tb_link_filter;
    int ack_qpn;
    byte unsigned ack[$];
    bit captured;
    int lossy_qpn = -1;
    int sends[int];
    longint unsigned resend_cycle;

    virtual function int judge(int src, const ref byte unsigned bytes[$], input bit is_data, input bit is_ack,
                               input int dest_qpn, input int psn);
      if (src == 1 && is_ack && dest_qpn == ack_qpn && !captured) begin
        ack = bytes;
        captured = 1;
      end
      if (src == 0 && is_data && dest_qpn == lossy_qpn) begin
        sends[psn] = sends.exists(psn) ? sends[psn] + 1 : 1;
        if (sends[psn] == 1) return LINK_DROP;
        if (resend_cycle == 0) resend_cycle = cycle;
      end
      return LINK_PASS;
    endfunction
  endclass

  // Drops the first transmission of every data PSN to the listed QPs of
  // engine B, besides the flood filter's own work
  class nv_tb_burst_loss_filter extends nv_tb_flood_filter;
    bit lossy[int];
    int sent[int][int];
    int dropped;
    int resent;

    virtual function int judge(int src, const ref byte unsigned bytes[$], input bit is_data, input bit is_ack,
                               input int dest_qpn, input int psn);
      if (src == 0 && is_data && lossy.exists(dest_qpn)) begin
        sent[dest_qpn][psn] = sent.exists(dest_qpn) && sent[dest_qpn].exists(psn) ? sent[dest_qpn][psn] + 1 : 1;
        if (sent[dest_qpn][psn] == 1) begin
          dropped++;
          return LINK_DROP;
        end
        resent++;
        return LINK_PASS;
      end
      return super.judge(src, bytes, is_data, is_ack, dest_qpn, psn);
    endfunction
  endclass

  // Passes the first `passed` data frames A to B of one QP and drops every
  // later one. Raises engine A's memory latency at the first drop, and keeps
  // the time of the last frame A sent for the QP.
  class nv_tb_cut_filter extends nv_tb_link_filter;
    int sender_qpn;
    int receiver_qpn;
    int passed;
    int data_seen;
    int read_latency;
    int write_latency;
    longint unsigned cut_cycle;
    longint unsigned last_frame_a;

    virtual function int judge(int src, const ref byte unsigned bytes[$], input bit is_data, input bit is_ack,
                               input int dest_qpn, input int psn);
      if (src == 0 && dest_qpn == receiver_qpn) last_frame_a = cycle;
      if (src == 0 && is_data && dest_qpn == receiver_qpn) begin
        data_seen++;
        if (data_seen > passed) begin
          if (cut_cycle == 0) begin
            nv_tb_store store = get_store(0);
            cut_cycle = cycle;
            store.rd_lat_min = read_latency;
            store.rd_lat_max = read_latency;
            store.wr_lat_min = write_latency;
            store.wr_lat_max = write_latency;
          end
          return LINK_DROP;
        end
      end
      return LINK_PASS;
    endfunction
  endclass

  // Drops first transmissions like nv_tb_drop_filter, and the first ACK to
  // the sender that carries the final confirmed count.
  class nv_tb_tail_filter extends nv_tb_drop_filter;
    int sender_qpn;
    int final_count;
    int dropped_acks;

    function new(int dest_qpn, int first, int count);
      super.new(dest_qpn, first, count);
    endfunction

    virtual function int judge(int src, const ref byte unsigned bytes[$], input bit is_data, input bit is_ack,
                               input int dest_qpn, input int psn);
      if (src == 1 && is_ack && dest_qpn == sender_qpn && ack_count(bytes) == final_count && dropped_acks == 0) begin
        dropped_acks++;
        return LINK_DROP;
      end
      return super.judge(src, bytes, is_data, is_ack, dest_qpn, psn);
    endfunction
  endclass

  // Payload read addresses of engine A
  class nv_tb_read_log extends nv_tb_port_observer;
    longint unsigned last_payload_read;
    int reads_after;
    longint unsigned after_cycle;

    virtual function void read_address(int engine, int id);
      if (engine != 0 || id > 'h21) return;
      last_payload_read = cycle;
      if (after_cycle != 0 && cycle > after_cycle) reads_after++;
    endfunction
  endclass

  // Drops every data frame of A to one QP of B, so the sender hears nothing
  class nv_tb_silence_filter extends nv_tb_link_filter;
    int dest_qpn;
    int dropped;

    function new(int dest_qpn);
      this.dest_qpn = dest_qpn;
    endfunction

    virtual function int judge(int src, const ref byte unsigned bytes[$], input bit is_data, input bit is_ack,
                               input int dest_qpn, input int psn);
      if (src != 0 || !is_data || dest_qpn != this.dest_qpn) return LINK_PASS;
      dropped++;
      return LINK_DROP;
    endfunction
  endclass

  // First beats on A's transmit stream of frames to one QP of B
  class nv_tb_qp_tx_watch extends nv_tb_stream_watch;
    int              dest_qpn;
    logic [31:0]     dest_ip;
    realtime         starts[$];
    realtime         offers[$];        // first edge its first beat was valid

    function new(int dest_qpn, logic [31:0] dest_ip);
      this.dest_qpn = dest_qpn;
      this.dest_ip = dest_ip;
    endfunction

    // Engines send no VLAN tag and IHL 5
    virtual function void first_beat(int src, logic [1023:0] data, realtime offered);
      logic [31:0] ip = {data[8*30 +: 8], data[8*31 +: 8], data[8*32 +: 8], data[8*33 +: 8]};
      logic [23:0] qpn = {data[8*43 +: 8], data[8*44 +: 8], data[8*45 +: 8]};
      if (src == 0 && ip == dest_ip && qpn == 24'(dest_qpn)) begin
        starts.push_back($realtime);
        offers.push_back(offered);
      end
    endfunction

    function int after(realtime moment);
      int count = 0;
      foreach (starts[i]) if (starts[i] > moment) count++;
      return count;
    endfunction

    function int offered_before(realtime moment);
      int count = 0;
      foreach (starts[i]) if (starts[i] > moment && offers[i] <= moment) count++;
      return count;
    endfunction
  endclass

  // RECOVERY TESTS
  class nv_tb_recovery extends nv_tb_errors;
    bit check_event_balance;
    bit flood_on;
    bit writes_released;    // ends the fixed write release of skipped_complete
    longint unsigned flood_frames;

    function new();
      super.new();
      case (test_name)
        "timeout_ack_race": begin
          timer_defaults(16, 32);
        end
        "timer_full_buffer", "timer_burst_full_buffer", "skipped_complete": begin
          timer_defaults(64, 64);
        end
        "retry_in_flight": begin
          timer_defaults(16, 32, 3);
        end
        "burst_full_window", "burst_psn_wrap", "burst_tail_ack": begin
          timer_defaults(16, 64);
        end
        "tx_pause_timeout", "tx_pause_reset": begin
          timer_defaults(16, 64, 1);
        end
        default: ;
      endcase
    endfunction

    // HELPERS
    task read_counter(input int e, input string name, output int unsigned value);
      logic [31:0] data;
      hosts[e].lock();
      hosts[e].reg_read(REG_COUNTER_BASE + 16'(4 * counter_index(name)), data);
      hosts[e].unlock();
      value = data;
    endtask

    task set_qp_cap(input int e, input int cap);
      hosts[e].lock();
      hosts[e].reg_write(REG_QP_CAP, cap);
      hosts[e].unlock();
    endtask

    // One frame a cycle into engine A until flood_on drops
    task flood(input byte unsigned frame[$]);
      while (flood_on) begin
        links[1].inject(frame, 0);
        flood_frames++;
        @(tick);
      end
    endtask

    task wait_send_done(input int e, input int qpn, input int count);
      nv_tb_qp qp = model.find(e, qpn);
      while (qp.send_done < count) @(tick);
    endtask

    task wait_recv_done(input int e, input int qpn, input int count);
      nv_tb_qp qp = model.find(e, qpn);
      while (qp.recv_done < count) @(tick);
    endtask

    // Every event entered must leave through the pipeline
    task wait_events_drained(input int e, input int limit);
      int unsigned entered;
      int unsigned processed;
      for (int waited = 0; waited <= limit; waited += 1000) begin
        read_counter(e, "EV_ENQUEUED", entered);
        read_counter(e, "PP_EVENTS", processed);
        if (entered == processed) return;
        repeat (1000) @(tick);
      end
      tb_error($sformatf("engine %0d: EV_ENQUEUED %0d and PP_EVENTS %0d still differ after %0d cycles", e, entered,
                         processed, limit));
    endtask

    // Waits for every entry, or gives up once the sender passes a timeout count
    task wait_idle_or_timeouts(input string what, input int abort_at, output bit aborted);
      bit stop;
      int unsigned timeouts;
      aborted = 0;
      fork
        begin
          while (!stop && model.pending(0) + model.pending(1) != 0) @(tick);
          stop = 1;
        end
        begin
          while (!stop) begin
            read_counter(0, "PP_TIMEOUTS", timeouts);
            if (timeouts > abort_at) begin
              aborted = 1;
              stop = 1;
            end else repeat (500) @(tick);
          end
        end
      join
      if (aborted)
        tb_error($sformatf("%s: sender passed %0d timeouts with %0d entries still open", what, abort_at,
                           model.pending(0) + model.pending(1)));
    endtask

    // TIMEOUT AGAINST THE LAST ACK
    function int unsigned meetings();
      return hits[CASE_TIMEOUT_AT_BUFFER] + hits[CASE_TIMEOUT_AT_PIPELINE];
    endfunction

    // One message of four packets per round. The ACKs that carry its end PSN
    // are held back by `delay` cycles. The timer starts at the post, so a sweep
    // of the delay moves the ACK across the timer's deadline.
    task race_round(input nv_tb_race_filter filter, input int qpn_a, input int qpn_b, input int mtu_log,
                    input int length, input int delay, output int timeouts, output int stale, output int resent,
                    output int dropped);
      int unsigned start_counts[NUM_COUNTERS];
      int unsigned end_counts[NUM_COUNTERS];
      nv_tb_qp qp = model.find(0, qpn_a);
      int state;
      int status;
      recv(1, qpn_b, length);
      repeat (300) @(tick);
      hosts[0].read_counters(start_counts);
      filter.end_psn = psn_add(qp.next_psn, packets_of(length, mtu_log));
      filter.delay = delay;
      send(0, qpn_a, length);
      wait_qp_idle(0, qpn_a);
      wait_qp_idle(1, qpn_b);
      repeat (4 * timer_div + 100) @(tick);
      hosts[0].read_counters(end_counts);
      timeouts = end_counts[counter_index("PP_TIMEOUTS")] - start_counts[counter_index("PP_TIMEOUTS")];
      stale = end_counts[counter_index("PP_STALE_TIMEOUT")] - start_counts[counter_index("PP_STALE_TIMEOUT")];
      resent = end_counts[counter_index("TX_RETX_PKTS")] - start_counts[counter_index("TX_RETX_PKTS")];
      dropped = end_counts[counter_index("TX_RETX_DROPPED")] - start_counts[counter_index("TX_RETX_DROPPED")];
      if (verbose)
        $display("[%0t] timeout_ack_race: delay %0d, timeouts %0d, stale %0d, resent %0d, dropped at issue %0d",
                 $time, delay, timeouts, stale, resent, dropped);
      if (timeouts > 1)
        tb_error($sformatf("timeout_ack_race: delay %0d gave %0d timeouts, at most one expected", delay, timeouts));
      if (resent + dropped != timeouts)
        tb_error($sformatf("timeout_ack_race: delay %0d gave %0d timeouts but %0d resends and %0d dropped at issue",
                           delay, timeouts, resent, dropped));
      hosts[0].qp_state(qpn_a, state, status);
      if (state != QP_STATE_READY)
        tb_error($sformatf("timeout_ack_race: delay %0d left the sender in state %0d", delay, state));
    endtask

    task test_timeout_ack_race();
      nv_tb_race_filter filter = new;
      int qpn_a = 12;
      int qpn_b = 34;
      int mtu_log = 10;
      int length = 4096;
      int lo = 0;
      int hi = 2 * timeout_base * timer_div;
      int window = timer_div + 8;
      int timeouts;
      int stale;
      int resent;
      int dropped;
      int ack_first = 0;
      int ack_first_stale = 0;
      int timeout_first = 0;
      int timeout_first_dropped = 0;
      int rounds = 0;
      host_cq_setup(0, 0, 10);
      host_cq_setup(1, 0, 10);
      open_pair(qpn_a, qpn_b, mtu_log, 24'h00C000, 24'h003000, 0, 0, 7);
      filter.sender_qpn = qpn_a;
      filter.receiver_qpn = qpn_b;
      set_filter(filter);

      // Ends of the sweep
      race_round(filter, qpn_a, qpn_b, mtu_log, length, lo, timeouts, stale, resent, dropped);
      if (timeouts != 0) tb_error($sformatf("timeout_ack_race: %0d timeouts with the ACK not delayed", timeouts));
      race_round(filter, qpn_a, qpn_b, mtu_log, length, hi, timeouts, stale, resent, dropped);
      if (timeouts != 1)
        tb_error($sformatf("timeout_ack_race: %0d timeouts with the ACK %0d cycles late, one expected", timeouts, hi));

      // Bisect to the deadline, then sweep one cycle at a time around it
      while (hi - lo > 1) begin
        int mid = (lo + hi) / 2;
        race_round(filter, qpn_a, qpn_b, mtu_log, length, mid, timeouts, stale, resent, dropped);
        if (timeouts != 0) hi = mid;
        else lo = mid;
      end
      // The tick's phase against the post differs from round to round, so
      // the sweep is repeated until the expiry has met the emptying ACK
      for (int pass = 0; pass < 4 && (pass == 0 || meetings() == 0); pass++) begin
        for (int delay = hi - window; delay <= hi + window; delay++) begin
          race_round(filter, qpn_a, qpn_b, mtu_log, length, delay, timeouts, stale, resent, dropped);
          rounds++;
          if (timeouts == 0 && stale == 0) ack_first++;
          if (timeouts == 0 && stale != 0) ack_first_stale++;
          if (timeouts != 0 && dropped == 0) timeout_first++;
          if (timeouts != 0 && dropped != 0) timeout_first_dropped++;
        end
      end

      foreach (filter.sends[psn])
        if (filter.sends[psn] > 2)
          tb_error($sformatf("timeout_ack_race: PSN %06h was sent %0d times", psn, filter.sends[psn]));
      $display("figure: timeout_ack_race deadline at an ACK delay of %0d cycles; sweep of %0d rounds: %0d ACK first, %0d ACK first with a stale expiry, %0d timeout first with the resend sent, %0d timeout first with the resend dropped at issue",
               hi, rounds, ack_first, ack_first_stale, timeout_first, timeout_first_dropped);
      if (ack_first + ack_first_stale == 0 || timeout_first + timeout_first_dropped == 0)
        tb_error("timeout_ack_race: the sweep did not cross the timer's deadline");

      // The timer starts at the post, so the deadline lies within one timeout of it
      if (hi > timeout_base * timer_div + 2 * timer_div)
        tb_error($sformatf("timeout_ack_race: an ACK %0d cycles late still beat the timer, whose timeout is %0d cycles",
                           hi - 1, timeout_base * timer_div));
      if (ack_first_stale + timeout_first_dropped == 0)
        tb_error("timeout_ack_race: no round had the expiry and the ACK within a few cycles of each other");
    endtask

    // LATE DUPLICATE
    // The resend of a dropped packet is copied and replayed after its message
    // completed at both ends.
    task replay_copy(input nv_tb_copy_filter filter, input int psn, input bit idle, input int expect_psn,
                     input int expect_count);
      int unsigned duplicate_before;
      int unsigned duplicate_after;
      int unsigned accepted_before;
      int unsigned accepted_after;
      int unsigned ignored_before;
      int unsigned ignored_after;
      longint unsigned seen_before = model.completions_seen[0] + model.completions_seen[1];
      if (!filter.copy.exists(psn)) begin
        tb_error($sformatf("late_duplicate: no resend of PSN %06h was seen", psn));
        return;
      end
      read_counter(1, "PL_DUPLICATE", duplicate_before);
      read_counter(1, "PL_ACCEPTED", accepted_before);
      read_counter(0, "PP_ACK_IGNORED", ignored_before);
      filter.acks = 0;
      links[0].inject(filter.copy[psn], 0);
      if (!idle) return;
      repeat (2000) @(tick);
      read_counter(1, "PL_DUPLICATE", duplicate_after);
      read_counter(1, "PL_ACCEPTED", accepted_after);
      read_counter(0, "PP_ACK_IGNORED", ignored_after);
      if (duplicate_after - duplicate_before != 1 || accepted_after != accepted_before)
        tb_error($sformatf("late_duplicate: replay of PSN %06h counted %0d duplicates and %0d accepted, expected 1 and 0",
                           psn, duplicate_after - duplicate_before, accepted_after - accepted_before));
      if (filter.acks != 1)
        tb_error($sformatf("late_duplicate: replay of PSN %06h drew %0d ACKs, expected one", psn, filter.acks));
      else if (filter.last_ack_psn != expect_psn || filter.last_ack_count != expect_count || filter.last_ack_sack != 0)
        tb_error($sformatf("late_duplicate: ACK after the replay has PSN %06h, count %0d, SACK %h; expected %06h, %0d, 0",
                           filter.last_ack_psn, filter.last_ack_count, filter.last_ack_sack, expect_psn,
                           expect_count));
      if (ignored_after != ignored_before)
        tb_error("late_duplicate: the sender ignored the ACK of the replay, whose PSN equals snd_una");
      if (model.completions_seen[0] + model.completions_seen[1] != seen_before)
        tb_error($sformatf("late_duplicate: replay of PSN %06h gave a completion", psn));
    endtask

    task test_late_duplicate();
      nv_tb_copy_filter filter = new;
      logic [23:0] base = 24'hFFF0F0;
      int qpn_a = 21;
      int qpn_b = 22;
      int messages = 20;
      int packets = 8;
      int unsigned duplicates;
      int unsigned resent;
      host_cq_setup(0, 0, 8);
      host_cq_setup(1, 0, 8);
      open_pair(qpn_a, qpn_b, 10, base, 24'h00A000);
      filter.sender_qpn = qpn_a;
      filter.receiver_qpn = qpn_b;
      filter.drop_psn[psn_add(base, 2)] = 1;
      filter.drop_psn[psn_add(base, 5 * packets + packets - 1)] = 1;
      set_filter(filter);
      for (int m = 0; m < messages; m++) recv(1, qpn_b, packets * 1024);
      settle();

      // Replay at rest: messages 0 and 1 completed at both ends
      send(0, qpn_a, packets * 1024);
      send(0, qpn_a, packets * 1024);
      wait_send_done(0, qpn_a, 2);
      wait_recv_done(1, qpn_b, 2);
      replay_copy(filter, psn_add(base, 2), 1, psn_add(base, 2 * packets), 2);

      // Replay under traffic, once message 5 has its receive completion
      for (int m = 2; m < messages; m++) send(0, qpn_a, packets * 1024);
      wait_recv_done(1, qpn_b, 6);
      replay_copy(filter, psn_add(base, 6 * packets - 1), 0, 0, 0);
      wait_idle("late_duplicate");

      // Replay of message 0 after its RQ slot was used again
      replay_copy(filter, psn_add(base, 2), 1, psn_add(base, messages * packets), messages);

      read_counter(1, "PL_DUPLICATE", duplicates);
      read_counter(0, "TX_RETX_PKTS", resent);
      $display("figure: late_duplicate 3 replays, PL_DUPLICATE %0d, TX_RETX_PKTS %0d for 2 dropped packets",
               duplicates, resent);
      if (duplicates != 3 + resent - 2)
        tb_error($sformatf("late_duplicate: PL_DUPLICATE is %0d, expected 3 replays plus %0d surplus resends",
                           duplicates, resent - 2));
    endtask

    // TIMER EXPIRY INTO A FULL EVENT BUFFER
    // Replayed ACKs for one QP of engine A arrive one a cycle, faster than one
    // QP is served, so the shared buffer fills to its reserve. The per-QP cap
    // is raised so that one QP can fill it.
    task start_flood(input nv_tb_flood_filter filter, input int limit, output bit full);
      int unsigned refused;
      full = 0;
      if (!filter.captured) begin
        tb_error($sformatf("%s: no ACK to replay was seen", test_name));
        return;
      end
      flood_on = 1;
      fork
        flood(filter.ack);
      join_none
      for (int waited = 0; waited < limit; waited += 200) begin
        read_counter(0, "RX_NO_CREDIT", refused);
        if (refused != 0) begin
          full = 1;
          break;
        end
        repeat (200) @(tick);
      end
      $display("[%0t] %s: %0d frames replayed, event buffer %s", $time, test_name, flood_frames,
               full ? "at its reserve" : "never full");
      if (!full) tb_error($sformatf("%s: no credit was refused after %0d cycles of replayed ACKs", test_name, limit));
    endtask

    task test_timer_full_buffer();
      nv_tb_flood_filter filter = new;
      bit full;
      int unsigned refused_at_post;
      int unsigned refused_at_resend;
      int unsigned refused_later;
      int unsigned timeouts_at_resend;
      int unsigned timeouts;
      int unsigned waited_full;
      longint unsigned post_cycle;
      int extra_messages = 0;
      int rto_cycles = timeout_base * timer_div;
      set_qp_cap(0, 65535);
      host_cq_setup(0, 0, 8);
      host_cq_setup(1, 0, 8);
      open_pair(40, 41, 12, 24'h001000, 24'h002000);
      open_pair(42, 43, 10, 24'h003000, 24'h004000);
      filter.ack_qpn = 40;
      filter.lossy_qpn = 43;
      set_filter(filter);
      recv(1, 41, 4096);
      recv(1, 43, 1000);
      settle();
      send(0, 40, 4096);
      wait_qp_idle(0, 40);
      wait_qp_idle(1, 41);

      start_flood(filter, 60000, full);
      if (full) begin
        read_counter(0, "RX_NO_CREDIT", refused_at_post);
        post_cycle = cycle;
        send(0, 42, 1000);
        while (filter.resend_cycle == 0 && cycle < post_cycle + 4 * rto_cycles) @(tick);
        read_counter(0, "RX_NO_CREDIT", refused_at_resend);
        read_counter(0, "PP_TIMEOUTS", timeouts_at_resend);
        repeat (500) @(tick);
        read_counter(0, "RX_NO_CREDIT", refused_later);

        // The expiry must be taken in a cycle without network room, but an
        // entry freed by the pipeline gives that room until the next credit.
        // While the cover modules have not seen it, a further message is lost.
        while (extra_messages < 3 && hits[CASE_TIMER_TAKEN_FULL] == 0) begin
          extra_messages++;
          recv(1, 43, 1000);
          repeat (200) @(tick);
          send(0, 42, 1000);
          wait_send_done(0, 42, 1 + extra_messages);
        end
      end
      flood_on = 0;
      $display("figure: timer_full_buffer %0d ACKs replayed; resend %0d cycles after the post (timeout %0d cycles); RX_NO_CREDIT %0d at the post, %0d at the resend, %0d 500 cycles later; PP_TIMEOUTS %0d at the resend",
               flood_frames, filter.resend_cycle == 0 ? -1 : filter.resend_cycle - post_cycle, rto_cycles,
               refused_at_post, refused_at_resend, refused_later, timeouts_at_resend);
      if (full) begin
        // Post to timer start, one tick, and the resend's read take a few hundred cycles
        if (filter.resend_cycle == 0)
          tb_error("timer_full_buffer: the lost packet was not resent while the event buffer was full");
        else if (filter.resend_cycle - post_cycle > rto_cycles + timer_div + 500)
          tb_error($sformatf("timer_full_buffer: resend %0d cycles after the post, the first timeout is due after %0d",
                             filter.resend_cycle - post_cycle, rto_cycles));
        else if (timeouts_at_resend == 0)
          tb_error("timer_full_buffer: resend seen, but PP_TIMEOUTS is zero");
        if (!(refused_at_resend > refused_at_post && refused_later > refused_at_resend))
          tb_error("timer_full_buffer: credits were not refused all through the expiry, the case was not reached");
      end
      wait_idle("timer_full_buffer");
      wait_events_drained(0, 300000);
      read_counter(0, "EV_WAIT_FULL", waited_full);
      read_counter(0, "PP_TIMEOUTS", timeouts);
      $display("figure: timer_full_buffer EV_WAIT_FULL %0d, PP_TIMEOUTS %0d at the end, %0d further lost messages",
               waited_full, timeouts, extra_messages);
      if (waited_full != 0)
        tb_error($sformatf("timer_full_buffer: EV_WAIT_FULL is %0d, the reserve should take every timer event",
                           waited_full));
      check_event_balance = 1;
    endtask

    // TIMER BURST INTO A FULL EVENT BUFFER
    // Sixteen QPs of engine A lose the first packet of a message posted while
    // the replay holds the buffer at its reserve, so their expiries meet the
    // credited ACK events that trickle in as entries free up. Every loss must
    // be resent during the replay, and no timer event may wait for an entry.
    task test_timer_burst_full_buffer();
      nv_tb_burst_loss_filter filter = new;
      int qps = 16;
      bit full;
      int unsigned refused_at_post;
      int unsigned refused_at_resend;
      int unsigned waited_full;
      longint unsigned post_cycle;
      longint unsigned resend_cycles;
      int resent_in_flood;
      int rto_cycles = timeout_base * timer_div;
      set_qp_cap(0, 65535);
      host_cq_setup(0, 0, 8);
      host_cq_setup(1, 0, 8);
      open_pair(40, 41, 12, 24'h001000, 24'h002000);
      for (int i = 0; i < qps; i++) begin
        open_pair(100 + i, 200 + i, 10, $urandom, $urandom);
        filter.lossy[200 + i] = 1;
      end
      filter.ack_qpn = 40;
      set_filter(filter);
      recv(1, 41, 4096);
      for (int i = 0; i < qps; i++) recv(1, 200 + i, 1000);
      settle();
      send(0, 40, 4096);
      wait_qp_idle(0, 40);
      wait_qp_idle(1, 41);

      start_flood(filter, 60000, full);
      if (full) begin
        read_counter(0, "RX_NO_CREDIT", refused_at_post);
        post_cycle = cycle;
        for (int i = 0; i < qps; i++) send(0, 100 + i, 1000);
        while (filter.resent < qps && cycle < post_cycle + 4 * rto_cycles) @(tick);
        resent_in_flood = filter.resent;
        resend_cycles = cycle - post_cycle;
        read_counter(0, "RX_NO_CREDIT", refused_at_resend);
      end
      flood_on = 0;
      wait_idle("timer_burst_full_buffer");
      wait_events_drained(0, 300000);
      read_counter(0, "EV_WAIT_FULL", waited_full);
      $display("figure: timer_burst_full_buffer %0d ACKs replayed, %0d of %0d lost packets resent within %0d cycles of the posts (timeout %0d cycles); RX_NO_CREDIT %0d at the posts, %0d at the last resend; EV_WAIT_FULL %0d",
               flood_frames, resent_in_flood, filter.dropped, resend_cycles, rto_cycles, refused_at_post,
               refused_at_resend, waited_full);
      if (full) begin
        if (filter.dropped != qps)
          tb_error($sformatf("timer_burst_full_buffer: %0d packets dropped, not %0d", filter.dropped, qps));
        if (resent_in_flood < qps)
          tb_error($sformatf("timer_burst_full_buffer: %0d of %0d lost packets resent while the buffer was full",
                             resent_in_flood, qps));
        if (refused_at_resend <= refused_at_post)
          tb_error("timer_burst_full_buffer: no credit was refused during the expiries, the case was not reached");
      end
      if (waited_full != 0)
        tb_error($sformatf("timer_burst_full_buffer: EV_WAIT_FULL is %0d, the reserve should take every timer event",
                           waited_full));
      check_event_balance = 1;
    endtask

    // SKIPPED RX_COMPLETE
    // Counterexample of the protocol model: the RX_COMPLETE that carries the
    // last confirmed count is skipped for want of an entry. B sends one
    // message on each of 16 pairs, and every write of A's placement is
    // answered at one release cycle, so the 16 completions come out together
    // while the replay holds the buffer at its reserve.
    //
    // At the reserve the only room is an entry just freed by the pipeline,
    // which a replayed ACK takes a cycle or two later, and a lone completion
    // can fall into that gap. The pipeline frees about one entry every seven
    // cycles, while the 16 completions leave placement within a few dozen
    // cycles of the release, so at most a few of them find room and the rest
    // are skipped. The replay must reach the reserve before the release.
    task test_skipped_complete();
      nv_tb_flood_filter filter = new;
      bit full;
      int pairs = 16;
      int unsigned accepted_before;
      int unsigned accepted;
      int unsigned skipped;
      int unsigned timeouts_at_skip;
      int unsigned timeouts;
      int write_latency = 40000;
      longint unsigned release_cycle;
      longint unsigned full_cycle;
      nv_tb_store store = get_store(0);
      int old_min = store.wr_lat_min;
      int old_max = store.wr_lat_max;
      set_qp_cap(0, 65535);
      host_cq_setup(0, 0, 8);
      host_cq_setup(1, 0, 8);
      open_pair(60, 61, 12, 24'h011000, 24'h012000);
      for (int i = 0; i < pairs; i++) open_pair(62 + 2 * i, 63 + 2 * i, 10, 24'h013000 + 24'(i << 8), 24'h014000);
      filter.ack_qpn = 60;
      set_filter(filter);
      recv(1, 61, 4096);
      for (int i = 0; i < pairs; i++) recv(0, 62 + 2 * i, 1000);
      settle();
      send(0, 60, 4096);
      wait_qp_idle(0, 60);
      wait_qp_idle(1, 61);

      // Writes answered at one cycle
      read_counter(0, "PL_ACCEPTED", accepted_before);
      release_cycle = cycle + write_latency;
      // A forked loop sees a task variable as it was at the fork, so the
      // flag that stops it is a class member
      writes_released = 0;
      fork
        while (!writes_released && cycle < release_cycle) begin
          store.wr_lat_min = int'(release_cycle - cycle);
          store.wr_lat_max = store.wr_lat_min;
          @(tick);
        end
      join_none
      for (int i = 0; i < pairs; i++) send(1, 63 + 2 * i, 1000);
      do begin
        repeat (50) @(tick);
        read_counter(0, "PL_ACCEPTED", accepted);
      end while (accepted < accepted_before + pairs && cycle < release_cycle - 30000);
      repeat (200) @(tick);
      writes_released = 1;
      @(tick);
      store.wr_lat_min = old_min;
      store.wr_lat_max = old_max;
      if (accepted < accepted_before + pairs)
        tb_error($sformatf("skipped_complete: %0d of %0d messages placed before the writes were released",
                           accepted - accepted_before, pairs));

      // Replay across the release
      start_flood(filter, int'(release_cycle - cycle) - 1000, full);
      full_cycle = cycle;
      for (int waited = 0; full && waited < 2 * write_latency; waited += 200) begin
        read_counter(0, "PL_COMPLETE_SKIPPED", skipped);
        if (skipped != 0) break;
        repeat (200) @(tick);
      end
      read_counter(1, "PP_TIMEOUTS", timeouts_at_skip);
      repeat (500) @(tick);
      flood_on = 0;
      wait_idle("skipped_complete");
      wait_events_drained(0, 300000);
      read_counter(1, "PP_TIMEOUTS", timeouts);
      $display("figure: skipped_complete %0d ACKs replayed, buffer at its reserve %0d cycles before the release, PL_COMPLETE_SKIPPED %0d of %0d, sender timeouts %0d at the skip and %0d at the end",
               flood_frames, full ? longint'(release_cycle) - longint'(full_cycle) : -1, skipped, pairs,
               timeouts_at_skip, timeouts);
      if (skipped == 0) tb_error("skipped_complete: no RX_COMPLETE was skipped, the case was not reached");
      else if (timeouts == timeouts_at_skip)
        tb_error("skipped_complete: the sender completed without a timeout after the skip, no probe was needed");
      check_event_balance = 1;
    endtask

    // RETRY LIMIT WITH TRANSFERS IN FLIGHT
    // Data from A to B stops after 40 packets while B goes on sending to A.
    // From the cut until the drain begins, engine A's reads and writes take
    // thousands of cycles, so payload reads and receive writes are in flight
    // when A's QP runs out of retries. B posts far more than it can send
    // before then, so B fails too once A stops answering.
    //
    // The drain overlaps a payload read by construction. TIMER_DIV 16 and
    // TIMEOUT_BASE 32 ticks give periods of 1,024, 2,048 and 4,096 cycles
    // after the first counted timeout, and the fourth counted timeout passes
    // RETRY_LIMIT 3, so the limit falls about 7,200 cycles after the first.
    // Every granted PSN has been issued by the first timeout, so from then on
    // only a returned new-data chunk waiting for the framer holds a timeout
    // back, which costs two periods at most. The reads issued before the
    // first timeout have returned and been framed within 4,000 cycles of it,
    // so the limit falls at most 4,000 + 2 x 4,096 + 7,168 = 19,360 cycles
    // after the first timeout. A's reads take 24,000 cycles from the first
    // timeout on, so the resends of the later timeouts are still being read
    // when the drain begins. B's messages of 64 packets keep A's 16 cached
    // receive entries ahead of the slow work-entry fetches for over 30,000
    // cycles.
    task test_retry_in_flight();
      nv_tb_cut_filter filter = new;
      nv_tb_read_log reads = new;
      nv_tb_store store_a = get_store(0);
      nv_tb_store store_b = get_store(1);
      nv_tb_qp qa;
      nv_tb_qp qb;
      int state;
      int status;
      longint unsigned drain_cycle;
      longint unsigned fatal_cycle;
      longint unsigned last_frame_at_fatal;
      int unsigned accepted;
      int unsigned accepted_early;
      int unsigned placed_late;
      longint unsigned sample_cycle[$];
      int unsigned sample_accepted[$];
      int unsigned timeouts;
      int slow_latency = 24000;
      longint unsigned slow_from;
      longint unsigned read_issued;
      longint unsigned read_before_drain;
      int read_latency;
      int b_pending;
      check_packet_count = 0;
      host_cq_setup(0, 0, 9);
      host_cq_setup(1, 0, 9);
      open_pair(50, 51, 12, 24'h7FFFF0, 24'hFFFF00, 0, 0, 7);
      qa = model.find(0, 50);
      qb = model.find(1, 51);
      model.expect_drain(0, 50, ST_RETRY_EXCEEDED);
      model.expect_drain(1, 51, ST_RETRY_EXCEEDED);
      filter.sender_qpn = 50;
      filter.receiver_qpn = 51;
      filter.passed = 40;
      filter.read_latency = 3000;
      filter.write_latency = 1200;
      set_filter(filter);
      port_observer = reads;

      for (int m = 0; m < 48; m++) begin
        recv(0, 50, 262144);
        if (m < 16) recv(1, 51, 65536);
      end
      settle();
      for (int m = 0; m < 48; m++) begin
        if (m < 16) send(0, 50, 65536);
        send(1, 51, 262144);
      end

      // Slow reads from the first timeout, drain start, then the
      // RETRY_EXCEEDED completion. A read issued before a poll that still
      // finds the QP ready was issued before the drain began. Packets placed
      // less than the write latency before the drain have their writes in
      // flight.
      do begin
        repeat (16) @(tick);
        read_issued = reads.last_payload_read;
        if (slow_from == 0) begin
          read_counter(0, "PP_TIMEOUTS", timeouts);
          if (timeouts != 0) begin
            slow_from = cycle;
            store_a.rd_lat_min = slow_latency;
            store_a.rd_lat_max = slow_latency;
          end
        end
        hosts[0].qp_state(50, state, status);
        read_counter(0, "PL_ACCEPTED", accepted);
        sample_cycle.push_back(cycle);
        sample_accepted.push_back(accepted);
        if (state == QP_STATE_READY) read_before_drain = read_issued;
      end while (state == QP_STATE_READY);
      drain_cycle = cycle;
      b_pending = qb.sq_pending.size();
      read_latency = slow_from != 0 && read_before_drain > slow_from ? slow_latency : filter.read_latency;
      foreach (sample_cycle[i])
        if (sample_cycle[i] + filter.write_latency < drain_cycle) accepted_early = sample_accepted[i];
      placed_late = accepted - accepted_early;
      store_a.rd_lat_min = store_b.rd_lat_min;
      store_a.rd_lat_max = store_b.rd_lat_max;
      store_a.wr_lat_min = store_b.wr_lat_min;
      store_a.wr_lat_max = store_b.wr_lat_max;
      while (qa.status_count[ST_RETRY_EXCEEDED] == 0) @(tick);
      fatal_cycle = cycle;
      last_frame_at_fatal = filter.last_frame_a;
      reads.after_cycle = fatal_cycle;
      if (b_pending == 0) begin
        tb_error("retry_in_flight: B had sent every message before A's drain began, the case was not reached");
        host_qp_reset(1, 51);
      end
      $display("[%0t] retry_in_flight: cut at cycle %0d, first timeout seen at %0d, drain seen at %0d, RETRY_EXCEEDED polled at %0d; last payload read before the drain at %0d, taking %0d cycles; %0d packets placed in the last %0d cycles before the drain",
               $time, filter.cut_cycle, slow_from, drain_cycle, fatal_cycle, read_before_drain, read_latency,
               placed_late, filter.write_latency);

      wait_idle("retry_in_flight");
      wait_qp_state(0, 50, QP_STATE_ERROR);
      wait_qp_state(1, 51, QP_STATE_ERROR);
      expect_qp_state(0, 50, QP_STATE_ERROR, ST_RETRY_EXCEEDED);
      repeat (2 * slow_latency) @(tick);
      port_observer = null;
      read_counter(0, "PL_ACCEPTED", accepted);

      $display("figure: retry_in_flight A: %0d sends and %0d receives completed, %0d OK, %0d RETRY_EXCEEDED, %0d FLUSHED; B: %0d sends and %0d receives completed, %0d RETRY_EXCEEDED; %0d packets placed at A",
               qa.send_done, qa.recv_done, qa.status_count[ST_OK], qa.status_count[ST_RETRY_EXCEEDED],
               qa.status_count[ST_FLUSHED], qb.send_done, qb.recv_done, qb.status_count[ST_RETRY_EXCEEDED], accepted);
      if (qa.status_count[ST_RETRY_EXCEEDED] != 1)
        tb_error($sformatf("retry_in_flight: A wrote %0d RETRY_EXCEEDED completions, expected one",
                           qa.status_count[ST_RETRY_EXCEEDED]));
      if (qa.status_count[ST_FLUSHED] == 0)
        tb_error("retry_in_flight: A flushed no entry, nothing was left behind the failed send");
      if (slow_from == 0)
        tb_error("retry_in_flight: A counted no timeout before the drain");
      if (read_before_drain == 0 || read_before_drain + read_latency < drain_cycle)
        tb_error("retry_in_flight: no payload read was in flight when the drain began");
      if (placed_late == 0)
        tb_error("retry_in_flight: no packet was placed at A within the write latency before the drain");
      if (filter.last_frame_a > last_frame_at_fatal)
        tb_error($sformatf("retry_in_flight: A sent a frame of the failed QP at cycle %0d, after its RETRY_EXCEEDED completion",
                           filter.last_frame_a));
      if (reads.reads_after != 0)
        tb_error($sformatf("retry_in_flight: A issued %0d payload reads after its RETRY_EXCEEDED completion",
                           reads.reads_after));
    endtask

    // LOSS BURSTS
    // Every burst must be recovered within two timeouts.
    task burst_check(input string what, input nv_tb_drop_filter filter, input int bursts);
      bit aborted;
      int unsigned timeouts;
      wait_idle_or_timeouts(what, 40 * bursts, aborted);
      read_counter(0, "PP_TIMEOUTS", timeouts);
      $display("figure: %s %0d packets dropped, %0d resent, %0d sender timeouts (limit %0d)%s", what,
               filter.dropped_new, links[0].retransmitted, timeouts, 2 * bursts, aborted ? ", stopped early" : "");
      if (timeouts > 2 * bursts)
        tb_error($sformatf("%s: %0d timeouts for %0d burst(s), at most %0d", what, timeouts, bursts, 2 * bursts));
    endtask

    task test_burst_full_window();
      nv_tb_drop_filter filter = new(9, 30, 200);
      host_cq_setup(0, 0, 8);
      host_cq_setup(1, 0, 8);
      open_pair(5, 9, 12, 24'h100000, 24'h000000);
      set_filter(filter);
      full_window(5, 9, 16);
      burst_check("burst_full_window", filter, 1);
      if (filter.dropped_new != 200) tb_error($sformatf("burst_full_window: dropped %0d packets, not 200",
                                                        filter.dropped_new));
    endtask

    task test_burst_psn_wrap();
      nv_tb_drop_filter filter = new(9, 32, 128);
      host_cq_setup(0, 0, 8);
      host_cq_setup(1, 0, 8);
      open_pair(5, 9, 12, 24'hFFFFC0, 24'hFFFFF8);
      set_filter(filter);
      full_window(5, 9, 16);
      burst_check("burst_psn_wrap", filter, 1);
      if (filter.dropped_new != 128) tb_error($sformatf("burst_psn_wrap: dropped %0d packets, not 128",
                                                        filter.dropped_new));
    endtask

    // Four messages of 16 packets: the last 12 packets of the last message
    // and the ACK that confirms all four are lost.
    task test_burst_tail_ack();
      nv_tb_tail_filter filter = new(9, 52, 12);
      host_cq_setup(0, 0, 8);
      host_cq_setup(1, 0, 8);
      open_pair(5, 9, 12, 24'h222220, 24'h000000);
      filter.sender_qpn = 5;
      filter.final_count = 4;
      set_filter(filter);
      full_window(5, 9, 4);
      burst_check("burst_tail_ack", filter, 1);
      if (filter.dropped_new != 12 || filter.dropped_acks != 1)
        tb_error($sformatf("burst_tail_ack: dropped %0d packets and %0d ACKs, not 12 and 1", filter.dropped_new,
                           filter.dropped_acks));
    endtask

    // TIMEOUT BEFORE THE FIRST PACKET LEAVES
    // Engine A's MAC holds TX ready low for twelve timeouts after the posts of
    // a full window, more than the generator can stage. Every expiry finds
    // the first packet not sent and new data still waiting, so it only
    // restarts the timer and the QP survives a retry limit of one.
    task test_tx_pause_timeout();
      int rto_cycles = timeout_base * timer_div;
      int unsigned timeouts;
      int unsigned requests;
      int unsigned resent;
      int state;
      int status;
      host_cq_setup(0, 0, 8);
      host_cq_setup(1, 0, 8);
      open_pair(70, 71, 12, 24'h00F000, 24'h00E000);
      for (int m = 0; m < 16; m++) recv(1, 71, 65536);
      settle();
      links[0].tx_paused = 1;
      for (int m = 0; m < 16; m++) send(0, 70, 65536);
      repeat (12 * rto_cycles) @(tick);
      read_counter(0, "PP_TIMEOUTS", timeouts);
      read_counter(0, "PP_RETX_REQ", requests);
      read_counter(0, "TX_RETX_PKTS", resent);
      hosts[0].qp_state(70, state, status);
      links[0].tx_paused = 0;
      $display("figure: tx_pause_timeout pause of %0d cycles with 256 packets posted: PP_TIMEOUTS %0d, PP_RETX_REQ %0d, TX_RETX_PKTS %0d, QP state %0d",
               12 * rto_cycles, timeouts, requests, resent, state);
      if (requests != 0 || resent != 0)
        tb_error($sformatf("tx_pause_timeout: %0d resend requests and %0d resends before the first packet left",
                           requests, resent));
      if (state == QP_STATE_READY) begin
        wait_idle("tx_pause_timeout");
        expect_qp_state(0, 70, QP_STATE_READY);
      end else begin
        tb_error($sformatf("tx_pause_timeout: QP in state %0d with status %0d after the pause", state, status));

        // The receiver's entries would wait for ever: reset it to end the test
        check_packet_count = 0;
        model.expect_drain(0, 70, ST_RETRY_EXCEEDED);
        wait_qp_state(0, 70, QP_STATE_ERROR);
        host_qp_reset(1, 71);
        wait_idle("tx_pause_timeout");
      end
      pause_retry_limit(qp_number(72), qp_number(73));
    endtask

    // QP NO LONGER READY DURING A PAUSE
    // Polls QP_STAT until a read shows the QP no longer ready and gives the
    // time of that read's response. After a reset the QP may read reset
    // already, its drain finished.
    task wait_not_ready(input string what, input int e, input int qpn, input bit reset, output realtime moment);
      int state = QP_STATE_READY;
      int status;
      moment = 0;
      for (int waited = 0; waited < 200000; waited++) begin
        hosts[e].qp_state(qpn, state, status);
        if (state == QP_STATE_DRAINING || state == QP_STATE_ERROR || (reset && state == QP_STATE_RESET)) begin
          moment = hosts[e].axil.last_read_time;
          $display("[%0t] %s: QP_STAT of QP %0d reads state %0d, response at %0t", $time, what, qpn, state, moment);
          return;
        end
        @(tick);
      end
      tb_error($sformatf("%s: QP %0d of engine %0d still ready", what, qpn, e));
    endtask

    // Polls QP_STAT until the QP reaches the state that ends its drain and
    // gives the time of that read's response. The drain waits for a frame of
    // the QP that holds the paused stream, so it may end only after the pause.
    task wait_drained(input int e, input int qpn, input int target, input int limit, inout realtime done);
      int state = QP_STATE_DRAINING;
      int status;
      for (int waited = 0; waited < limit && done == 0; waited += 64) begin
        repeat (64) @(tick);
        host_qp_state(e, qpn, state, status);
        if (state == target) done = hosts[e].axil.last_read_time;
      end
    endtask

    // The pause ends, and the frames of the QP that started after the read
    // that showed it no longer ready are counted. One frame may be among them,
    // and only one whose first beat was already offered before that read,
    // because a stream source cannot take back a valid beat. No frame of the
    // QP may start after the read that shows its drain ended. How many frames
    // were dropped depends on how far the generator's reads and framer had
    // got with the QP when it left ready (read latency, staging and the
    // resends a timeout added), which the model does not follow, so
    // TX_NOT_READY is only held to at least one where more frames wait than
    // the one at the head of the stream.
    task check_not_ready_sends(input string what, input nv_tb_qp_tx_watch watch, input realtime moment,
                               input int qpn, input int target, input bit expect_drops);
      int unsigned counts[NUM_COUNTERS];
      int unsigned sent;
      int late;
      int held;
      int after_drain;
      realtime done = 0;
      wait_drained(0, qpn, target, 20000, done);
      links[0].tx_paused = 0;
      wait_drained(0, qpn, target, 20000, done);
      repeat (3000) @(tick);
      hosts[0].read_counters(counts);
      sent = counts[counter_index("TX_DATA_PKTS")] + counts[counter_index("TX_RETX_PKTS")] +
             counts[counter_index("TX_ACK_PKTS")];
      late = watch.after(moment);
      held = watch.offered_before(moment);
      after_drain = (done == 0) ? 0 : watch.after(done);
      $display("figure: %s frames of the QP started: %0d in all, %0d after the QP_STAT read that showed it no longer ready (%0d offered before it), %0d after the read that showed its drain ended; TX_NOT_READY %0d; TX_DATA_PKTS + TX_RETX_PKTS + TX_ACK_PKTS %0d, link frames %0d",
               what, watch.starts.size(), late, held, after_drain, counts[counter_index("TX_NOT_READY")], sent,
               links[0].frames);
      if (late > 1 || late != held)
        tb_error($sformatf("%s: %0d frames of the QP started on A's transmit stream after the QP_STAT read at %0t that showed it no longer ready, %0d of them offered since before that read; at most that one frame may",
                           what, late, moment, held));
      if (done == 0)
        tb_error($sformatf("%s: the drain of the QP did not end after the pause", what));
      else if (after_drain != 0)
        tb_error($sformatf("%s: %0d frames of the QP started after the QP_STAT read at %0t that showed its drain ended",
                           what, after_drain, done));
      if (expect_drops && counts[counter_index("TX_NOT_READY")] == 0)
        tb_error($sformatf("%s: TX_NOT_READY is 0, but frames of the QP were held by the pause", what));
      if (sent != links[0].frames)
        tb_error($sformatf("%s: TX_DATA_PKTS + TX_RETX_PKTS + TX_ACK_PKTS is %0d, the link saw %0d frames", what, sent,
                           links[0].frames));
    endtask

    // RETRY LIMIT DURING A PAUSE
    // Every data frame of the QP is lost on the link, and the pause starts
    // once they have all left. The first timeout stages a resend behind the
    // pause and the second passes the retry limit of one. The resend, offered
    // at the head of the stream, is the one frame that may still start.
    task pause_retry_limit(input int qpn_a, input int qpn_b);
      nv_tb_silence_filter filter = new(qpn_b);
      nv_tb_qp_tx_watch watch = new(qpn_b, IP_B);
      realtime moment;
      int unsigned requests;
      int unsigned later_requests;
      string what = "tx_pause_timeout retry limit";
      open_pair(qpn_a, qpn_b, 12, 24'h00D000, 24'h00C000);
      for (int m = 0; m < 4; m++) recv(1, qpn_b, 4096);
      settle();
      set_filter(filter);
      links[0].watches.push_back(watch);
      model.expect_drain(0, qpn_a, ST_RETRY_EXCEEDED);
      for (int m = 0; m < 4; m++) send(0, qpn_a, 4096);
      while (filter.dropped < 4) @(tick);
      links[0].tx_paused = 1;
      read_counter(0, "PP_RETX_REQ", requests);
      wait_not_ready(what, 0, qpn_a, 0, moment);
      read_counter(0, "PP_RETX_REQ", later_requests);
      if (later_requests == requests)
        tb_error($sformatf("%s: no resend was requested during the pause, so none was held", what));
      check_not_ready_sends(what, watch, moment, qpn_a, QP_STATE_ERROR, 0);
      wait_qp_state(0, qpn_a, QP_STATE_ERROR);
      expect_qp_state(0, qpn_a, QP_STATE_ERROR, ST_RETRY_EXCEEDED);
      host_qp_reset(1, qpn_b);
      wait_idle(what);
      set_filter(null);
    endtask

    // RESET DURING A PAUSE
    // A full window of sends waits behind the pause when the QP is reset.
    task test_tx_pause_reset();
      nv_tb_qp_tx_watch watch;
      realtime moment;
      int qpn_a = qp_number(74);
      int qpn_b = qp_number(75);
      string what = "tx_pause_reset";
      watch = new(qpn_b, IP_B);
      check_packet_count = 0;
      host_cq_setup(0, 0, 8);
      host_cq_setup(1, 0, 8);
      open_pair(qpn_a, qpn_b, 12, 24'h00B000, 24'h00A000);
      for (int m = 0; m < 16; m++) recv(1, qpn_b, 65536);
      settle();
      links[0].watches.push_back(watch);
      links[0].tx_paused = 1;
      for (int m = 0; m < 16; m++) send(0, qpn_a, 65536);
      repeat (2000) @(tick);
      host_qp_reset(0, qpn_a);
      wait_not_ready(what, 0, qpn_a, 1, moment);
      check_not_ready_sends(what, watch, moment, qpn_a, QP_STATE_RESET, 1);
      wait_qp_state(0, qpn_a, QP_STATE_RESET);
      if (links[0].data_frames >= model.packets_expected[0])
        tb_error($sformatf("%s: all %0d packets left, so none was held by the pause", what, links[0].data_frames));
      host_qp_reset(1, qpn_b);
      wait_idle(what);
    endtask

    // ENQUEUE BESIDE THE LAST DEQUEUE
    // Counterexample of the dispatch model: an event entered in the cycle
    // where the QP's last event is dequeued. Replayed ACKs reach one QP at
    // every spacing from 1 to 16 cycles, and every event entered must be
    // processed.
    task test_event_spacing();
      nv_tb_flood_filter filter = new;
      int unsigned start_counts[NUM_COUNTERS];
      int unsigned end_counts[NUM_COUNTERS];
      int injected = 0;
      int entered;
      int processed;
      host_cq_setup(0, 0, 8);
      host_cq_setup(1, 0, 8);
      open_pair(80, 81, 12, 24'h0A0000, 24'h0B0000);
      filter.ack_qpn = 80;
      set_filter(filter);
      recv(1, 81, 4096);
      settle();
      send(0, 80, 4096);
      wait_qp_idle(0, 80);
      wait_qp_idle(1, 81);
      repeat (500) @(tick);
      if (!filter.captured) tb_error("event_spacing: no ACK to replay was seen");
      else begin
        hosts[0].read_counters(start_counts);
        for (int spacing = 1; spacing <= 16; spacing++)
          for (int i = 0; i < 48; i++) begin
            links[1].inject(filter.ack, 0);
            injected++;
            repeat (spacing + (i % 3 == 2 ? 1 : 0)) @(tick);
          end
        repeat (2000) @(tick);
        hosts[0].read_counters(end_counts);
        entered = end_counts[counter_index("EV_ENQUEUED")] - start_counts[counter_index("EV_ENQUEUED")];
        processed = end_counts[counter_index("PP_EVENTS")] - start_counts[counter_index("PP_EVENTS")];
        $display("figure: event_spacing %0d ACKs replayed, %0d events entered, %0d processed", injected, entered,
                 processed);
        if (entered != injected || processed != injected)
          tb_error($sformatf("event_spacing: %0d ACKs replayed, %0d events entered and %0d processed", injected,
                             entered, processed));
      end

      // The QP still carries traffic both ways
      exchange(80, 81, 2, 20000);
      wait_idle("event_spacing");
      check_event_balance = 1;
    endtask

    virtual task run_test();
      case (test_name)
        "timeout_ack_race":  test_timeout_ack_race();
        "late_duplicate":    test_late_duplicate();
        "timer_full_buffer": test_timer_full_buffer();
        "timer_burst_full_buffer": test_timer_burst_full_buffer();
        "skipped_complete":  test_skipped_complete();
        "retry_in_flight":   test_retry_in_flight();
        "burst_full_window": test_burst_full_window();
        "burst_psn_wrap":    test_burst_psn_wrap();
        "burst_tail_ack":    test_burst_tail_ack();
        "tx_pause_timeout":  test_tx_pause_timeout();
        "tx_pause_reset":    test_tx_pause_reset();
        "event_spacing":     test_event_spacing();
        default:             super.run_test();
      endcase
      check_corners();
    endtask

    // CORNER CASES REACHED
    // The cover module of each engine counts every corner case. A corner test
    // fails when its case was not reached, and also when the counts cannot be
    // trusted: no cover module bound, or none saw the events the case rests on.
    function void expect_corner(input nv_tb_case_e which, input nv_tb_seen_e base);
      $display("figure: %s corner case '%s' reached %0d times (%0d cover modules, base events %0d)", test_name,
               case_name(which), hits[which], probes, seen[base]);
      if (probes != 2) tb_error($sformatf("%s: %0d cover modules are bound, expected one an engine", test_name, probes));
      else if (seen[base] == 0)
        tb_error($sformatf("%s: the cover modules saw none of the events that '%s' rests on", test_name,
                           case_name(which)));
      else if (hits[which] == 0)
        tb_error($sformatf("%s: the corner case '%s' was not reached", test_name, case_name(which)));
    endfunction

    function void check_corners();
      case (test_name)
        "event_spacing": begin
          $display("figure: event_spacing notice beside a return of its QP %0d times with ret_last set, %0d with it clear",
                   hits[CASE_NEW_AND_RETURN_LAST], hits[CASE_NEW_AND_RETURN_NOT_LAST]);
          if (hits[CASE_NEW_AND_RETURN_LAST] == 0) expect_corner(CASE_NEW_AND_RETURN_NOT_LAST, SEEN_NOTICE_OR_RETURN);
          else expect_corner(CASE_NEW_AND_RETURN_LAST, SEEN_NOTICE_OR_RETURN);
        end
        "timeout_ack_race": begin
          $display("figure: timeout_ack_race expiry beside the emptying ACK %0d times at the event buffer, %0d times at S2",
                   hits[CASE_TIMEOUT_AT_BUFFER], hits[CASE_TIMEOUT_AT_PIPELINE]);
          if (hits[CASE_TIMEOUT_AT_BUFFER] == 0) expect_corner(CASE_TIMEOUT_AT_PIPELINE, SEEN_EMPTYING_ACK);
          else expect_corner(CASE_TIMEOUT_AT_BUFFER, SEEN_EMPTYING_ACK);
          if (seen[SEEN_EXPIRY] == 0) tb_error("timeout_ack_race: the cover modules saw no expiry");
        end
        "timer_full_buffer", "timer_burst_full_buffer": begin
          expect_corner(CASE_TIMER_TAKEN_FULL, SEEN_NETWORK_ROOM_GONE);
        end
        "psn_wrap", "burst_psn_wrap": begin
          expect_corner(CASE_SENDER_WRAP, SEEN_ACK_AT_S2);
          expect_corner(CASE_RECEIVER_WRAP, SEEN_PACKET);
        end
        "late_duplicate": begin
          expect_corner(CASE_DUPLICATE_AFTER_COMPLETION, SEEN_DUPLICATE);
        end
        default: ;
      endcase
    endfunction

    // Events entered and processed match once the engine is quiet
    virtual task check_engine(input int e, input int unsigned counters[NUM_COUNTERS]);
      if (check_event_balance &&
          counters[counter_index("EV_ENQUEUED")] != counters[counter_index("PP_EVENTS")])
        tb_error($sformatf("engine %0d entered %0d events and processed %0d", e,
                           counters[counter_index("EV_ENQUEUED")], counters[counter_index("PP_EVENTS")]));
      super.check_engine(e, counters);
    endtask
  endclass

endpackage
