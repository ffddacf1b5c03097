// Top-level tests of the receive path at line rate with hand-built frames
package nv_tb_rx_rate_pkg;
  import nv_tb_pkg::*;
  import nv_tb_model_pkg::*;
  import nv_tb_host_pkg::*;
  import nv_tb_link_pkg::*;
  import nv_tb_tests_pkg::*;
  import nv_tb_directed_pkg::*;
  import nv_tb_errors_pkg::*;
  import nv_tb_recovery_pkg::*;
  import nv_tb_scale_pkg::*;

  localparam int WIRE_EXTRA_BYTES = 24;    // FCS, preamble and inter-frame gap
  localparam int MIN_FRAME_BYTES = 60;     // shortest frame on the stream, FCS removed
  localparam int HEADER_BYTES = 58;        // Ethernet, IPv4, UDP and data header
  localparam int INJECT_LEAD = 16;         // cycles a frame is queued ahead of its release
  localparam string DROP_COUNTERS =
    "RX_BAD_FLAG RX_MALFORMED RX_UNKNOWN_QP RX_NO_CREDIT RX_FIFO_FULL PL_DUPLICATE PL_OUT_OF_WINDOW PL_NO_BUFFER PL_LENGTH_ERROR";

  // Cycles of the 200 Gb/s wire that a stream frame takes
  function automatic real wire_cycles(int frame_bytes);
    int bytes = frame_bytes < MIN_FRAME_BYTES ? MIN_FRAME_BYTES : frame_bytes;
    return real'(bytes + WIRE_EXTRA_BYTES) * 8.0 / LINE_RATE_BITS;
  endfunction

  // One planned data frame: a packet of a message for a QP of B
  class nv_tb_rx_frame;
    int              qpn;
    nv_tb_message    message;
    int              mtu_log;
    int              index;
    longint unsigned due;

    function int payload();
      longint unsigned offset = longint'(index) << mtu_log;
      longint unsigned rest = message.length - offset;
      return rest > (64'd1 << mtu_log) ? 1 << mtu_log : int'(rest);
    endfunction

    function int frame_bytes();
      int bytes = HEADER_BYTES + payload();
      return bytes < MIN_FRAME_BYTES ? MIN_FRAME_BYTES : bytes;
    endfunction

    // Payload from the sender's buffer, padded as a MAC pads short frames
    function void build(ref byte unsigned b[$]);
      nv_tb_store source = get_store(0);
      longint unsigned offset = longint'(index) << mtu_log;
      int count = payload();
      int opcode;
      if (message.packets == 1) opcode = OP_ONLY;
      else if (index == 0) opcode = OP_FIRST;
      else if (index == message.packets - 1) opcode = OP_LAST;
      else opcode = OP_MIDDLE;
      build_frame(b, opcode, qpn, psn_add(message.first_psn, index), message.msn, offset, count);
      for (int i = 0; i < count; i++) b[HEADER_BYTES + i] = source.read_byte(message.addr + offset + i);
      while (b.size() < MIN_FRAME_BYTES) b.push_back(0);
    endfunction
  endclass

  class nv_tb_rx_rate extends nv_tb_scale;
    int rx_qpn[$];          // QPs of B that take the injected frames
    int peer_qpn[int];      // their peers, open in the model only
    int late_frames;
    bit back_to_back;       // frames of the MTU tests back to back on the stream

    // CONNECTIONS
    // The peer on A exists in the model alone, so B's ACKs meet a QP in reset
    // there and A never sends.
    task open_receiver(input int qpn_b, input int qpn_a, input int mtu_log, input int ring_log, input int cq);
      logic [23:0] psn_ab = $urandom;
      logic [23:0] psn_ba = $urandom;
      host_qp_open(1, qpn_b, qpn_a, mtu_log, ring_log, ring_log, psn_ba, psn_ab, cq, cq);
      model.qp_opened(0, qpn_a, qpn_b, IP_B, mtu_log, psn_ab, psn_ba, 0, 0);
      rx_qpn.push_back(qpn_b);
      peer_qpn[qpn_b] = qpn_a;
    endtask

    // A message as the peer would send it, from a buffer in A's memory. It
    // takes no send entry, so A completes nothing and its packet count stays.
    function nv_tb_message add_message(int qpn_b, longint unsigned length);
      nv_tb_qp peer = model.find(0, peer_qpn[qpn_b]);
      nv_tb_message message = new;
      message.addr = get_store(0).alloc(length, 128, $urandom % 128);
      message.length = length;
      message.msn = peer.messages.size();
      message.first_psn = peer.next_psn;
      message.packets = packets_of(length, peer.mtu_log);
      peer.next_psn = psn_add(peer.next_psn, message.packets);
      peer.messages.push_back(message);
      return message;
    endfunction

    function void plan_message(ref nv_tb_rx_frame frames[$], input int qpn_b, input nv_tb_message message);
      for (int i = 0; i < message.packets; i++) begin
        nv_tb_rx_frame f = new;
        f.qpn = qpn_b;
        f.message = message;
        f.mtu_log = model.find(0, peer_qpn[qpn_b]).mtu_log;
        f.index = i;
        frames.push_back(f);
      end
    endfunction

    // Release times for frames back to back on the 200 Gb/s wire, or on the
    // stream itself with +RX_BACK_TO_BACK=1
    function void pace_line_rate(ref nv_tb_rx_frame frames[$], input longint unsigned start);
      real at = 0.0;
      foreach (frames[i]) begin
        frames[i].due = start + longint'($floor(at));
        at += back_to_back ? real'(beats_of(frames[i].frame_bytes())) : wire_cycles(frames[i].frame_bytes());
      end
    endfunction

    // FRAME INJECTION
    // Each frame is built just before its release cycle and queued on the link
    // into B, which presents it at that cycle or when the previous frame ends.
    task offer(ref nv_tb_rx_frame frames[$]);
      byte unsigned b[$];
      foreach (frames[i]) begin
        while (cycle + INJECT_LEAD < frames[i].due) @(tick);
        if (frames[i].due <= cycle) late_frames++;
        frames[i].build(b);
        links[0].inject(b, 0, frames[i].due > cycle ? int'(frames[i].due - cycle) : 0);
      end
    endtask

    // Payload bits a cycle between the release of the frames that pass 10%
    // and 90% of the payload
    function real offered_bits_per_cycle(ref nv_tb_rx_frame frames[$]);
      longint unsigned total;
      longint unsigned bytes;
      longint unsigned start_bytes;
      longint unsigned start_cycle;
      bit started;
      foreach (frames[i]) total += frames[i].payload();
      foreach (frames[i]) begin
        bytes += frames[i].payload();
        if (!started && bytes * 10 >= total) begin
          started = 1;
          start_bytes = bytes;
          start_cycle = frames[i].due;
        end
        if (started && bytes * 10 >= total * 9)
          return frames[i].due > start_cycle ?
                 real'(bytes - start_bytes) * 8.0 / real'(frames[i].due - start_cycle) : 0.0;
      end
      return 0.0;
    endfunction

    // Every receive entry of B that has not completed gets all packets of its
    // message again, slowly. Packets placed already count as duplicates.
    task repair(input string what);
      for (int round = 0; round < 4; round++) begin
        nv_tb_rx_frame frames[$];
        repeat (3000) @(tick);
        foreach (rx_qpn[i]) begin
          nv_tb_qp qp = model.find(1, rx_qpn[i]);
          nv_tb_qp peer = model.find(0, peer_qpn[rx_qpn[i]]);
          foreach (qp.rq_pending[j])
            if (qp.rq_pending[j].position < peer.messages.size())
              plan_message(frames, rx_qpn[i], peer.messages[qp.rq_pending[j].position]);
        end
        if (frames.size() == 0) return;
        $display("[%0t] %s: resending %0d frames of messages not completed", $time, what, frames.size());
        foreach (frames[i]) frames[i].due = cycle + INJECT_LEAD + 8 * i;
        offer(frames);
      end

      // Still stuck: a reset flushes what is left, so the test ends
      repeat (3000) @(tick);
      foreach (rx_qpn[i])
        if (model.pending_qp(1, rx_qpn[i]) != 0) begin
          tb_error($sformatf("%s: QP %0d of B still has %0d receive entries after four resends", what, rx_qpn[i],
                             model.pending_qp(1, rx_qpn[i])));
          host_qp_reset(1, rx_qpn[i]);
        end
    endtask

    // Wait until B's read bursts have stopped for a while, so that the receive
    // entries are in its cache before the frames come
    task wait_fetch_quiet();
      longint unsigned last;
      int still = 0;
      int extra = 0;
      void'($value$plusargs("RX_SETTLE=%d", extra));
      while (still < 2 * host_latency + 200) begin
        last = get_store(1).rd_bursts;
        @(tick);
        still = get_store(1).rd_bursts == last ? still + 1 : 0;
      end
      repeat (extra) @(tick);
      if (verbose) $display("[%0t] frames start at cycle %0d after %0d read bursts of B", $time, cycle,
                            get_store(1).rd_bursts);
    endtask

    // COUNTERS
    task read_engine(input int e, output int unsigned values[NUM_COUNTERS]);
      hosts[e].read_counters(values);
    endtask

    function int unsigned delta(const ref int unsigned later[NUM_COUNTERS], const ref int unsigned earlier[NUM_COUNTERS],
                                input string name);
      return later[counter_index(name)] - earlier[counter_index(name)];
    endfunction

    // Drops by class, and their sum
    function string drop_line(const ref int unsigned later[NUM_COUNTERS], const ref int unsigned earlier[NUM_COUNTERS],
                              output int unsigned total);
      string words[$];
      string line;
      total = 0;
      void'(split(DROP_COUNTERS, " ", words));
      foreach (words[i]) begin
        int unsigned count = delta(later, earlier, words[i]);
        total += count;
        line = {line, $sformatf("%s%s %0d", i == 0 ? "" : ", ", words[i], count)};
      end
      return line;
    endfunction

    // LINE RATE AT EVERY MTU
    // 64 KB messages on a few QPs of B, packets of the QPs interleaved, every
    // frame back to back on the wire at 200 Gb/s. Receive buffers sit at random
    // byte offsets and B's host memory answers after a fixed latency.
    task test_rx_line_rate(input int mtu_log);
      nv_tb_rx_frame frames[$];
      nv_tb_rx_frame per_qp[int][$];
      nv_tb_progress placed;
      int unsigned earlier[NUM_COUNTERS];
      int unsigned later[NUM_COUNTERS];
      int unsigned drops;
      int unsigned accepted;
      int qps = 4;
      int messages = 16;
      int most = 0;
      real offered;
      real required = LINE_RATE_BITS * real'(1 << mtu_log) / real'((1 << mtu_log) + HEADER_BYTES + WIRE_EXTRA_BYTES);
      string name;
      string drop_text;
      void'($value$plusargs("RX_QPS=%d", qps));
      void'($value$plusargs("RX_MESSAGES=%d", messages));
      void'($value$plusargs("RX_BACK_TO_BACK=%d", back_to_back));
      name = $sformatf("rx_line_rate %0d B MTU on %0d QP%s", 1 << mtu_log, qps, qps == 1 ? "" : "s");
      set_host_latency(host_latency);
      host_cq_setup(1, 0, 10);
      for (int q = 0; q < qps; q++) open_receiver(100 + q, 10 + q, mtu_log, 5, 0);
      for (int m = 0; m < messages; m++) begin
        int q = m % qps;
        nv_tb_rx_frame planned[$];
        if (per_qp.exists(q)) planned = per_qp[q];
        recv(1, rx_qpn[q], 65536);
        plan_message(planned, rx_qpn[q], add_message(rx_qpn[q], 65536));
        per_qp[q] = planned;
      end
      foreach (per_qp[q]) if (per_qp[q].size() > most) most = per_qp[q].size();
      for (int i = 0; i < most; i++)
        foreach (per_qp[q]) if (i < per_qp[q].size()) frames.push_back(per_qp[q][i]);
      wait_fetch_quiet();
      read_engine(1, earlier);

      placed = new(longint'(messages) * 65536);
      pace_line_rate(frames, cycle + 2 * INJECT_LEAD);
      offered = offered_bits_per_cycle(frames);
      fork
        watch_placement(placed);
      join_none
      offer(frames);
      while (!placed.ended && cycle < frames[$].due + 20000) @(tick);
      repeat (2000) @(tick);
      watch_stop = 1;
      read_engine(1, later);
      drop_text = drop_line(later, earlier, drops);
      accepted = delta(later, earlier, "PL_ACCEPTED");

      $display("figure: %s, %0d frames injected back to back %s, host latency %0d cycles: offered %0.1f payload bits/cycle (line rate %0.1f), placed at B %0.1f bits/cycle over %0d cycles; %0d accepted; drops: %s; PL_COMPLETE_SKIPPED %0d",
               name, frames.size(), back_to_back ? "on the stream" : "at 200 Gb/s on the wire", host_latency,
               offered, required, placed.bits_per_cycle(), placed.window(), accepted, drop_text,
               delta(later, earlier, "PL_COMPLETE_SKIPPED"));
      if (late_frames != 0) tb_error($sformatf("%s: %0d frames left later than planned", name, late_frames));
      if (offered < 0.999 * required)
        tb_error($sformatf("%s: offered %0.1f bits/cycle, below the line rate %0.1f", name, offered, required));
      if (drops != 0) tb_error($sformatf("%s: %0d frames dropped (%s)", name, drops, drop_text));
      if (accepted != frames.size())
        tb_error($sformatf("%s: PL_ACCEPTED moved by %0d for %0d frames", name, accepted, frames.size()));
      if (!placed.ended) tb_error($sformatf("%s: B's memory never took 90%% of the payload", name));
      else if (placed.bits_per_cycle() < 0.99 * offered)
        tb_error($sformatf("%s: payload placed at %0.1f bits/cycle, below 99%% of the offered %0.1f", name,
                           placed.bits_per_cycle(), offered));
      repair(name);
      wait_idle(name);
    endtask

    // MINIMUM-SIZE PACKETS
    // Single-packet messages of one byte on many QPs, each a 60-byte frame
    // after padding, released at one frame per 1.075 cycles. Frame i leaves
    // at the first cycle at or after i * interval + phase; in one fixed order
    // of the QPs the count accepted depends on that phase.
    task test_rx_min_frames();
      nv_tb_rx_frame frames[$];
      nv_tb_progress placed;
      int unsigned earlier[NUM_COUNTERS];
      int unsigned later[NUM_COUNTERS];
      int unsigned drops;
      int unsigned accepted;
      int qps = 128;
      int messages = 32;
      int order[$];
      int unsigned order_seed;  // nonzero: one order of the QPs for every round, drawn from it
      bit ascending;  // one order for every round, ascending QP number
      bit fixed_order;
      string order_text;
      longint unsigned start;
      real interval = wire_cycles(MIN_FRAME_BYTES);
      real phase = 0.0;  // fraction of a cycle by which every frame is released later
      real offered;
      string drop_text;
      void'($value$plusargs("RX_QPS=%d", qps));
      void'($value$plusargs("RX_MESSAGES=%d", messages));
      void'($value$plusargs("RX_INTERVAL=%f", interval));
      void'($value$plusargs("RX_WIRE_PHASE=%f", phase));
      if (phase < 0.0 || phase >= 1.0)
        tb_error($sformatf("rx_min_frames: +RX_WIRE_PHASE=%f outside [0, 1)", phase));
      void'($value$plusargs("RX_FIXED_ORDER=%d", order_seed));
      ascending = $test$plusargs("RX_ASCENDING_ORDER");
      if (ascending && order_seed != 0)
        tb_error("rx_min_frames: +RX_ASCENDING_ORDER and +RX_FIXED_ORDER both given");
      fixed_order = ascending || order_seed != 0;
      order_text = ascending ? "ascending in every round" :
                   fixed_order ? $sformatf("drawn from %0d for every round", order_seed) :
                   "new random order in each round";
      set_host_latency(host_latency);
      host_cq_setup(1, 0, 14);
      for (int q = 0; q < qps; q++) begin
        open_receiver(100 + q, 300 + q, 8, 6, 0);
        order.push_back(q);
      end
      foreach (rx_qpn[q]) post_recvs(1, rx_qpn[q], messages, 64);
      // A linear congruential draw keeps the fixed order the same on every simulator seed
      for (int i = order.size() - 1; order_seed != 0 && i > 0; i--) begin
        int j;
        order_seed = order_seed * 1103515245 + 12345;
        j = int'((order_seed >> 16) % (i + 1));
        {order[i], order[j]} = {order[j], order[i]};
      end
      for (int m = 0; m < messages; m++) begin
        if (!fixed_order) order.shuffle();
        foreach (order[i]) plan_message(frames, rx_qpn[order[i]], add_message(rx_qpn[order[i]], 1));
      end
      wait_fetch_quiet();
      read_engine(1, earlier);

      placed = new(frames.size());
      start = cycle + 2 * INJECT_LEAD;
      foreach (frames[i]) frames[i].due = start + longint'($ceil(i * interval + phase));
      offered = real'(frames.size() - 1) / real'(frames[$].due - frames[0].due);
      fork
        watch_placement(placed);
      join_none
      offer(frames);
      while (!placed.ended && cycle < frames[$].due + 20000) @(tick);
      repeat (3000) @(tick);
      watch_stop = 1;
      read_engine(1, later);
      drop_text = drop_line(later, earlier, drops);
      accepted = delta(later, earlier, "PL_ACCEPTED");

      $display("figure: rx_min_frames %0d one-byte messages on %0d QPs (%s) as 60-byte frames at wire phase %0.2f, host latency %0d cycles: offered %0.4f frames/cycle (%0.1f M frames/s, line rate 297.6), placed %0.4f packets/cycle over %0d cycles; %0d accepted; drops: %s; PL_COMPLETE_SKIPPED %0d",
               frames.size(), qps, order_text, phase, host_latency, offered, offered * 320.0,
               placed.bits_per_cycle() / 8.0, placed.window(), accepted, drop_text, delta(later, earlier, "PL_COMPLETE_SKIPPED"));
      if (late_frames != 0) tb_error($sformatf("rx_min_frames: %0d frames left later than planned", late_frames));
      if (offered > 1.0 / interval + 1e-6)
        tb_error($sformatf("rx_min_frames: offered %0.4f frames/cycle, above the line rate", offered));
      if (drops != 0) tb_error($sformatf("rx_min_frames: %0d frames dropped (%s)", drops, drop_text));
      if (accepted != frames.size())
        tb_error($sformatf("rx_min_frames: PL_ACCEPTED moved by %0d for %0d frames", accepted, frames.size()));
      if (!placed.ended) tb_error("rx_min_frames: B's memory never took 90% of the packets");
      else if (placed.bits_per_cycle() / 8.0 < 0.99 * offered)
        tb_error($sformatf("rx_min_frames: packets placed at %0.4f a cycle, below 99%% of the offered %0.4f",
                           placed.bits_per_cycle() / 8.0, offered));
      repair("rx_min_frames");
      wait_idle("rx_min_frames");
    endtask

    // BURSTS OF ONE-BEAT FRAMES
    // Bursts of back-to-back one-beat frames (messages of 1 to 64 bytes on
    // many QPs) at average rates from 0.05 to 0.5 frames a cycle. Every point
    // starts on an engine at rest and lies below line rate, so every point
    // must pass without a drop.
    task test_rx_bursts();
      int lengths[] = '{2, 8, 32, 128};
      real rates[] = '{0.05, 0.1, 0.15, 0.2, 0.25, 0.35, 0.5};
      int qps = 128;
      int frames_per_point = 256;
      real best_rate[int];
      string summary_line;
      void'($value$plusargs("RX_QPS=%d", qps));
      set_host_latency(host_latency);
      host_cq_setup(1, 0, 15);
      for (int q = 0; q < qps; q++) open_receiver(100 + q, 300 + q, 12, 7, 0);
      foreach (lengths[l]) begin
        best_rate[lengths[l]] = 0.0;
        foreach (rates[r]) begin
          nv_tb_rx_frame frames[$];
          int unsigned earlier[NUM_COUNTERS];
          int unsigned later[NUM_COUNTERS];
          int unsigned drops;
          int unsigned accepted;
          int order[$];
          longint unsigned start;
          real period = real'(lengths[l]) / rates[r];
          string drop_text;
          string point = $sformatf("bursts of %0d at %0.2f frames/cycle", lengths[l], rates[r]);
          for (int q = 0; q < qps; q++) order.push_back(q);
          foreach (rx_qpn[q]) post_recvs(1, rx_qpn[q], frames_per_point / qps, 64);
          for (int m = 0; m < frames_per_point / qps; m++) begin
            order.shuffle();
            foreach (order[i])
              plan_message(frames, rx_qpn[order[i]], add_message(rx_qpn[order[i]], 1 + $urandom % 64));
          end
          wait_fetch_quiet();
          read_engine(1, earlier);
          start = cycle + 2 * INJECT_LEAD;
          foreach (frames[i])
            frames[i].due = start + longint'($floor((i / lengths[l]) * period)) + i % lengths[l];
          late_frames = 0;
          offer(frames);
          repeat (2000) @(tick);
          read_engine(1, later);
          drop_text = drop_line(later, earlier, drops);
          accepted = delta(later, earlier, "PL_ACCEPTED");
          $display("figure: rx_bursts %s (%0d frames over %0d cycles): %0d accepted; drops: %s", point,
                   frames.size(), frames[$].due - frames[0].due + 1, accepted, drop_text);
          summary_line = {summary_line, $sformatf(" %0d/%0.2f:%0d", lengths[l], rates[r], drops)};
          if (late_frames != 0) tb_error($sformatf("rx_bursts %s: %0d frames left later than planned", point, late_frames));
          if (drops != 0) tb_error($sformatf("rx_bursts %s: %0d frames dropped (%s)", point, drops, drop_text));
          else if (accepted != frames.size())
            tb_error($sformatf("rx_bursts %s: PL_ACCEPTED moved by %0d for %0d frames", point, accepted, frames.size()));
          else if (rates[r] > best_rate[lengths[l]]) best_rate[lengths[l]] = rates[r];
          repair({"rx_bursts ", point});
          wait_idle({"rx_bursts ", point});
        end
      end
      $display("figure: rx_bursts drops by burst length/average rate:%s", summary_line);
      foreach (lengths[l])
        $display("figure: rx_bursts bursts of %0d back-to-back frames: highest average rate without a drop %0.2f frames/cycle%s",
                 lengths[l], best_rate[lengths[l]], best_rate[lengths[l]] == 0.0 ? " (none of the rates tried)" : "");
    endtask

    virtual task run_test();
      case (test_name)
        "rx_rate_256":   test_rx_line_rate(8);
        "rx_rate_512":   test_rx_line_rate(9);
        "rx_rate_1k":    test_rx_line_rate(10);
        "rx_rate_2k":    test_rx_line_rate(11);
        "rx_rate_4k":    test_rx_line_rate(12);
        "rx_rate_min":   test_rx_min_frames();
        "rx_rate_bursts": test_rx_bursts();
        default: super.run_test();
      endcase
    endtask
  endclass

endpackage
