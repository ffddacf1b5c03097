// Top-level tests of one hot QP, judged on the model and on the ACK stream
package nv_tb_hot_pkg;
  import nv_tb_pkg::*;
  import nv_tb_model_pkg::*;
  import nv_tb_host_pkg::*;
  import nv_tb_link_pkg::*;
  import nv_tb_tests_pkg::*;
  import nv_tb_directed_pkg::*;
  import nv_tb_errors_pkg::*;
  import nv_tb_recovery_pkg::*;
  import nv_tb_scale_pkg::*;
  import nv_tb_rx_rate_pkg::*;

  localparam int HOT_SERVICE_CYCLES = 12;    // hot-QP service requirement
  localparam int PARSER_CYCLES = 6;          // last beat to data header
  localparam int EVENT_READ_CYCLES = 2;      // dequeue to the event
  localparam int PIPELINE_CYCLES = 4;
  localparam int FRAMER_BEATS = 5;           // held chunk to the TX port
  localparam int UNSTATED_CYCLES = 64;       // placement, marker and enqueue

  // ACK fields of frames from the engines, which send no VLAN tag and IHL 5
  localparam int ACK_CUMULATIVE = 47;
  localparam int ACK_CONFIRMED = 50;
  localparam int ACK_HIGHEST = 55;
  localparam int ACK_SACK = 58;
  localparam int DATA_MSN = 50;

  localparam int CQE_WRITE_ID = 'h30;
  localparam int QUIET_CPL_CYCLES = 2000;    // receive completion bound of a QP at rest
  localparam int QUIET_CPL_WRITE_LATENCY = 24;

  // a is before b modulo 2^24
  function automatic bit psn_before(logic [23:0] a, logic [23:0] b);
    logic [23:0] difference = a - b;
    return difference[23];
  endfunction

  // What the receiver of one connection last said on the wire
  class nv_tb_ack_state;
    bit              seen;
    logic [23:0]     cumulative;
    logic [15:0]     confirmed;
    logic [23:0]     highest;
    logic [63:0]     sack;
    int              confirmed_total;     // message count without the 16-bit wrap
    longint unsigned acks;
    longint unsigned arrival[int];        // release of each message's last packet, quiet QPs only
    longint unsigned latency[$];
    longint unsigned posted[int];         // doorbell of each quiet message
    longint unsigned send_latency[$];     // doorbell to its last packet leaving the sender
  endclass

  // ACK STREAM CHECK
  // Sees every frame as it leaves its engine. Each ACK is a snapshot of the
  // receiver's state, so successive ACKs of one connection never go back,
  // every SACKed PSN is at most the highest PSN, and a confirmed message has
  // every payload byte in the receiver's memory already. With pace set,
  // frames are released into the peer no faster than the 200 Gb/s wire.
  class nv_tb_ack_watch extends nv_tb_link_filter;
    bit              pace = 1;
    real             wire_free[2];
    nv_tb_ack_state  state[int];          // key receiving engine * 65536 + sender's QPN
    bit              quiet[int];          // receiving engine * 65536 + QPN, latency measured
    nv_tb_progress   offered[2];          // data payload into each engine
    longint unsigned errors;

    function nv_tb_ack_state find(int receiver, int sender_qpn);
      int key = receiver * 65536 + sender_qpn;
      if (!state.exists(key)) state[key] = new;
      return state[key];
    endfunction

    function void fail(string message);
      errors++;
      if (errors <= 20) tb_error(message);
    endfunction

    virtual function int judge(int src, const ref byte unsigned bytes[$], input bit is_data, input bit is_ack,
                               input int dest_qpn, input int psn);
      longint unsigned due = cycle + get_link(src).latency;
      longint unsigned release_cycle = due;
      if (pace) begin
        real at = wire_free[src] > real'(due) ? wire_free[src] : real'(due);
        release_cycle = longint'($ceil(at));
        wire_free[src] = at + wire_cycles(bytes.size());
      end
      if (is_data) data_frame(src, bytes, dest_qpn, release_cycle);
      if (is_ack) ack_frame(src, bytes, dest_qpn);
      return int'(release_cycle - due);
    endfunction

    function void data_frame(int src, const ref byte unsigned bytes[$], input int dest_qpn,
                             input longint unsigned release_cycle);
      int key = (1 - src) * 65536 + dest_qpn;
      nv_tb_qp receiver = get_model().find(1 - src, dest_qpn);
      nv_tb_ack_state s;
      if (offered[1 - src] != null) void'(offered[1 - src].add(bytes.size() - DATA_HEADER_BYTES));
      if (!quiet.exists(key) || receiver == null) return;
      s = find(1 - src, receiver.peer_qpn);
      if (bytes[42] == OP_ONLY || bytes[42] == OP_LAST) begin
        int msn = int'(get_be(bytes, DATA_MSN, 2));
        if (!s.arrival.exists(msn)) s.arrival[msn] = release_cycle;
        if (s.posted.exists(msn)) begin
          s.send_latency.push_back(cycle - s.posted[msn]);
          s.posted.delete(msn);
        end
      end
    endfunction

    function void ack_frame(int src, const ref byte unsigned bytes[$], input int sender_qpn);
      nv_tb_model m = get_model();
      nv_tb_qp sender = m.find(1 - src, sender_qpn);
      nv_tb_qp receiver;
      nv_tb_ack_state s;
      logic [23:0] cumulative = get_be(bytes, ACK_CUMULATIVE, 3);
      logic [15:0] confirmed = get_be(bytes, ACK_CONFIRMED, 2);
      logic [23:0] highest = get_be(bytes, ACK_HIGHEST, 3);
      logic [63:0] sack = get_be(bytes, ACK_SACK, 8);
      string where;
      int total;
      if (sender == null || !sender.opened) return;
      receiver = m.find(src, sender.peer_qpn);
      if (receiver == null) return;
      s = find(src, sender_qpn);
      s.acks++;
      where = $sformatf("ACK %0d of engine %0d QP %0d (cumulative %06h, confirmed %0d, highest %06h, SACK %016h)",
                        s.acks, src, receiver.qpn, cumulative, confirmed, highest, sack);

      // Every field against the previous ACK
      if (s.seen) begin
        if (psn_before(cumulative, s.cumulative))
          fail($sformatf("%s: cumulative PSN went back from %06h", where, s.cumulative));
        if (confirmed != s.confirmed && (confirmed - s.confirmed) >= 16'h8000)
          fail($sformatf("%s: confirmed count went back from %0d", where, s.confirmed));
        if (psn_before(highest, s.highest))
          fail($sformatf("%s: highest PSN went back from %06h", where, s.highest));
        for (int j = 0; j < 64; j++)
          if (s.sack[j]) begin
            logic [23:0] arrived = psn_add(s.cumulative, 1 + j);
            logic [23:0] distance = arrived - cumulative - 24'd1;
            if (!psn_before(arrived, cumulative) && distance < 64 && !sack[distance])
              fail($sformatf("%s: PSN %06h was SACKed by the previous ACK and is missing now", where, arrived));
          end
      end

      // Inside the snapshot
      for (int j = 0; j < 64; j++)
        if (sack[j] && psn_before(highest, psn_add(cumulative, 1 + j)))
          fail($sformatf("%s: SACKs PSN %06h above the highest PSN", where, psn_add(cumulative, 1 + j)));
      total = s.confirmed_total + int'(confirmed - (s.seen ? s.confirmed : 16'd0));
      if (total > sender.messages.size()) begin
        fail($sformatf("%s: confirms %0d messages, %0d sent", where, total, sender.messages.size()));
        total = sender.messages.size();
      end
      for (int k = s.confirmed_total; k < total; k++) begin
        nv_tb_message message = sender.messages[k];
        logic [23:0] last_psn = psn_add(message.first_psn, message.packets - 1);
        if (!psn_before(last_psn, cumulative))
          fail($sformatf("%s: confirms message %0d, whose last PSN %06h has not arrived", where, k, last_psn));
        if (k >= receiver.rq_all.size())
          fail($sformatf("%s: confirms message %0d, with no receive entry posted", where, k));
        else check_placed(where, k, receiver.rq_all[k], sender, message);
        if (s.arrival.exists(k & 16'hFFFF)) begin
          s.latency.push_back(cycle - s.arrival[k & 16'hFFFF]);
          s.arrival.delete(k & 16'hFFFF);
        end
      end
      s.seen = 1;
      s.cumulative = cumulative;
      s.confirmed = confirmed;
      s.highest = highest;
      s.sack = sack;
      s.confirmed_total = total;
    endfunction

    // The receiver's memory applies a write at its response, so a byte that
    // differs is a write not yet answered
    function void check_placed(string where, int k, nv_tb_recv_entry entry, nv_tb_qp sender, nv_tb_message message);
      nv_tb_store dst = get_store(1 - sender.engine);
      nv_tb_store src = get_store(sender.engine);
      longint unsigned missing = 0;
      longint unsigned first = 0;
      if (message.length > entry.length) return;
      for (longint unsigned i = 0; i < message.length; i++)
        if (dst.read_byte(entry.addr + i) != src.read_byte(message.addr + i)) begin
          if (missing == 0) first = i;
          missing++;
        end
      if (missing != 0)
        fail($sformatf("%s: confirms message %0d with %0d of its %0d bytes not in memory (first at offset %0d)",
                       where, k, missing, message.length, first));
    endfunction
  endclass

  // RECEIVE COMPLETION TIMES
  // The last beat of each quiet QP's frame on B's receive stream, the first
  // beat of every hot frame, and the answered write of each quiet QP's
  // receive completion in B's memory, in cycles
  class nv_tb_cpl_timer extends nv_tb_write_listener;
    int              hot_qpn;
    bit              quiet[int];
    longint unsigned frame_end[int];    // by quiet QPN
    longint unsigned written[int];
    longint unsigned hot_start;         // first beat of the latest hot frame

    virtual function void response(int engine, nv_tb_burst_t burst, logic [1:0] resp);
      nv_tb_cqe_t cqes[$];
      if (engine != 1 || burst.id != CQE_WRITE_ID || resp != 2'b00) return;
      burst_cqes(burst, cqes);
      foreach (cqes[i]) begin
        int qpn = int'(cqes[i].qpn);
        if (cqes[i].recv && quiet.exists(qpn) && !written.exists(qpn)) written[qpn] = cycle;
      end
    endfunction

    function void rx_first(const ref byte unsigned bytes[$]);
      if (get_be(bytes, 43, 3) == hot_qpn) hot_start = cycle;
    endfunction

    function void rx_last(const ref byte unsigned bytes[$]);
      int qpn = int'(get_be(bytes, 43, 3));
      if (quiet.exists(qpn) && !frame_end.exists(qpn)) frame_end[qpn] = cycle;
    endfunction
  endclass

  // Hands B's receive stream to the timer
  class nv_tb_stream_watch_hook extends nv_tb_stream_watch;
    nv_tb_cpl_timer timer;

    virtual function void rx_first(int src, const ref byte unsigned bytes[$]);
      if (src == 0) timer.rx_first(bytes);
    endfunction

    virtual function void rx_last(int src, const ref byte unsigned bytes[$]);
      if (src == 0) timer.rx_last(bytes);
    endfunction
  endclass

  class nv_tb_hot extends nv_tb_rx_rate;
    nv_tb_ack_watch watch;
    int hot_messages = 32;

    function new();
      super.new();
      void'($value$plusargs("HOT_MESSAGES=%d", hot_messages));
    endfunction

    // Starts the ACK check and the pacing on both directions
    function void start_watch();
      watch = new;
      void'($value$plusargs("HOT_PACE=%d", watch.pace));
      set_filter(watch);
    endfunction

    // Frames dropped for want of an event credit or of frame FIFO room
    function int unsigned resource_drops(const ref int unsigned later[NUM_COUNTERS],
                                         const ref int unsigned earlier[NUM_COUNTERS], output string text);
      int unsigned no_credit = delta(later, earlier, "RX_NO_CREDIT");
      int unsigned fifo_full = delta(later, earlier, "RX_FIFO_FULL");
      text = $sformatf("RX_NO_CREDIT %0d, RX_FIFO_FULL %0d", no_credit, fifo_full);
      return no_credit + fifo_full;
    endfunction

    // Every message of the connection confirmed on the wire, and completed
    // OK exactly once at the sender unless the sender is the model
    function void check_connection(string name, int sender_engine, int sender_qpn, bit report = 1, bit sends = 1);
      nv_tb_qp sender = model.find(sender_engine, sender_qpn);
      nv_tb_ack_state s = watch.find(1 - sender_engine, sender_qpn);
      int messages = sender.messages.size();
      int done = 0;
      if (report) $display("figure: %s QP %0d of engine %0d to QP %0d: %0d messages, %0d packets, %0d ACK frames (%0.2f packets an ACK)",
               name, sender_qpn, sender_engine, sender.peer_qpn, messages, psn_distance(sender), s.acks,
               s.acks == 0 ? 0.0 : real'(psn_distance(sender)) / real'(s.acks));
      if (s.acks == 0) tb_error($sformatf("%s: no ACK seen for QP %0d of engine %0d", name, sender_qpn, sender_engine));
      else begin
        if (s.confirmed_total != messages)
          tb_error($sformatf("%s: the last ACK for QP %0d confirms %0d of %0d messages", name, sender_qpn,
                             s.confirmed_total, messages));
        if (s.cumulative != sender.next_psn)
          tb_error($sformatf("%s: the last ACK for QP %0d has cumulative PSN %06h, the sender ends at %06h", name,
                             sender_qpn, s.cumulative, sender.next_psn));
      end
      if (!sends) return;
      foreach (sender.messages[k]) done += sender.messages[k].send_done;
      if (sender.send_done != messages || done != messages)
        tb_error($sformatf("%s: QP %0d of engine %0d completed %0d sends, %0d of its messages OK, for %0d messages",
                           name, sender_qpn, sender_engine, sender.send_done, done, messages));
    endfunction

    function longint unsigned psn_distance(nv_tb_qp sender);
      return longint'(24'(sender.next_psn - sender.sq_psn));
    endfunction

    // A first PSN that the hot QP's packets carry across the 24-bit wrap
    function logic [23:0] near_wrap();
      return 24'hFFFFFF - 24'($urandom % 2048);
    endfunction

    function void check_watch(string name);
      if (watch.errors > 20) tb_error($sformatf("%s: %0d ACK errors in all", name, watch.errors));
    endfunction

    // ONE HOT QP RECEIVING
    // A sends 64 KB messages on one QP to B at the given MTU, paced to the
    // wire, with the link's faults from the plusargs. B must drop no frame for
    // want of a credit or of FIFO room.
    task test_hot_receive(input int mtu_log);
      int unsigned earlier[NUM_COUNTERS];
      int unsigned later[NUM_COUNTERS];
      int unsigned drops;
      string drop_text;
      string name = $sformatf("hot_receive at %0d B MTU", 1 << mtu_log);
      int qpn_a = 7;
      int qpn_b = qp_number(1500);
      start_watch();
      watch.offered[1] = new(longint'(hot_messages) * 65536);
      host_cq_setup(0, 0, 10);
      host_cq_setup(1, 0, 10);
      open_pair(qpn_a, qpn_b, mtu_log, near_wrap(), $urandom, 0, 0, 6);
      post_recvs(1, qpn_b, hot_messages, 65536);
      settle();
      hosts[1].read_counters(earlier);
      post_sends(0, qpn_a, hot_messages, 65536, 65536);
      wait_idle(name);
      hosts[1].read_counters(later);
      drops = resource_drops(later, earlier, drop_text);
      $display("figure: %s, ACK_COALESCE %0d: offered to B %0.1f payload bits/cycle over %0d cycles; B drops: %s; %s",
               name, ack_coalesce, watch.offered[1].bits_per_cycle(), watch.offered[1].window(), drop_text,
               links[0].summary());
      check_connection(name, 0, qpn_a);
      check_watch(name);
      if (drops != 0) tb_error($sformatf("%s: B dropped %0d frames (%s)", name, drops, drop_text));
    endtask

    // ONE HOT QP BOTH WAYS
    // Both engines send 64 KB messages on one connection at once, so each
    // QP's ACK events and data events share its list.
    task test_hot_duplex(input int mtu_log);
      int unsigned earlier[2][NUM_COUNTERS];
      int unsigned later[2][NUM_COUNTERS];
      string name = $sformatf("hot_duplex at %0d B MTU", 1 << mtu_log);
      int qpn_a = qp_number(2100);
      int qpn_b = 33;
      start_watch();
      for (int e = 0; e < 2; e++) watch.offered[e] = new(longint'(hot_messages) * 65536);
      host_cq_setup(0, 0, 10);
      host_cq_setup(1, 0, 10);
      open_pair(qpn_a, qpn_b, mtu_log, near_wrap(), near_wrap(), 0, 0, 6);
      post_recvs(0, qpn_a, hot_messages, 65536);
      post_recvs(1, qpn_b, hot_messages, 65536);
      settle();
      for (int e = 0; e < 2; e++) hosts[e].read_counters(earlier[e]);
      fork
        post_sends(0, qpn_a, hot_messages, 65536, 65536);
        post_sends(1, qpn_b, hot_messages, 65536, 65536);
      join
      wait_idle(name);
      for (int e = 0; e < 2; e++) begin
        string drop_text;
        int unsigned drops;
        hosts[e].read_counters(later[e]);
        drops = resource_drops(later[e], earlier[e], drop_text);
        $display("figure: %s, engine %s offered %0.1f payload bits/cycle over %0d cycles; drops: %s", name,
                 e == 0 ? "A" : "B", watch.offered[e].bits_per_cycle(), watch.offered[e].window(), drop_text);
        if (drops != 0) tb_error($sformatf("%s: engine %0d dropped %0d frames (%s)", name, e, drops, drop_text));
      end
      check_connection(name, 0, qpn_a);
      check_connection(name, 1, qpn_b);
      check_watch(name);
    endtask

    // A HOT QP BESIDE QUIET ONES
    // The hot QP of test_hot_receive runs while 63 quiet QPs send messages
    // of 1 to 64 bytes, one every few dozen cycles. Each quiet message must
    // be confirmed by B within the bound below, counted from the release of
    // its frame into B to the ACK that confirms it leaving B. The frame waits
    // behind one hot frame, its write takes the memory's longest latency, and
    // each of the quiet QP's two events (RX_DATA, RX_COMPLETE) is served
    // within the hot-QP figure of 12 cycles. The specification gives no
    // latency for placement, the completion marker and the enqueue, so 64
    // cycles are allowed for them together.
    function int quiet_bound(int hot_mtu_log);
      int hot_beats = beats_of(DATA_HEADER_BYTES + (1 << hot_mtu_log));
      int write_latency = get_store(1).wr_lat_max;
      int frame_in = hot_beats + 1 + PARSER_CYCLES;
      int placed = UNSTATED_CYCLES + write_latency;
      int events = 2 * (HOT_SERVICE_CYCLES + EVENT_READ_CYCLES + PIPELINE_CYCLES);
      int ack_out = hot_beats + FRAMER_BEATS;
      return frame_in + placed + events + ack_out;
    endfunction

    task test_hot_quiet();
      int quiet_qps = 63;
      int per_qp = 8;
      int gap = 40;
      int hot_mtu_log = 8;
      int qpn_a = 1;
      int qpn_b = 2;
      int quiet_a[$];
      int quiet_b[$];
      int order[$];
      int bound;
      longint unsigned worst = 0;
      longint unsigned sum = 0;
      longint unsigned count = 0;
      longint unsigned over = 0;
      longint unsigned send_worst = 0;
      longint unsigned send_sum = 0;
      longint unsigned send_count = 0;
      string name = "hot_quiet";
      void'($value$plusargs("QUIET_QPS=%d", quiet_qps));
      void'($value$plusargs("QUIET_PER_QP=%d", per_qp));
      void'($value$plusargs("QUIET_GAP=%d", gap));
      void'($value$plusargs("HOT_MTU_LOG=%d", hot_mtu_log));
      start_watch();
      host_cq_setup(0, 0, 12);
      host_cq_setup(1, 0, 12);
      open_pair(qpn_a, qpn_b, hot_mtu_log, $urandom, $urandom, 0, 0, 6);
      for (int i = 0; i < quiet_qps; i++) begin
        quiet_a.push_back(qp_number(100 + i));
        quiet_b.push_back(qp_number(300 + i));
        open_pair(quiet_a[i], quiet_b[i], 12, $urandom, $urandom, 0, 0, 4);
        watch.quiet[65536 + quiet_b[i]] = 1;
        for (int m = 0; m < per_qp; m++) order.push_back(i);
      end
      post_recvs(1, qpn_b, hot_messages, 65536);
      foreach (quiet_b[i]) post_recvs(1, quiet_b[i], per_qp, 64);
      settle();
      bound = quiet_bound(hot_mtu_log);
      order.shuffle();
      fork
        post_sends(0, qpn_a, hot_messages, 65536, 65536);
        begin
          // Quiet messages start once the hot QP is under way
          repeat (2000) @(tick);
          foreach (order[i]) begin
            nv_tb_qp sender = model.find(0, quiet_a[order[i]]);
            nv_tb_ack_state s = watch.find(1, quiet_a[order[i]]);
            post_sends(0, quiet_a[order[i]], 1, 1, 64);
            s.posted[(sender.messages.size() - 1) & 16'hFFFF] = cycle;
            repeat (rand_range(gap / 2, gap * 3 / 2)) @(tick);
          end
        end
      join
      wait_idle(name);

      foreach (quiet_b[i]) begin
        nv_tb_ack_state s = watch.find(1, quiet_a[i]);
        if (s.latency.size() != per_qp)
          tb_error($sformatf("%s: quiet QP %0d of B has %0d of its %0d messages timed", name, quiet_b[i],
                             s.latency.size(), per_qp));
        foreach (s.latency[j]) begin
          if (s.latency[j] > worst) worst = s.latency[j];
          if (s.latency[j] > bound) over++;
          sum += s.latency[j];
          count++;
        end
        foreach (s.send_latency[j]) begin
          if (s.send_latency[j] > send_worst) send_worst = s.send_latency[j];
          send_sum += s.send_latency[j];
          send_count++;
        end
      end
      $display("figure: %s, quiet messages from A's doorbell to their frame leaving A: mean %0.1f, worst %0d cycles over %0d messages (no bound: new data leaves in the order of its reads)",
               name, send_count == 0 ? 0.0 : real'(send_sum) / real'(send_count), send_worst, send_count);
      if (send_count != count)
        tb_error($sformatf("%s: %0d quiet frames timed from their doorbell, %0d confirmations timed", name, send_count,
                           count));
      $display("figure: %s, hot QP at %0d B MTU, %0d quiet QPs with %0d messages each: frame into B to confirming ACK mean %0.1f, worst %0d cycles, bound %0d; %0d over",
               name, 1 << hot_mtu_log, quiet_qps, per_qp, count == 0 ? 0.0 : real'(sum) / real'(count), worst, bound,
               over);
      if (over != 0)
        tb_error($sformatf("%s: %0d quiet messages were confirmed later than %0d cycles after their frame (worst %0d)",
                           name, over, bound, worst));
      check_connection(name, 0, qpn_a);
      foreach (quiet_a[i]) check_connection(name, 0, quiet_a[i], 0);
      check_watch(name);
    endtask

    // ONE HOT QP AT LINE RATE FROM THE MODEL
    // The 64 KB messages of the receive rate test, at the wire rate the
    // engine cannot send at MTU 256, on one QP of B with B's ACKs checked.
    task test_hot_injected(input int mtu_log);
      string name = $sformatf("hot_injected at %0d B MTU", 1 << mtu_log);
      start_watch();
      watch.pace = 0;
      test_rx_line_rate(mtu_log);
      foreach (rx_qpn[i]) check_connection(name, 0, peer_qpn[rx_qpn[i]], 1, 0);
      check_watch(name);
    endtask

    // QUIET COMPLETIONS BESIDE A HOT QP
    // One QP of B takes 64 KB messages at MTU 256 at the wire rate while 16
    // other QPs each take one single-packet message. Quiet message q follows
    // the last frame of hot message q within two frames, when the hot QP's
    // own RX_COMPLETE is most likely held behind its RX_DATA. Every quiet
    // receive completion must be written within 2,000 cycles of the last
    // beat of its frame, and so while the hot QP is still receiving: two
    // more hot messages take about 2,200 cycles. The bound holds at host
    // write latencies of at most 24 cycles, with the ring and the event
    // buffer not full.
    task test_hot_cpl_latency();
      nv_tb_cpl_timer timer = new;
      nv_tb_stream_watch_hook hook = new;
      nv_tb_rx_frame hot[$];
      nv_tb_rx_frame quiet[$];
      nv_tb_rx_frame frames[$];
      int unsigned earlier[NUM_COUNTERS];
      int unsigned later[NUM_COUNTERS];
      int unsigned drops;
      string drop_text;
      int quiet_qps = 16;
      int hot_b = qp_number(40);
      int hot_a = qp_number(41);
      int quiet_b[$];
      longint unsigned worst = 0;
      longint unsigned sum = 0;
      int timed = 0;
      int over = 0;
      int before_end = 0;
      string name = "hot_cpl_latency";
      void'($value$plusargs("QUIET_QPS=%d", quiet_qps));
      if (hot_messages < quiet_qps + 2)
        tb_error($sformatf("%s: %0d hot messages, at least %0d needed for %0d quiet QPs", name, hot_messages,
                           quiet_qps + 2, quiet_qps));
      if (get_store(1).wr_lat_max > QUIET_CPL_WRITE_LATENCY || get_store(1).ready_pct < 100 ||
          get_store(1).valid_pct < 100)
        tb_error($sformatf("%s: B's memory answers writes in up to %0d cycles with %0d%% ready and %0d%% valid, the bound needs at most %0d cycles at 100%%",
                           name, get_store(1).wr_lat_max, get_store(1).ready_pct, get_store(1).valid_pct,
                           QUIET_CPL_WRITE_LATENCY));
      start_watch();
      watch.pace = 0;
      hook.timer = timer;
      timer.hot_qpn = hot_b;
      write_listeners.push_back(timer);
      links[0].watches.push_back(hook);

      // The hot QP's messages, then one message for each quiet QP
      host_cq_setup(1, 0, 10);
      open_receiver(hot_b, hot_a, 8, 6, 0);
      for (int m = 0; m < hot_messages; m++) begin
        recv(1, hot_b, 65536);
        plan_message(hot, hot_b, add_message(hot_b, 65536));
      end
      for (int i = 0; i < quiet_qps; i++) begin
        quiet_b.push_back(qp_number(200 + i));
        open_receiver(quiet_b[i], qp_number(260 + i), 12, 2, 0);
        timer.quiet[quiet_b[i]] = 1;
        recv(1, quiet_b[i], 64);
        plan_message(quiet, quiet_b[i], add_message(quiet_b[i], rand_range(1, 64)));
      end

      // Hot messages take 256 frames each
      foreach (hot[i]) begin
        frames.push_back(hot[i]);
        foreach (quiet[q]) if (i == 256 * q + 255 + q % 3) frames.push_back(quiet[q]);
      end
      wait_fetch_quiet();
      read_engine(1, earlier);
      pace_line_rate(frames, cycle + 2 * INJECT_LEAD);
      offer(frames);
      wait_idle(name);
      repeat (500) @(tick);
      read_engine(1, later);
      drop_text = drop_line(later, earlier, drops);

      foreach (quiet_b[i]) begin
        int qpn = quiet_b[i];
        longint unsigned latency;
        if (!timer.frame_end.exists(qpn) || !timer.written.exists(qpn)) begin
          tb_error($sformatf("%s: quiet QP %0d of B has %s", name, qpn,
                             timer.frame_end.exists(qpn) ? "no receive completion written" : "no frame received"));
          continue;
        end
        latency = timer.written[qpn] - timer.frame_end[qpn];
        if (latency > worst) worst = latency;
        if (latency > QUIET_CPL_CYCLES) over++;
        if (timer.written[qpn] < timer.hot_start) before_end++;
        sum += latency;
        timed++;
      end
      $display("figure: %s, %0d hot 64 KB messages at 256 B MTU at the wire rate, %0d quiet QPs: last beat of the quiet frame to its receive completion written mean %0.1f, worst %0d cycles (bound %0d), %0d written before the last hot frame started; write latency %0d to %0d cycles; drops: %s",
               name, hot_messages, quiet_qps, timed == 0 ? 0.0 : real'(sum) / real'(timed), worst, QUIET_CPL_CYCLES,
               before_end, get_store(1).wr_lat_min, get_store(1).wr_lat_max, drop_text);
      if (late_frames != 0) tb_error($sformatf("%s: %0d frames left later than planned", name, late_frames));
      if (drops != 0) tb_error($sformatf("%s: %0d frames dropped (%s)", name, drops, drop_text));
      if (over != 0)
        tb_error($sformatf("%s: %0d quiet receive completions were written more than %0d cycles after their frame (worst %0d)",
                           name, over, QUIET_CPL_CYCLES, worst));
      if (before_end < quiet_qps)
        tb_error($sformatf("%s: %0d of %0d quiet receive completions were written before the hot QP's last frame started",
                           name, before_end, quiet_qps));
      check_connection(name, 0, hot_a, 1, 0);
      check_watch(name);
    endtask

    virtual task run_test();
      case (test_name)
        "hot_cpl_latency": test_hot_cpl_latency();
        "hot_injected_256": test_hot_injected(8);
        "hot_receive_256": test_hot_receive(8);
        "hot_receive_512": test_hot_receive(9);
        "hot_receive_1k":  test_hot_receive(10);
        "hot_duplex_256":  test_hot_duplex(8);
        "hot_quiet":       test_hot_quiet();
        default:           super.run_test();
      endcase
    endtask
  endclass

endpackage
