// Top-level tests of the confirmed count and of send buffer reuse
package nv_tb_confirm_pkg;
  import nv_tb_pkg::*;
  import nv_tb_model_pkg::*;
  import nv_tb_host_pkg::*;
  import nv_tb_link_pkg::*;
  import nv_tb_tests_pkg::*;
  import nv_tb_directed_pkg::*;
  import nv_tb_rx_rate_pkg::*;
  import nv_tb_hot_pkg::*;
  import nv_tb_completions_pkg::*;

  localparam int RESEND_READ_ID = 'h20;
  localparam int LAST_RESEND_READ_ID = 'h21;
  localparam int LAST_PAYLOAD_READ_ID = LAST_RESEND_READ_ID;

  longint unsigned guard_judged[2];       // OK send completions of each engine's guard
  longint unsigned guard_violations[2];

  // PAYLOAD READ WATCH
  // A read latency that the read tap also tells of the payload reads of every
  // host memory, IDs up to LAST_PAYLOAD_READ_ID only
  virtual class nv_tb_read_watch extends nv_tb_read_delay;
    virtual function void read_address(int engine, int id);
    endfunction

    virtual function void read_last(int engine, int id);
    endfunction

    virtual function void reset(int engine);
    endfunction
  endclass

  nv_tb_read_watch read_watches[$];

  function automatic void remove_read_watch(nv_tb_read_watch watch);
    foreach (read_watches[i])
      if (read_watches[i] == watch) begin
        read_watches.delete(i);
        return;
      end
  endfunction

  // One payload read burst of a sending engine
  class nv_tb_payload_read;
    int              id;
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned issued;
  endclass

  // SEND BUFFER GUARD
  // An OK send completion lets the host reuse the buffer, so when its
  // completion write is accepted no payload read of that buffer may be in
  // flight, and none may be issued later. A line that another send entry
  // still waiting for its OK completion also covers is not judged, because
  // the read may be that entry's.
  class nv_tb_send_guard extends nv_tb_write_listener;
    int                engine;
    nv_tb_payload_read outstanding[int][$];      // by ID, AR taken, last R not yet given
    nv_tb_payload_read snapshots[$][$];          // reads of each completion write since its AW
    bit                released[string];         // engine/wr_id of sends written OK
    string             released_line[longint unsigned];
    longint unsigned   completions_judged;
    longint unsigned   violations;

    function new(int engine);
      this.engine = engine;
    endfunction

    function void fail(string message);
      violations++;
      guard_violations[engine]++;
      if (violations <= 10) tb_error(message);
    endfunction

    function string key(longint unsigned wr_id);
      return $sformatf("%0d/%0h", engine, wr_id);
    endfunction

    // Another send entry of the engine, not yet written OK, covers the line
    function bit shared_line(longint unsigned line, longint unsigned wr_id);
      nv_tb_model m = get_model();
      foreach (m.qps[k]) begin
        nv_tb_qp qp = m.qps[k];
        if (qp.engine != engine) continue;
        foreach (qp.sq_pending[i]) begin
          nv_tb_send_entry entry = qp.sq_pending[i];
          if (entry.wr_id == wr_id || entry.length == 0 || released.exists(key(entry.wr_id))) continue;
          if (line >= entry.addr / LINE_BYTES && line <= (entry.addr + entry.length - 1) / LINE_BYTES) return 1;
        end
      end
      return 0;
    endfunction

    // The first line of [lo, hi) that the buffer owns alone, or -1
    function longint owned_overlap(longint unsigned lo, longint unsigned hi, nv_tb_send_entry entry);
      longint unsigned first = lo > entry.addr ? lo : entry.addr;
      longint unsigned last = hi < entry.addr + entry.length ? hi : entry.addr + entry.length;
      if (first >= last) return -1;
      for (longint unsigned line = first / LINE_BYTES; line <= (last - 1) / LINE_BYTES; line++)
        if (!shared_line(line, entry.wr_id)) return longint'(line);
      return -1;
    endfunction

    // READS
    function void read_address(int id, longint unsigned addr, int beats);
      nv_tb_payload_read r = new;
      r.id = id;
      r.lo = addr;
      r.hi = addr + LINE_BYTES * beats;
      r.issued = cycle;
      outstanding[id].push_back(r);
      foreach (snapshots[i]) snapshots[i].push_back(r);
      for (longint unsigned line = r.lo / LINE_BYTES; line < r.hi / LINE_BYTES; line++)
        if (released_line.exists(line) && !shared_line(line, 0)) begin
          fail($sformatf("send guard: engine %0d issued payload read ID 0x%0h at 0x%0h (%0d lines) into the buffer of %s, which completed OK already",
                         engine, id, addr, beats, released_line[line]));
          break;
        end
    endfunction

    function void read_last(int id);
      if (outstanding.exists(id) && outstanding[id].size() != 0) void'(outstanding[id].pop_front());
    endfunction

    function void completion_address();
      nv_tb_payload_read open[$];
      foreach (outstanding[id, i]) open.push_back(outstanding[id][i]);
      snapshots.push_back(open);
    endfunction

    // COMPLETION WRITES
    virtual function void response(int engine, nv_tb_burst_t burst, logic [1:0] resp);
      nv_tb_payload_read open[$];
      nv_tb_cqe_t cqes[$];
      if (engine != this.engine || burst.id != CQE_WRITE_ID) return;
      if (snapshots.size() == 0) return;
      open = snapshots.pop_front();
      if (resp != 2'b00) return;
      burst_cqes(burst, cqes);
      foreach (cqes[i])
        if (!cqes[i].recv && cqes[i].status == ST_OK) send_written(int'(cqes[i].qpn), 16'(cqes[i].index), open);
    endfunction

    function void send_written(int qpn, logic [15:0] index, const ref nv_tb_payload_read open[$]);
      nv_tb_qp qp = get_model().find(engine, qpn);
      nv_tb_send_entry entry;
      string name;
      if (qp == null) return;
      foreach (qp.sq_pending[i])
        if (qp.sq_pending[i].index == index && !released.exists(key(qp.sq_pending[i].wr_id))) begin
          entry = qp.sq_pending[i];
          break;
        end
      if (entry == null) return;
      completions_judged++;
      guard_judged[engine]++;
      name = $sformatf("QP %0d send index %0d (0x%0h, %0d bytes)", qpn, index, entry.addr, entry.length);
      foreach (open[i]) begin
        longint line = owned_overlap(open[i].lo, open[i].hi, entry);
        if (line >= 0) begin
          fail($sformatf("send guard: engine %0d wrote the OK completion of %s while payload read ID 0x%0h of line 0x%0h, issued at cycle %0d, had not given its last beat",
                         engine, name, open[i].id, line * LINE_BYTES, open[i].issued));
          break;
        end
      end
      released[key(entry.wr_id)] = 1;
      if (entry.length != 0)
        for (longint unsigned line = entry.addr / LINE_BYTES; line <= (entry.addr + entry.length - 1) / LINE_BYTES;
             line++)
          released_line[line] = name;
    endfunction

    virtual function void reset(int engine);
      if (engine != this.engine) return;
      outstanding.delete();
      snapshots.delete();
    endfunction
  endclass

  // CONFIRMED COUNT CASE
  // Counts ACKs that leave while the message right after the confirmed count
  // has arrived whole but its payload is not yet in memory, which is the
  // state in which a confirmed count one too high shows.
  class nv_tb_confirm_watch extends nv_tb_ack_watch;
    longint unsigned lagging;
    longint unsigned lagging_qp[int];

    virtual function int judge(int src, const ref byte unsigned bytes[$], input bit is_data, input bit is_ack,
                               input int dest_qpn, input int psn);
      int delay = super.judge(src, bytes, is_data, is_ack, dest_qpn, psn);
      if (is_ack) count_lagging(src, dest_qpn);
      return delay;
    endfunction

    function void count_lagging(int src, int sender_qpn);
      nv_tb_model m = get_model();
      nv_tb_qp sender = m.find(1 - src, sender_qpn);
      nv_tb_qp receiver;
      nv_tb_ack_state s;
      nv_tb_message message;
      nv_tb_recv_entry entry;
      nv_tb_store dst = get_store(src);
      nv_tb_store source = get_store(1 - src);
      if (sender == null || !sender.opened) return;
      receiver = m.find(src, sender.peer_qpn);
      s = find(src, sender_qpn);
      if (receiver == null || !s.seen || s.confirmed_total >= sender.messages.size()) return;
      if (s.confirmed_total >= receiver.rq_all.size()) return;
      message = sender.messages[s.confirmed_total];
      entry = receiver.rq_all[s.confirmed_total];
      if (message.length == 0 || message.length > entry.length) return;
      if (!psn_before(psn_add(message.first_psn, message.packets - 1), s.cumulative)) return;
      for (longint unsigned i = 0; i < message.length; i++)
        if (dst.read_byte(entry.addr + i) != source.read_byte(message.addr + i)) begin
          lagging++;
          lagging_qp[receiver.qpn] = lagging_qp.exists(receiver.qpn) ? lagging_qp[receiver.qpn] + 1 : 1;
          return;
        end
    endfunction
  endclass

  // PROBE HOLD
  // Holds every ACK to the sender that moves the confirmed count past the
  // round's base, and lets them reach the sender a few cycles after the
  // first resend read issued while every PSN was acknowledged.
  class nv_tb_probe_hold extends nv_tb_link_filter;
    int              sender_qpn;
    int              base_count;
    logic [23:0]     next_psn;
    bit              armed;
    bit              all_acked;
    int              held_acks;
    int              max_delay = 40;
    longint unsigned probe_reads;
    longint unsigned release_cycle;
    longint unsigned probe_cycle;

    function void arm(int count, logic [23:0] psn);
      base_count = count;
      next_psn = psn;
      armed = 1;
      all_acked = 0;
      held_acks = 0;
    endfunction

    virtual function int judge(int src, const ref byte unsigned bytes[$], input bit is_data, input bit is_ack,
                               input int dest_qpn, input int psn);
      if (src != 1 || !is_ack || dest_qpn != sender_qpn || !armed) return LINK_PASS;
      if (ack_count(bytes) != (base_count & 16'hFFFF)) begin
        held_acks++;
        return LINK_HOLD;
      end
      if (24'(field(bytes, TH + 5, 3)) == next_psn) all_acked = 1;
      return LINK_PASS;
    endfunction

    // A resend read while the held ACK waits: release it 0 to 40 cycles on
    function void read_address(int id);
      nv_tb_link_dir link = get_link(1);
      int delay;
      if (!armed || !all_acked || held_acks == 0 || id < RESEND_READ_ID || id > LAST_RESEND_READ_ID) return;
      probe_reads++;
      probe_cycle = cycle;
      delay = $urandom % (max_delay + 1);
      release_cycle = cycle + delay;
      foreach (link.held[i]) begin
        frame_t f = link.held[i];
        f.release_cycle = release_cycle;
        link.enqueue(f);
      end
      link.held.delete();
      armed = 0;
    endfunction
  endclass

  class nv_tb_probe_observer extends nv_tb_port_observer;
    nv_tb_probe_hold hold;

    virtual function void read_address(int engine, int id);
      if (engine == 0) hold.read_address(id);
    endfunction
  endclass

  class nv_tb_confirm extends nv_tb_completions;
    function new();
      super.new();
      if (test_name == "send_done_probe_read") probe_hold_timer();
    endfunction

    // Timer of the tests whose held ACK waits for the probe read
    function void probe_hold_timer();
      timer_defaults(16, 8 + $urandom % 23, 7);
    endfunction

    // Completion queues of both engines and a QP pair from A to B, with a
    // 4,096-byte receive on B for each round
    task open_round_pair(int qpn_a, int qpn_b, int rounds);
      host_cq_setup(0, 0, 8);
      host_cq_setup(1, 0, 8);
      open_pair(qpn_a, qpn_b, 12, $urandom, $urandom);
      post_recvs(1, qpn_b, rounds, 4096);
      settle();
    endtask

    // RECEIVE COUNT RACE
    // Two QPs of B take single-packet messages in turn from a peer that exists
    // in the model only. Three in four messages are empty and the others
    // carry 1 to 40 bytes, so markers of empty messages reach the tracking
    // FIFO's head while the write of the next message is still unanswered.
    // B's ACKs are checked by the ACK stream check.
    task test_confirm_count_race();
      nv_tb_confirm_watch confirm_watch = new;
      nv_tb_rx_frame frames[$];
      int messages = 160;
      int qpn[2];
      real at = 0.0;
      longint unsigned start;
      string name = "confirm_count_race";
      nv_tb_store store_b = get_store(1);
      void'($value$plusargs("RX_MESSAGES=%d", messages));
      if (!$test$plusargs("AXI_WR_LAT_MIN=")) store_b.wr_lat_min = 2;
      if (!$test$plusargs("AXI_WR_LAT_MAX=")) store_b.wr_lat_max = 40;
      watch = confirm_watch;
      watch.pace = 0;
      set_filter(watch);
      qpn[0] = qp_number(26);
      qpn[1] = qp_number(90);
      host_cq_setup(1, 0, 12);
      for (int q = 0; q < 2; q++) begin
        open_receiver(qpn[q], qp_number(300 + q), 12, 8, 0);
        post_recvs(1, qpn[q], messages, 64);
      end
      for (int m = 0; m < messages; m++)
        for (int q = 0; q < 2; q++)
          plan_message(frames, qpn[q], add_message(qpn[q], $urandom % 4 == 0 ? rand_range(1, 40) : 0));
      wait_fetch_quiet();

      // Back to back at the wire rate, with a gap of up to 40 cycles before one frame in three
      start = cycle + 2 * INJECT_LEAD;
      foreach (frames[i]) begin
        frames[i].due = start + longint'($floor(at));
        at += wire_cycles(frames[i].frame_bytes()) + ($urandom % 3 == 0 ? real'(rand_range(0, 40)) : 0.0);
      end
      offer(frames);
      wait_idle(name);
      repeat (500) @(tick);

      $display("figure: %s, %0d single-packet messages on QPs %0d and %0d of B, write latency %0d to %0d cycles: %0d ACKs left with the next message arrived and its write unanswered (%0d on QP %0d, %0d on QP %0d)",
               name, frames.size(), qpn[0], qpn[1], get_store(1).wr_lat_min, get_store(1).wr_lat_max,
               confirm_watch.lagging, confirm_watch.lagging_qp.exists(qpn[0]) ? confirm_watch.lagging_qp[qpn[0]] : 0,
               qpn[0], confirm_watch.lagging_qp.exists(qpn[1]) ? confirm_watch.lagging_qp[qpn[1]] : 0, qpn[1]);
      if (late_frames != 0) tb_error($sformatf("%s: %0d frames left later than planned", name, late_frames));
      for (int q = 0; q < 2; q++) begin
        if (!confirm_watch.lagging_qp.exists(qpn[q]))
          tb_error($sformatf("%s: no ACK of QP %0d left while its next message's write was unanswered", name, qpn[q]));
        check_connection(name, 0, peer_qpn[qpn[q]], 1, 0);
      end
      check_watch(name);
    endtask

    // PROBE READ AT SEND COMPLETION
    // A sends one message at a time on one QP with payload reads answered in
    // 300 to 500 cycles. The link holds B's ACK that confirms the message, so
    // the timer expires with every PSN acknowledged and sends a probe. The
    // held ACK reaches A 0 to 40 cycles after the probe's read is issued. The
    // send guard then requires A's OK completion to wait for that read.
    task test_send_done_probe_read();
      nv_tb_probe_hold hold = new;
      nv_tb_probe_observer observer = new;
      int rounds = 8;
      int qpn_a = 5;
      int qpn_b = qp_number(9);
      int missed = 0;
      string name = "send_done_probe_read";
      void'($value$plusargs("PROBE_ROUNDS=%d", rounds));
      for (int e = 0; e < 2; e++) begin
        nv_tb_store store = get_store(e);
        if (!$test$plusargs("AXI_RD_LAT_MIN=")) store.rd_lat_min = 300;
        if (!$test$plusargs("AXI_RD_LAT_MAX=")) store.rd_lat_max = 500;
      end
      if (get_store(0).rd_lat_min < 300)
        tb_error($sformatf("%s: A's reads are answered after %0d cycles, at least 300 needed", name,
                           get_store(0).rd_lat_min));
      hold.sender_qpn = qpn_a;
      observer.hold = hold;
      port_observer = observer;
      set_filter(hold);
      open_round_pair(qpn_a, qpn_b, rounds);
      for (int r = 0; r < rounds; r++) begin
        nv_tb_qp sender = model.find(0, qpn_a);
        longint unsigned reads_before = hold.probe_reads;
        longint unsigned deadline;
        hold.arm(r, psn_add(sender.next_psn, 1));
        send(0, qpn_a, rand_range(1, 4096));
        deadline = cycle + 40000;
        while (hold.armed && cycle < deadline) @(tick);
        if (hold.armed) begin
          missed++;
          hold.armed = 0;
          foreach (links[1].held[i]) links[1].enqueue(links[1].held[i]);
          links[1].held.delete();
        end
        wait_qp_idle(0, qpn_a);
        if (verbose)
          $display("[%0t] %s round %0d: %0d ACKs held, probe read %0s", $time, name, r, hold.held_acks,
                   hold.probe_reads > reads_before ? $sformatf("at cycle %0d", hold.probe_cycle) : "not seen");
      end
      set_filter(null);
      wait_idle(name);

      $display("figure: %s, %0d rounds, timer %0d x %0d, payload reads in %0d to %0d cycles: %0d probe reads with the confirming ACK held, %0d send completions judged by A's send guard, %0d guard errors",
               name, rounds, timeout_base, timer_div, get_store(0).rd_lat_min, get_store(0).rd_lat_max,
               hold.probe_reads, guard_judged[0], guard_violations[0]);
      if (missed != 0)
        tb_error($sformatf("%s: %0d of %0d rounds saw no resend read while every PSN was acknowledged", name, missed,
                           rounds));
      if (guard_judged[0] < rounds)
        tb_error($sformatf("%s: the send guard judged %0d of A's send completions, %0d sent", name, guard_judged[0],
                           rounds));
    endtask

    virtual task run_test();
      case (test_name)
        "confirm_count_race":   test_confirm_count_race();
        "send_done_probe_read": test_send_done_probe_read();
        default:                super.run_test();
      endcase
    endtask
  endclass

endpackage

// Feeds one host memory's payload reads and completion write addresses to
// the send guard of its engine, and the payload reads to the read watches
module nv_tb_send_guard_tap
  import nv_tb_pkg::*;
  import nv_tb_model_pkg::*;
  import nv_tb_confirm_pkg::*;
#(
  parameter int ENGINE = 0
) (
  input logic        clk,
  input logic        rst_n,
  input logic        awvalid,
  input logic        awready,
  input logic [5:0]  awid,
  input logic        arvalid,
  input logic        arready,
  input logic [5:0]  arid,
  input logic [63:0] araddr,
  input logic [7:0]  arlen,
  input logic        rvalid,
  input logic        rready,
  input logic [5:0]  rid,
  input logic        rlast
);

  nv_tb_send_guard guard = new(ENGINE);

  initial write_listeners.push_back(guard);

  final $display("send guard of engine %0d: %0d OK send completions judged, %0d errors", ENGINE,
                 guard.completions_judged, guard.violations);

  always @(posedge clk)
    if (!rst_n) begin
      foreach (read_watches[i]) read_watches[i].reset(ENGINE);
    end else begin
      if (awvalid && awready && awid == 6'h30) guard.completion_address();
      if (arvalid && arready && arid <= LAST_PAYLOAD_READ_ID) begin
        guard.read_address(int'(arid), {araddr[63:7], 7'd0}, arlen + 1);
        foreach (read_watches[i]) read_watches[i].read_address(ENGINE, int'(arid));
      end
      if (rvalid && rready && rlast && rid <= LAST_PAYLOAD_READ_ID) begin
        guard.read_last(int'(rid));
        foreach (read_watches[i]) read_watches[i].read_last(ENGINE, int'(rid));
      end
    end

endmodule

bind nv_tb_axi_mem nv_tb_send_guard_tap #(
  .ENGINE (ENGINE)
) u_send_guard_tap (
  .clk     (clk),
  .rst_n   (rst_n),
  .awvalid (awvalid),
  .awready (awready),
  .awid    (awid),
  .arvalid (arvalid),
  .arready (arready),
  .arid    (arid),
  .araddr  (araddr),
  .arlen   (arlen),
  .rvalid  (rvalid),
  .rready  (rready),
  .rid     (rid),
  .rlast   (rlast)
);
