package nv_tb_model_pkg;
  import nv_tb_pkg::*;

  localparam int DRAIN_NONE = -1;

  class nv_tb_send_entry;
    longint unsigned wr_id;
    longint unsigned addr;
    longint unsigned length;
    int unsigned     index;
    int              msn;          // -1 when over 16 MB and never sent
    bit              failed;       // a payload read of its message got an error response
  endclass

  class nv_tb_recv_entry;
    longint unsigned wr_id;
    longint unsigned addr;
    longint unsigned length;
    int unsigned     index;
    int              position;     // receive entries posted since open
    int              region;
    bit              checked;
    bit              failed;       // a payload write into its buffer got an error response
  endclass

  class nv_tb_message;
    longint unsigned addr;
    longint unsigned length;
    int              msn;
    logic [23:0]     first_psn;
    longint unsigned packets;
    bit              send_done;
    bit              delivered;
  endclass

  class nv_tb_qp;
    int              engine;
    int              qpn;
    int              peer_engine;
    int              peer_qpn;
    logic [31:0]     peer_ip;
    int              scq;
    int              rcq;
    int              mtu_log;
    logic [23:0]     sq_psn;
    logic [23:0]     rq_psn;
    logic [23:0]     next_psn;
    bit              opened;
    int              incarnation;
    int unsigned     sq_posted;
    int unsigned     rq_posted;
    nv_tb_send_entry sq_pending[$];
    nv_tb_recv_entry rq_pending[$];
    nv_tb_recv_entry rq_all[$];
    nv_tb_message    messages[$];
    int              drain;
    bit              sq_cut;
    bit              rq_cut;
    bit              sq_own_error;     // a send completion carried DMA_ERROR for its own failed write
    bit              rq_error_done;    // the receive queue's one DMA_ERROR has been written
    int              send_done;
    int              recv_done;
    int              status_count[5];
  endclass

  class nv_tb_engine_cfg;
    logic [47:0] local_mac;
    logic [47:0] gw_mac;
    logic [31:0] local_ip;
    logic [15:0] udp_port;
  endclass

  class nv_tb_model;
    nv_tb_qp         qps[int];          // key engine * 65536 + QPN
    nv_tb_engine_cfg cfg[2];
    longint unsigned packets_expected[2];    // new data packets each engine must send
    longint unsigned completions_seen[2];
    longint unsigned frames_checked[2];
    longint unsigned data_frames_checked[2];
    longint unsigned bytes_checked;
    bit              scramble_after_send = 1;
    longint unsigned scramble_limit = 64'd1 << 20;
    int              verbose;
    int              failed_completion[string];   // status of the rewrite, by engine/QPN/recv/index
    bit              completion_failed_qp[string]; // a completion write failed since the open, by engine/QPN
    int              readback_errors[2];          // wr_id reads answered with an error
    bit              left_ready[2];               // a QP of the engine was reset or drained

    function new();
      for (int e = 0; e < 2; e++) cfg[e] = new;
    endfunction

    function nv_tb_qp find(int engine, int qpn);
      if (!qps.exists(engine * 65536 + qpn)) return null;
      return qps[engine * 65536 + qpn];
    endfunction

    // HOST OPERATIONS
    function void qp_opened(int engine, int qpn, int peer_qpn, logic [31:0] peer_ip, int mtu_log,
                            logic [23:0] sq_psn, logic [23:0] rq_psn, int scq, int rcq);
      nv_tb_qp qp = find(engine, qpn);
      if (qp == null) begin
        qp = new;
        qps[engine * 65536 + qpn] = qp;
        qp.incarnation = 0;
      end else begin
        if (qp.sq_pending.size() != 0 || qp.rq_pending.size() != 0)
          tb_error($sformatf("model: engine %0d QP %0d reopened with %0d send and %0d receive entries never completed",
                             engine, qpn, qp.sq_pending.size(), qp.rq_pending.size()));
        qp.incarnation++;
      end
      completion_failed_qp.delete($sformatf("%0d/%0d", engine, qpn));
      qp.engine = engine;
      qp.qpn = qpn;
      qp.peer_engine = 1 - engine;
      qp.peer_qpn = peer_qpn;
      qp.peer_ip = peer_ip;
      qp.scq = scq;
      qp.rcq = rcq;
      qp.mtu_log = mtu_log;
      qp.sq_psn = sq_psn;
      qp.rq_psn = rq_psn;
      qp.next_psn = sq_psn;
      qp.opened = 1;
      qp.sq_posted = 0;
      qp.rq_posted = 0;
      qp.sq_pending.delete();
      qp.rq_pending.delete();
      qp.rq_all.delete();
      qp.messages.delete();
      qp.drain = DRAIN_NONE;
      qp.sq_cut = 0;
      qp.rq_cut = 0;
      qp.sq_own_error = 0;
      qp.rq_error_done = 0;
    endfunction

    function int unsigned post_send(int engine, int qpn, longint unsigned wr_id,
                                    longint unsigned addr, longint unsigned length);
      nv_tb_qp qp = find(engine, qpn);
      nv_tb_send_entry entry = new;
      entry.wr_id = wr_id;
      entry.addr = addr;
      entry.length = length;
      entry.index = qp.sq_posted & 16'hFFFF;
      entry.msn = -1;
      if (length <= MAX_MSG_BYTES) begin
        nv_tb_message message = new;
        message.addr = addr;
        message.length = length;
        message.msn = qp.messages.size();
        message.first_psn = qp.next_psn;
        message.packets = packets_of(length, qp.mtu_log);
        qp.next_psn = psn_add(qp.next_psn, message.packets);
        qp.messages.push_back(message);
        entry.msn = message.msn;
        packets_expected[engine] += message.packets;
      end
      qp.sq_posted++;
      qp.sq_pending.push_back(entry);
      return entry.index;
    endfunction

    function int unsigned post_recv(int engine, int qpn, longint unsigned wr_id,
                                    longint unsigned addr, longint unsigned length);
      nv_tb_qp qp = find(engine, qpn);
      nv_tb_recv_entry entry = new;
      entry.wr_id = wr_id;
      entry.addr = addr;
      entry.length = length;
      entry.index = qp.rq_posted & 16'hFFFF;
      entry.position = qp.rq_all.size();
      entry.region = get_store(engine).add_region(addr, length,
                       $sformatf("engine %0d QP %0d receive entry %0d", engine, qpn, entry.index));
      qp.rq_posted++;
      qp.rq_pending.push_back(entry);
      qp.rq_all.push_back(entry);
      return entry.index;
    endfunction

    // A drain is announced before the operation or fault that causes it
    function void expect_drain(int engine, int qpn, int reason);
      nv_tb_qp qp = find(engine, qpn);
      qp.drain = reason;
      left_ready[engine] = 1;
    endfunction

    // Entries whose completion a ring in error never wrote: software gives
    // them up once the QP is in reset, and their receive buffers are free
    function int discard_pending(int engine, int qpn);
      nv_tb_qp qp = find(engine, qpn);
      int count;
      if (qp == null) return 0;
      count = qp.sq_pending.size() + qp.rq_pending.size();
      foreach (qp.sq_pending[i]) failed_completion.delete(entry_key(engine, qpn, 0, qp.sq_pending[i].index));
      foreach (qp.rq_pending[i]) begin
        failed_completion.delete(entry_key(engine, qpn, 1, qp.rq_pending[i].index));
        get_store(engine).close_region(qp.rq_pending[i].region);
      end
      qp.sq_pending.delete();
      qp.rq_pending.delete();
      return count;
    endfunction

    // FAILED TRANSFERS
    // The error tap reports every burst answered with an error, and the model
    // ties it to the entry that must carry DMA_ERROR: the first entry of each
    // QP in a failed completion write unless the drain wrote it or an earlier
    // completion write of the QP failed, the receive
    // entry whose buffer took the failed write, or the send entry whose
    // message could not be read. The other entries of a failed completion
    // write are written again with their own status.
    function string entry_key(int engine, int qpn, bit recv, int unsigned index);
      return $sformatf("%0d/%0d/%0d/%0d", engine, qpn, recv, index);
    endfunction

    function void error_drain(nv_tb_qp qp);
      if (qp.drain == DRAIN_NONE) qp.drain = ST_DMA_ERROR;
      left_ready[qp.engine] = 1;
    endfunction

    function void completion_write_failed(int engine, logic [255:0] bits, int rewrite_status);
      nv_tb_qp qp = find(engine, int'(bits[127:112]));
      failed_completion[entry_key(engine, bits[127:112], bits[136], bits[111:96])] = rewrite_status;
      completion_failed_qp[$sformatf("%0d/%0d", engine, int'(bits[127:112]))] = 1;
      if (qp != null) error_drain(qp);
    endfunction

    function void payload_write_failed(int engine, longint unsigned lo, longint unsigned hi);
      foreach (qps[key]) begin
        nv_tb_qp qp = qps[key];
        if (qp.engine != engine) continue;
        foreach (qp.rq_pending[i]) begin
          nv_tb_recv_entry entry = qp.rq_pending[i];
          if (entry.addr < hi && entry.addr + entry.length > lo) begin
            entry.failed = 1;
            error_drain(qp);
          end
        end
      end
    endfunction

    function void payload_read_failed(int engine, longint unsigned lo, longint unsigned hi);
      foreach (qps[key]) begin
        nv_tb_qp qp = qps[key];
        if (qp.engine != engine) continue;
        foreach (qp.sq_pending[i]) begin
          nv_tb_send_entry entry = qp.sq_pending[i];
          if (entry.msn >= 0 && entry.addr < hi && entry.addr + entry.length > lo) begin
            entry.failed = 1;
            error_drain(qp);
          end
        end
      end
    endfunction

    function void qp_closed(int engine, int qpn);
      nv_tb_qp qp = find(engine, qpn);
      if (qp != null) qp.opened = 0;
    endfunction

    function int pending(int engine);
      int count = 0;
      foreach (qps[key])
        if (qps[key].engine == engine) count += qps[key].sq_pending.size() + qps[key].rq_pending.size();
      return count;
    endfunction

    function int pending_qp(int engine, int qpn);
      nv_tb_qp qp = find(engine, qpn);
      if (qp == null) return 0;
      return qp.sq_pending.size() + qp.rq_pending.size();
    endfunction

    // RECEIVE BUFFER CONTENT
    // Bytes of a packet that fits the buffer are the message's, every other
    // byte of the buffer keeps its content from before the post.
    function bit compare_buffer(int dst_engine, nv_tb_recv_entry entry, int src_engine,
                                nv_tb_message message, int mtu_log, string what);
      nv_tb_store dst = get_store(dst_engine);
      nv_tb_store src = get_store(src_engine);
      longint unsigned mtu = 64'd1 << mtu_log;
      int errors = 0;
      for (longint unsigned i = 0; i < entry.length; i++) begin
        byte unsigned expected;
        byte unsigned seen;
        longint unsigned packet_end = ((i >> mtu_log) + 1) << mtu_log;
        if (packet_end > message.length) packet_end = message.length;
        if (i < message.length && packet_end <= entry.length)
          expected = src.read_byte(message.addr + i);
        else
          expected = default_byte(entry.addr + i);
        seen = dst.read_byte(entry.addr + i);
        if (seen != expected) begin
          if (errors < 8)
            tb_error($sformatf("model: %s byte %0d of %0d (address 0x%0h) is 0x%02h, expected 0x%02h",
                               what, i, entry.length, entry.addr + i, seen, expected));
          errors++;
        end
      end
      bytes_checked += entry.length;
      if (errors > 8) tb_error($sformatf("model: %s has %0d wrong bytes in all", what, errors));
      return errors == 0;
    endfunction

    // COMPLETIONS
    function void completion(int engine, nv_tb_cqe_t c);
      nv_tb_qp qp = find(engine, c.qpn);
      string where = $sformatf("engine %0d CQ %0d slot %0d", engine, c.cq, c.slot);
      completions_seen[engine]++;
      if (verbose)
        $display("[%0t] model: %s QPN %0d %s index %0d wr_id 0x%0h bytes %0d %s", $time, where, c.qpn,
                 c.recv ? "recv" : "send", c.index, c.wr_id, c.byte_count, status_name(c.status));
      if (!c.reserved_ok) tb_error($sformatf("model: %s has nonzero reserved bits", where));
      if (qp == null) begin
        tb_error($sformatf("model: %s names QPN %0d, never opened", where, c.qpn));
        return;
      end
      if (c.recv) recv_completion(qp, c, where);
      else send_completion(qp, c, where);
    endfunction

    function void send_completion(nv_tb_qp qp, nv_tb_cqe_t c, string where);
      nv_tb_send_entry entry;
      int normal;
      bit status_ok;
      string key;
      string expected;
      int rewrite;
      if (c.cq != qp.scq)
        tb_error($sformatf("model: %s send completion of QP %0d, whose send CQ is %0d", where, qp.qpn, qp.scq));
      if (qp.sq_pending.size() == 0) begin
        tb_error($sformatf("model: %s extra send completion for QP %0d index %0d (%s)",
                           where, qp.qpn, c.index, status_name(c.status)));
        return;
      end
      entry = qp.sq_pending.pop_front();
      normal = entry.msn < 0 ? ST_LENGTH_ERROR : ST_OK;
      if (c.index != entry.index)
        tb_error($sformatf("model: %s send index %0d, expected %0d (SQ order)", where, c.index, entry.index));
      if (c.wr_id != entry.wr_id)
        tb_error($sformatf("model: %s send wr_id 0x%0h, expected 0x%0h", where, c.wr_id, entry.wr_id));
      if (c.byte_count != entry.length[31:0])
        tb_error($sformatf("model: %s send byte count %0d, expected the posted %0d", where, c.byte_count, entry.length));

      // Drain rule: normal completions up to the first other one, which is
      // the error status unless an entry whose own write failed took it
      key = entry_key(qp.engine, qp.qpn, 0, c.index);
      rewrite = failed_completion.exists(key) ? failed_completion[key] : -1;
      failed_completion.delete(key);
      if (rewrite >= 0 && rewrite != ST_DMA_ERROR && c.status != rewrite)
        tb_error($sformatf("model: %s send index %0d status %s, expected its own %s, since its completion write failed behind another entry of the QP or as a drain entry",
                           where, c.index, status_name(c.status), status_name(rewrite)));
      if (rewrite == ST_DMA_ERROR) begin
        status_ok = c.status == ST_DMA_ERROR;
        expected = "DMA_ERROR, since its completion write failed as the QP's first entry in that write";
        qp.sq_own_error = 1;
      end else if (qp.drain == DRAIN_NONE) begin
        status_ok = c.status == normal;
        expected = status_name(normal);
      end else if (qp.sq_cut) begin
        status_ok = c.status == ST_FLUSHED;
        expected = "FLUSHED after the queue's error completion";
      end else if (c.status == normal && !entry.failed) begin
        status_ok = 1;
      end else begin
        int error = qp.drain == ST_FLUSHED || qp.sq_own_error ? ST_FLUSHED : qp.drain;
        status_ok = c.status == error;
        expected = entry.failed ? $sformatf("%s, since a payload read of its message failed", status_name(error))
                                : $sformatf("%s or %s", status_name(normal), status_name(error));
        qp.sq_cut = 1;
      end
      if (!status_ok)
        tb_error($sformatf("model: %s send index %0d status %s, expected %s", where, c.index,
                           status_name(c.status), expected));
      if (c.status <= ST_FLUSHED) qp.status_count[c.status]++;
      qp.send_done++;

      // Buffer reuse: the peer's memory must hold the message already
      if (c.status == ST_OK && entry.msn >= 0) begin
        nv_tb_message message = qp.messages[entry.msn];
        nv_tb_qp peer = find(qp.peer_engine, qp.peer_qpn);
        message.send_done = 1;
        if (peer == null || entry.msn >= peer.rq_all.size())
          tb_error($sformatf("model: %s send index %0d completed OK, but the peer never posted receive entry %0d",
                             where, c.index, entry.msn));
        else if (!peer.rq_all[entry.msn].checked) begin
          void'(compare_buffer(peer.engine, peer.rq_all[entry.msn], qp.engine, message, qp.mtu_log,
                               $sformatf("engine %0d QP %0d receive entry %0d at send completion",
                                         peer.engine, peer.qpn, peer.rq_all[entry.msn].index)));
          peer.rq_all[entry.msn].checked = 1;
        end
        if (scramble_after_send && entry.length <= scramble_limit)
          get_store(qp.engine).scramble(entry.addr, entry.length, entry.msn);
      end
    endfunction

    function void recv_completion(nv_tb_qp qp, nv_tb_cqe_t c, string where);
      nv_tb_recv_entry entry;
      nv_tb_qp peer;
      nv_tb_message message;
      int normal;
      bit status_ok;
      string key;
      int rewrite;
      if (c.cq != qp.rcq)
        tb_error($sformatf("model: %s receive completion of QP %0d, whose receive CQ is %0d", where, qp.qpn, qp.rcq));
      if (qp.rq_pending.size() == 0) begin
        tb_error($sformatf("model: %s extra receive completion for QP %0d index %0d (%s)",
                           where, qp.qpn, c.index, status_name(c.status)));
        return;
      end
      entry = qp.rq_pending.pop_front();
      get_store(qp.engine).close_region(entry.region);
      if (c.index != entry.index)
        tb_error($sformatf("model: %s receive index %0d, expected %0d (RQ order)", where, c.index, entry.index));
      if (c.wr_id != entry.wr_id)
        tb_error($sformatf("model: %s receive wr_id 0x%0h, expected 0x%0h", where, c.wr_id, entry.wr_id));
      if (c.status <= ST_FLUSHED) qp.status_count[c.status]++;
      qp.recv_done++;

      peer = find(qp.peer_engine, qp.peer_qpn);
      if (peer != null && entry.position < peer.messages.size()) message = peer.messages[entry.position];
      normal = message == null ? -1 : (message.length > entry.length ? ST_LENGTH_ERROR : ST_OK);

      // An entry whose completion write failed comes back with DMA_ERROR as
      // the QP's first entry in that write, else with its own status
      key = entry_key(qp.engine, qp.qpn, 1, c.index);
      rewrite = failed_completion.exists(key) ? failed_completion[key] : -1;
      failed_completion.delete(key);
      if (rewrite == ST_DMA_ERROR) begin
        if (c.status != ST_DMA_ERROR)
          tb_error($sformatf("model: %s receive index %0d status %s, expected DMA_ERROR, since its completion write failed as the QP's first entry in that write",
                             where, c.index, status_name(c.status)));
        qp.rq_error_done = 1;
        return;
      end
      if (rewrite >= 0 && c.status != rewrite)
        tb_error($sformatf("model: %s receive index %0d status %s, expected its own %s, since its completion write failed behind another entry of the QP or as a drain entry",
                           where, c.index, status_name(c.status), status_name(rewrite)));

      // Drain rule: one DMA_ERROR, on the entry whose buffer took the failed
      // write or on an earlier one whose completion point came after the
      // error response, then FLUSHED
      if (qp.drain != DRAIN_NONE && (qp.rq_cut || entry.failed || c.status != normal || normal < 0)) begin
        bit may_error = qp.drain == ST_DMA_ERROR && !qp.rq_error_done && (entry.failed || readback_errors[qp.engine] != 0);
        foreach (qp.rq_pending[i]) if (qp.rq_pending[i].failed) may_error = qp.drain == ST_DMA_ERROR && !qp.rq_error_done;
        if (qp.rq_cut) status_ok = c.status == ST_FLUSHED;
        else if (entry.failed) status_ok = c.status == ST_DMA_ERROR;
        else status_ok = c.status == ST_FLUSHED || (c.status == ST_DMA_ERROR && may_error);
        if (!status_ok)
          tb_error($sformatf("model: %s receive index %0d status %s during a drain for %s, expected %s", where, c.index,
                             status_name(c.status), status_name(qp.drain),
                             qp.rq_cut ? "FLUSHED after the queue's first drain completion"
                             : entry.failed ? "DMA_ERROR, since a payload write into its buffer failed"
                             : may_error ? "FLUSHED or DMA_ERROR" : "FLUSHED, no payload write of the queue failed"));
        if (c.status == ST_DMA_ERROR) qp.rq_error_done = 1;
        qp.rq_cut = 1;
        return;
      end
      if (message == null) begin
        tb_error($sformatf("model: %s receive index %0d completed %s, but the peer sent no message %0d",
                           where, c.index, status_name(c.status), entry.position));
        return;
      end
      if (c.status != normal)
        tb_error($sformatf("model: %s receive index %0d status %s, expected %s (message %0d bytes, buffer %0d)",
                           where, c.index, status_name(c.status), status_name(normal), message.length, entry.length));
      if (c.byte_count != message.length[31:0])
        tb_error($sformatf("model: %s receive byte count %0d, expected the message length %0d",
                           where, c.byte_count, message.length));
      message.delivered = 1;
      if (!entry.checked)
        void'(compare_buffer(qp.engine, entry, peer.engine, message, peer.mtu_log,
                             $sformatf("engine %0d QP %0d receive entry %0d", qp.engine, qp.qpn, entry.index)));
      entry.checked = 1;
    endfunction

    // WIRE CHECK
    // Every transmitted frame is checked against the engine's settings and the
    // message it belongs to. Payload bytes are checked only while the send is
    // not completed, since the host may reuse the buffer after that.
    function void wire_frame(int engine, byte unsigned frame[$]);
      int length = frame.size();
      int sum = 0;
      int ip_total;
      int udp_length;
      int sport;
      int dport;
      int opcode;
      int dest_qpn;
      logic [23:0] psn;
      int msn;
      longint unsigned offset;
      nv_tb_qp qp;
      nv_tb_engine_cfg ec = cfg[engine];
      string where;
      frames_checked[engine]++;
      where = $sformatf("wire: frame %0d from engine %0d", frames_checked[engine], engine);
      if (length < 14 + 20 + 8 + 16) begin
        tb_error($sformatf("%s is %0d bytes, too short for any transport frame", where, length));
        return;
      end
      if (be(frame, 0, 6) != ec.gw_mac || be(frame, 6, 6) != ec.local_mac)
        tb_error($sformatf("%s has MACs %012h <- %012h, expected %012h <- %012h", where,
                           be(frame, 0, 6), be(frame, 6, 6), ec.gw_mac, ec.local_mac));
      if (be(frame, 12, 2) != 16'h0800) begin
        tb_error($sformatf("%s has EtherType %04h", where, be(frame, 12, 2)));
        return;
      end
      if (frame[14] != 8'h45 || frame[15] != 0)
        tb_error($sformatf("%s has IPv4 version/IHL %02h and DSCP/ECN %02h", where, frame[14], frame[15]));
      ip_total = be(frame, 16, 2);
      if (ip_total != length - 14)
        tb_error($sformatf("%s has IPv4 total length %0d for %0d bytes after Ethernet", where, ip_total, length - 14));
      if (be(frame, 18, 2) != 0 || be(frame, 20, 2) != 16'h4000 || frame[22] != 64 || frame[23] != 17)
        tb_error($sformatf("%s has id %04h, flags %04h, TTL %0d, protocol %0d", where,
                           be(frame, 18, 2), be(frame, 20, 2), frame[22], frame[23]));
      for (int i = 0; i < 20; i += 2) sum += be(frame, 14 + i, 2);
      while (sum > 16'hFFFF) sum = (sum & 16'hFFFF) + (sum >> 16);
      if (sum != 16'hFFFF) tb_error($sformatf("%s has a wrong IPv4 header checksum %04h", where, be(frame, 24, 2)));
      if (be(frame, 26, 4) != ec.local_ip)
        tb_error($sformatf("%s has source IP %08h, expected %08h", where, be(frame, 26, 4), ec.local_ip));
      sport = be(frame, 34, 2);
      dport = be(frame, 36, 2);
      udp_length = be(frame, 38, 2);
      if (dport != ec.udp_port || udp_length != ip_total - 20 || be(frame, 40, 2) != 0)
        tb_error($sformatf("%s has UDP ports %04h -> %04h, length %0d, checksum %04h", where,
                           sport, dport, udp_length, be(frame, 40, 2)));
      opcode = frame[42];
      dest_qpn = be(frame, 43, 3);
      qp = (sport >= 16'hC000) ? find(engine, sport - 16'hC000) : null;
      if (qp == null) begin
        tb_error($sformatf("%s has UDP source port %04h, no QP of the engine opened", where, sport));
        return;
      end
      if (dest_qpn != qp.peer_qpn || be(frame, 30, 4) != qp.peer_ip)
        tb_error($sformatf("%s of QP %0d goes to QPN %0d at %08h, expected QPN %0d at %08h", where, qp.qpn,
                           dest_qpn, be(frame, 30, 4), qp.peer_qpn, qp.peer_ip));
      psn = be(frame, 47, 3);

      if (opcode == OP_ACK) begin
        nv_tb_qp sender = find(1 - engine, dest_qpn);
        if (udp_length != 8 + 24)
          tb_error($sformatf("%s is an ACK with UDP length %0d", where, udp_length));
        if (sender != null && sender.opened) begin
          logic [23:0] done = psn - sender.sq_psn;
          logic [23:0] posted = sender.next_psn - sender.sq_psn;
          logic [23:0] high_done = 24'(be(frame, 55, 3)) + 24'd1 - sender.sq_psn;
          if (done > posted)
            tb_error($sformatf("%s ACKs PSN %06h, beyond the %0d PSNs QP %0d of engine %0d has posted",
                               where, psn, posted, dest_qpn, 1 - engine));
          // Highest PSN received: from the cumulative PSN - 1 to the last PSN posted
          if (high_done < done || high_done > posted)
            tb_error($sformatf("%s reports highest PSN %06h outside [%06h, last posted] of QP %0d",
                               where, be(frame, 55, 3), 24'(psn - 1), dest_qpn));
          if (be(frame, 50, 2) > sender.messages.size())
            tb_error($sformatf("%s confirms %0d messages, only %0d posted", where, be(frame, 50, 2),
                               sender.messages.size()));
        end
        return;
      end

      if (opcode < OP_FIRST || opcode > OP_ONLY) begin
        tb_error($sformatf("%s has opcode %02h", where, opcode));
        return;
      end
      data_frames_checked[engine]++;
      if (frame[46] != 0 || frame[52] != 0 || frame[53] != 0)
        tb_error($sformatf("%s has nonzero reserved header bytes", where));
      // The header holds the low 16 bits of the message number: the latest
      // posted message with those bits is the one
      begin
        int latest = qp.messages.size() - 1;
        int field = be(frame, 50, 2);
        msn = latest - ((latest - field) & 16'hFFFF);
        if (latest < 0 || msn < 0) begin
          tb_error($sformatf("%s carries message %0d of QP %0d, only %0d posted", where, field, qp.qpn,
                             qp.messages.size()));
          return;
        end
      end
      offset = be(frame, 54, 4);
      begin
        nv_tb_message message = qp.messages[msn];
        longint unsigned mtu = 64'd1 << qp.mtu_log;
        longint unsigned index = offset >> qp.mtu_log;
        longint unsigned payload = length - 58;
        longint unsigned expected_payload;
        int expected_opcode;
        if ((offset & (mtu - 1)) != 0) begin
          tb_error($sformatf("%s has offset %0d, not a multiple of the MTU %0d", where, offset, mtu));
          return;
        end
        if (index >= message.packets) begin
          tb_error($sformatf("%s has offset %0d past message %0d of %0d bytes", where, offset, msn, message.length));
          return;
        end
        expected_payload = message.length - offset;
        if (expected_payload > mtu) expected_payload = mtu;
        if (message.packets == 1) expected_opcode = OP_ONLY;
        else if (index == 0) expected_opcode = OP_FIRST;
        else if (index == message.packets - 1) expected_opcode = OP_LAST;
        else expected_opcode = OP_MIDDLE;
        if (psn != psn_add(message.first_psn, index) || opcode != expected_opcode || payload != expected_payload)
          tb_error($sformatf("%s (QP %0d message %0d offset %0d) has PSN %06h opcode %0d payload %0d, expected %06h %0d %0d",
                             where, qp.qpn, msn, offset, psn, opcode, payload,
                             psn_add(message.first_psn, index), expected_opcode, expected_payload));
        else if (!message.send_done) begin
          nv_tb_store src = get_store(engine);
          for (longint unsigned i = 0; i < payload; i++)
            if (frame[58 + i] != src.read_byte(message.addr + offset + i)) begin
              tb_error($sformatf("%s (QP %0d message %0d) payload byte %0d is %02h, expected %02h", where, qp.qpn,
                                 msn, offset + i, frame[58 + i], src.read_byte(message.addr + offset + i)));
              break;
            end
        end
      end
    endfunction

    function longint unsigned be(const ref byte unsigned frame[$], input int start, input int bytes);
      longint unsigned value = 0;
      for (int i = 0; i < bytes; i++) value = (value << 8) | frame[start + i];
      return value;
    endfunction

    // END OF TEST
    function void final_check();
      foreach (qps[key]) begin
        nv_tb_qp qp = qps[key];
        if (qp.sq_pending.size() != 0)
          tb_error($sformatf("model: engine %0d QP %0d has %0d send entries never completed (first index %0d)",
                             qp.engine, qp.qpn, qp.sq_pending.size(), qp.sq_pending[0].index));
        if (qp.rq_pending.size() != 0)
          tb_error($sformatf("model: engine %0d QP %0d has %0d receive entries never completed (first index %0d)",
                             qp.engine, qp.qpn, qp.rq_pending.size(), qp.rq_pending[0].index));
      end
    endfunction
  endclass

  nv_tb_model model;

  function automatic nv_tb_model get_model();
    if (model == null) model = new;
    return model;
  endfunction

  // WRITE BURSTS OF THE MEMORY TAP
  typedef struct {
    int              id;
    longint unsigned addr;
    int              beats;
    logic [1023:0]   data[$];
    logic [127:0]    strb[$];
    realtime         issued;      // time the address was accepted
  } nv_tb_burst_t;

  // Completion entries carried by one completion write, send and receive, in slot order
  function automatic void burst_cqes(nv_tb_burst_t burst, output nv_tb_cqe_t cqes[$]);
    cqes.delete();
    foreach (burst.data[b])
      for (int k = 0; k < LINE_BYTES / CQE_BYTES; k++)
        if (burst.strb[b][CQE_BYTES * k +: CQE_BYTES] == '1)
          cqes.push_back(unpack_cqe(burst.data[b][256 * k +: 256]));
  endfunction

  // The tap reports each write burst to the model and then to every listener
  class nv_tb_write_listener;
    virtual function void address(int engine, int id);
    endfunction

    virtual function void response(int engine, nv_tb_burst_t burst, logic [1:0] resp);
    endfunction

    virtual function void reset(int engine);
    endfunction
  endclass

  nv_tb_write_listener write_listeners[$];

endpackage

// Rebuilds the bursts of one host memory: failed transfers go to the model,
// every write burst at its response to the listeners
module nv_tb_mem_tap
  import nv_tb_pkg::*;
  import nv_tb_model_pkg::*;
#(
  parameter int ENGINE = 0
) (
  input logic          clk,
  input logic          rst_n,
  input logic          awvalid,
  input logic          awready,
  input logic [5:0]    awid,
  input logic [63:0]   awaddr,
  input logic [7:0]    awlen,
  input logic          wvalid,
  input logic          wready,
  input logic [1023:0] wdata,
  input logic [127:0]  wstrb,
  input logic          bvalid,
  input logic          bready,
  input logic [5:0]    bid,
  input logic [1:0]    bresp,
  input logic          arvalid,
  input logic          arready,
  input logic [5:0]    arid,
  input logic [63:0]   araddr,
  input logic [7:0]    arlen,
  input logic          rvalid,
  input logic          rready,
  input logic [5:0]    rid,
  input logic [1:0]    rresp,
  input logic          rlast
);

  localparam int PAYLOAD_WRITE_ID = 'h00;
  localparam int COMPLETION_WRITE_ID = 'h30;
  localparam int LAST_PAYLOAD_READ_ID = 'h21;
  localparam int READBACK_ID = 'h31;

  typedef struct {
    int              id;
    longint unsigned addr;
    int              beats;
    bit              error;
  } read_t;

  nv_tb_burst_t  addresses[$];   // write address taken, data not complete, in AW order
  logic [1023:0] data_q[$];      // write data ahead of its address
  logic [127:0]  strb_q[$];
  nv_tb_burst_t  writes[int][$]; // complete writes by ID, waiting for the response
  read_t         reads[int][$];  // reads by ID, waiting for the last beat

  // FLUSHED, or the error status the drain gives the oldest send
  function automatic bit drain_entry(logic [255:0] bits);
    return bits[135:128] == ST_FLUSHED || (!bits[136] && bits[135:128] == ST_RETRY_EXCEEDED);
  endfunction

  function automatic void write_failed(int id, nv_tb_burst_t b);
    nv_tb_model m = get_model();
    if (id == COMPLETION_WRITE_ID) begin
      bit qp_seen[int];
      foreach (b.data[i])
        for (int k = 0; k < LINE_BYTES / CQE_BYTES; k++)
          if (b.strb[i][CQE_BYTES * k +: CQE_BYTES] == '1) begin
            logic [255:0] bits = b.data[i][256 * k +: 256];
            int qpn = int'(bits[127:112]);
            int status = qp_seen.exists(qpn) || m.completion_failed_qp.exists($sformatf("%0d/%0d", ENGINE, qpn)) ||
                         drain_entry(bits) ? int'(bits[135:128]) : ST_DMA_ERROR;

            // A rewrite that fails puts its ring in error and takes no turn
            if (m.failed_completion.exists(m.entry_key(ENGINE, qpn, bits[136], bits[111:96]))) continue;
            qp_seen[qpn] = 1;
            m.completion_write_failed(ENGINE, bits, status);
          end
    end else if (id == PAYLOAD_WRITE_ID) begin
      longint unsigned lo = b.addr + LINE_BYTES * b.beats;
      longint unsigned hi = b.addr;
      foreach (b.strb[i])
        for (int j = 0; j < LINE_BYTES; j++)
          if (b.strb[i][j]) begin
            longint unsigned byte_addr = b.addr + LINE_BYTES * i + j;
            if (byte_addr < lo) lo = byte_addr;
            if (byte_addr + 1 > hi) hi = byte_addr + 1;
          end
      if (hi > lo) m.payload_write_failed(ENGINE, lo, hi);
    end
  endfunction

  function automatic void read_failed(int id, read_t b);
    nv_tb_model m = get_model();
    if (id <= LAST_PAYLOAD_READ_ID) m.payload_read_failed(ENGINE, b.addr, b.addr + LINE_BYTES * b.beats);
    else if (id == READBACK_ID) m.readback_errors[ENGINE]++;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      addresses.delete();
      data_q.delete();
      strb_q.delete();
      writes.delete();
      reads.delete();
      foreach (write_listeners[i]) write_listeners[i].reset(ENGINE);
    end else begin
      if (awvalid && awready) begin
        nv_tb_burst_t b;
        b.id = awid;
        b.addr = {awaddr[63:7], 7'd0};
        b.beats = awlen + 1;
        b.issued = $realtime;
        addresses.push_back(b);
        foreach (write_listeners[i]) write_listeners[i].address(ENGINE, awid);
      end
      if (wvalid && wready) begin
        data_q.push_back(wdata);
        strb_q.push_back(wstrb);
      end

      // Write data follows the address order
      while (addresses.size() != 0 && data_q.size() != 0) begin
        addresses[0].data.push_back(data_q.pop_front());
        addresses[0].strb.push_back(strb_q.pop_front());
        if (addresses[0].data.size() == addresses[0].beats) begin
          automatic nv_tb_burst_t b = addresses.pop_front();
          writes[b.id].push_back(b);
        end
      end
      if (bvalid && bready && writes.exists(bid) && writes[bid].size() != 0) begin
        automatic nv_tb_burst_t b = writes[bid].pop_front();
        if (bresp != 2'b00) write_failed(bid, b);
        foreach (write_listeners[i]) write_listeners[i].response(ENGINE, b, bresp);
      end

      if (arvalid && arready) begin
        read_t b;
        b.id = arid;
        b.addr = {araddr[63:7], 7'd0};
        b.beats = arlen + 1;
        b.error = 0;
        reads[arid].push_back(b);
      end
      if (rvalid && rready && reads.exists(rid) && reads[rid].size() != 0) begin
        if (rresp != 2'b00) reads[rid][0].error = 1;
        if (rlast) begin
          automatic read_t b = reads[rid].pop_front();
          if (b.error) read_failed(rid, b);
        end
      end
    end
  end

endmodule

bind nv_tb_axi_mem nv_tb_mem_tap #(
  .ENGINE (ENGINE)
) u_mem_tap (
  .clk     (clk),
  .rst_n   (rst_n),
  .awvalid (awvalid),
  .awready (awready),
  .awid    (awid),
  .awaddr  (awaddr),
  .awlen   (awlen),
  .wvalid  (wvalid),
  .wready  (wready),
  .wdata   (wdata),
  .wstrb   (wstrb),
  .bvalid  (bvalid),
  .bready  (bready),
  .bid     (bid),
  .bresp   (bresp),
  .arvalid (arvalid),
  .arready (arready),
  .arid    (arid),
  .araddr  (araddr),
  .arlen   (arlen),
  .rvalid  (rvalid),
  .rready  (rready),
  .rid     (rid),
  .rresp   (rresp),
  .rlast   (rlast)
);
