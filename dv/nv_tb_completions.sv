// Top-level tests of completion rings: wrap, overrun, failed writes and rate
package nv_tb_completions_pkg;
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
  import nv_tb_hot_pkg::*;

  localparam int CPL_WRITE_ID = 'h30;
  localparam int ENTRIES_PER_LINE = LINE_BYTES / CQE_BYTES;

  // WRITE BEATS FROM THE MEMORY TAP
  typedef struct {
    int              engine;
    int              id;
    longint unsigned addr;
    logic [1023:0]   data;
    logic [127:0]    strb;
    bit              error;
    realtime         issued;        // address of its burst accepted
    realtime         answered;      // response of its burst
    longint unsigned burst_addr;
    int              burst_beats;
  } nv_tb_write_beat_t;

  bit                snoop_on;
  nv_tb_write_beat_t snooped[$];
  int                completion_writes_open[2];      // completion bursts waiting for their response
  int                completion_writes_abandoned[2]; // of those, dropped by an engine reset
  longint unsigned   completion_beats[2];            // completion beats answered

  // Every answered write beat of both memories, once the checks have started
  class nv_tb_cq_listener extends nv_tb_write_listener;
    virtual function void address(int engine, int id);
      if (snoop_on && id == CPL_WRITE_ID) completion_writes_open[engine]++;
    endfunction

    virtual function void response(int engine, nv_tb_burst_t burst, logic [1:0] resp);
      if (!snoop_on) return;
      if (burst.id == CPL_WRITE_ID) begin
        completion_writes_open[engine]--;
        completion_beats[engine] += burst.beats;
      end
      foreach (burst.data[i]) begin
        nv_tb_write_beat_t w;
        w.engine = engine;
        w.id = burst.id;
        w.addr = burst.addr + i * LINE_BYTES;
        w.data = burst.data[i];
        w.strb = burst.strb[i];
        w.error = resp != 2'b00;
        w.issued = burst.issued;
        w.answered = $realtime;
        w.burst_addr = burst.addr;
        w.burst_beats = burst.beats;
        snooped.push_back(w);
      end
    endfunction

    virtual function void reset(int engine);
      completion_writes_abandoned[engine] += completion_writes_open[engine];
      completion_writes_open[engine] = 0;
    endfunction
  endclass

  function automatic bit cqe_phase(logic [255:0] bits);
    return bits[248];
  endfunction

  // RING STATE AS THE TESTBENCH SEES IT
  class nv_tb_cq_ring;
    int              engine;
    int              cq;
    longint unsigned base;
    int              log_size;
    longint unsigned written;          // completions written, one per new slot
    longint unsigned consumer;         // next slot the poller reads
    longint unsigned returned;         // slots returned through CQ_DOORBELL
    longint unsigned posted;           // work entries posted on queues of this CQ
    longint unsigned completed;        // of those, completed or known dropped
    bit              held;             // software does not poll this ring
    logic [255:0]    shadow[int];      // last content written to each slot
    logic [255:0]    failed[int];      // slots whose write failed, waiting for the rewrite
    int              failed_status[int];  // status the rewrite of each must carry
    int              rewrites;
    int              repeats;
    int unsigned     failed_index[int];  // ring index each failed slot was written at
    bit              issued[string];     // entries of any completion write issued to the ring

    // Error state: set by the first failed rewrite, cleared by CQ_CMD
    bit              in_error;
    int unsigned     error_index;
    int              error_slot;
    int              pending_at_error;   // failed entries of other writes not yet answered again
    realtime         error_from[$];      // error response that stopped the ring
    realtime         error_until[$];     // CQ_CMD that set it up again, 0 while in error
    int              late_writes;        // completion writes issued inside those windows

    function int size();
      return 1 << log_size;
    endfunction

    function bit holds(longint unsigned addr);
      return addr >= base && addr < base + size() * CQE_BYTES;
    endfunction

    function void clear();
      written = 0;
      consumer = 0;
      returned = 0;
      posted = 0;
      completed = 0;
      shadow.delete();
      failed.delete();
      failed_status.delete();
      failed_index.delete();
      issued.delete();
      in_error = 0;
      error_index = 0;
      error_slot = -1;
      pending_at_error = 0;
    endfunction

    // A completion write issued while the ring was in error
    function bit issued_in_error(realtime issued);
      foreach (error_from[i])
        if (issued > error_from[i] && (error_until[i] == 0 || issued < error_until[i])) return 1;
      return 0;
    endfunction
  endclass

  // An entry whose first write got an error response
  class nv_tb_failed_entry;
    int           engine;
    int           cq;
    int           slot;
    nv_tb_cqe_t   entry;
    int           beat_entries;
    int           rewrite_status;
    bit           rewritten;
  endclass

  // Status rules of a QP drained for a failed completion write
  class nv_tb_taken_qp;
    int rewrite_status[string];   // by queue and index
    bit flushed[2];
    int dma_errors[2];
    int error_sends;              // failed sends written again with DMA_ERROR
    int count[2][5];
  endclass

  class nv_tb_completions extends nv_tb_hot;
    nv_tb_cq_ring      cq_rings[int];       // key engine * 256 + CQ
    nv_tb_failed_entry failures[$];
    nv_tb_taken_qp     taken[int];          // key engine * 65536 + QPN
    int                beat_histogram[int]; // entries a completion write beat
    longint unsigned   cpl_count;
    longint unsigned   cpl_first_cycle;
    longint unsigned   cpl_last_cycle;
    longint unsigned   cpl_cycles[$];       // cycle of every completion polled
    bit                doorbell_busy[2];    // the poller is returning slots

    function new();
      nv_tb_cq_listener listener;
      super.new();
      listener = new;
      write_listeners.push_back(listener);
      case (test_name)
        "cq_ring_wrap", "cq_write_beat", "cq_rewrite_fail_twice": timer_defaults(16, 64);
        "cq_rate": timer_defaults(32, 128);
        "cq_engine_reset": timer_defaults(16, 64, 3);
        default: ;
      endcase
    endfunction

    // RINGS
    function nv_tb_cq_ring ring(int e, int cq);
      if (!cq_rings.exists(e * 256 + cq)) return null;
      return cq_rings[e * 256 + cq];
    endfunction

    // A ring at a chosen byte offset from a 4 KB boundary, which must be a
    // multiple of its size. The host's table gets it too unless it is held.
    task cq_create(input int e, input int cq, input int log_size, input longint unsigned offset = 0,
                   input bit held = 0);
      nv_tb_cq_ring r = new;
      longint unsigned bytes = (64'd1 << log_size) * CQE_BYTES;
      if (offset % bytes != 0) tb_error($sformatf("cq_create: CQ %0d of %0d bytes at offset %0d", cq, bytes, offset));
      r.engine = e;
      r.cq = cq;
      r.log_size = log_size;
      r.base = get_store(e).alloc(bytes + offset, bytes < 4096 ? 4096 : bytes, 0) + offset;
      r.held = held;
      r.clear();
      get_store(e).fill(r.base, bytes, 8'h00);
      void'(get_store(e).add_region(r.base, bytes, $sformatf("CQ %0d ring", cq)));
      cq_rings[e * 256 + cq] = r;
      cq_command(r);
      if (!held) begin
        cq_ring_t h;
        h.base = r.base;
        h.log = log_size;
        h.consumer = 0;
        h.region = -1;
        hosts[e].cqs[cq] = h;
      end
    endtask

    task cq_command(nv_tb_cq_ring r);
      hosts[r.engine].lock();
      hosts[r.engine].reg_write(REG_CQ_BASE_LO, r.base[31:0]);
      hosts[r.engine].reg_write(REG_CQ_BASE_HI, r.base[63:32]);
      hosts[r.engine].reg_write(REG_CQ_LOG, r.log_size);
      hosts[r.engine].reg_write(REG_CQ_CMD, r.cq);
      hosts[r.engine].unlock();
    endtask

    // The doorbell carries 16 bits, the count returned keeps counting past them
    task cq_doorbell(nv_tb_cq_ring r, longint unsigned consumer);
      r.returned += (consumer - r.returned) & 16'hFFFF;
      hosts[r.engine].reg_write(REG_CQ_DOORBELL, {8'd0, 8'(r.cq), 16'(consumer)});
    endtask

    // WRITE CHECK
    // Every completion write is held against the ring sequence: a new entry
    // goes to slot (written mod size) with that pass's phase and only into a
    // slot software has returned, a failed entry comes back once, and nothing
    // else lands in a ring. Of the entries of one failed write, the first of
    // each QP comes back with DMA_ERROR unless the drain wrote it (FLUSHED or
    // a send's RETRY_EXCEEDED) or an earlier write of the QP failed, and every
    // other one with its own status.
    function nv_tb_cq_ring ring_at(int e, longint unsigned addr);
      foreach (cq_rings[key])
        if (cq_rings[key].engine == e && cq_rings[key].holds(addr)) return cq_rings[key];
      return null;
    endfunction

    function void check_beat(nv_tb_write_beat_t b);
      int entries = 0;
      nv_tb_failed_entry beat_failures[$];
      for (int k = 0; k < ENTRIES_PER_LINE; k++) begin
        logic [31:0] strobes = b.strb[CQE_BYTES * k +: CQE_BYTES];
        longint unsigned addr = b.addr + CQE_BYTES * k;
        nv_tb_cq_ring r;
        if (strobes == 0) continue;
        r = ring_at(b.engine, addr);
        if (b.id != CPL_WRITE_ID) begin
          if (r != null)
            tb_error($sformatf("cq: engine %0d write ID 0x%0h into CQ %0d slot %0d", b.engine, b.id, r.cq,
                               (addr - r.base) / CQE_BYTES));
          continue;
        end
        entries++;
        if (r == null) begin
          tb_error($sformatf("cq: engine %0d completion write to 0x%0h, outside every ring", b.engine, addr));
          continue;
        end
        if (strobes != '1) begin
          tb_error($sformatf("cq: engine %0d CQ %0d slot %0d written in part (strobes %08h)", b.engine, r.cq,
                             (addr - r.base) / CQE_BYTES, strobes));
          continue;
        end
        if (r.issued_in_error(b.issued)) begin
          r.late_writes++;
          tb_error($sformatf("cq: engine %0d CQ %0d slot %0d: completion write issued at %0t, after the error response at %0t that put the ring in error",
                             b.engine, r.cq, (addr - r.base) / CQE_BYTES, b.issued, r.error_from[$]));
        end
        check_entry_write(r, int'((addr - r.base) / CQE_BYTES), b.data[256 * k +: 256], b, beat_failures);
      end
      if (b.id == CPL_WRITE_ID && entries > 0)
        beat_histogram[entries] = beat_histogram.exists(entries) ? beat_histogram[entries] + 1 : 1;

      // Rewrite status of each failed entry
      begin
        bit qp_seen[int];
        foreach (beat_failures[i]) begin
          nv_tb_failed_entry f = beat_failures[i];
          nv_tb_cq_ring r = ring(f.engine, f.cq);
          f.beat_entries = entries;
          f.rewrite_status = qp_seen.exists(f.entry.qpn) || taken.exists(f.engine * 65536 + f.entry.qpn) ||
                             drain_entry(f.entry) ? f.entry.status : ST_DMA_ERROR;
          qp_seen[f.entry.qpn] = 1;
          r.failed_status[f.slot] = f.rewrite_status;
          take_over(f.engine, f.entry, f.rewrite_status);
        end
      end
    endfunction

    // FLUSHED, or the error status the drain gives the oldest send
    function bit drain_entry(nv_tb_cqe_t c);
      return c.status == ST_FLUSHED || (!c.recv && c.status == ST_RETRY_EXCEEDED);
    endfunction

    function void check_entry_write(nv_tb_cq_ring r, int slot, logic [255:0] bits, nv_tb_write_beat_t b,
                                    ref nv_tb_failed_entry beat_failures[$]);
      nv_tb_cqe_t c = unpack_cqe(bits);
      bit error = b.error;
      string where = $sformatf("cq: engine %0d CQ %0d slot %0d", r.engine, r.cq, slot);
      int next_slot = int'(r.written & (r.size() - 1));
      bit phase = !r.written[r.log_size];
      r.issued[$sformatf("%0d/%0d/%0d", c.qpn, c.recv, c.index)] = 1;

      // Rewrite of an entry whose write failed
      if (r.failed.exists(slot)) begin
        nv_tb_cqe_t f = unpack_cqe(r.failed[slot]);
        int status = r.failed_status.exists(slot) ? r.failed_status[slot] : ST_DMA_ERROR;
        bit match;
        if (status == ST_DMA_ERROR)
          match = c.status == ST_DMA_ERROR && c.wr_id == f.wr_id && c.index == f.index && c.qpn == f.qpn &&
                  c.recv == f.recv && cqe_phase(bits) == cqe_phase(r.failed[slot]) && c.reserved_ok &&
                  (f.recv || c.byte_count == f.byte_count);
        else
          match = bits == r.failed[slot];
        if (!match)
          tb_error($sformatf("%s rewritten as QPN %0d %s index %0d wr_id 0x%0h bytes %0d %s phase %0d, expected the failed entry (QPN %0d %s index %0d wr_id 0x%0h bytes %0d %s) with %s",
                             where, c.qpn, c.recv ? "recv" : "send", c.index, c.wr_id, c.byte_count,
                             status_name(c.status), cqe_phase(bits), f.qpn, f.recv ? "recv" : "send", f.index, f.wr_id,
                             f.byte_count, status_name(f.status),
                             status == ST_DMA_ERROR ? "DMA_ERROR" : "every bit unchanged"));
        r.failed.delete(slot);
        r.failed_status.delete(slot);
        foreach (failures[i])
          if (failures[i].engine == r.engine && failures[i].cq == r.cq && failures[i].slot == slot)
            failures[i].rewritten = 1;
        r.rewrites++;
        if (!error) r.shadow[slot] = bits;
        else ring_error(r, slot, b);
        return;
      end

      // The next completion of the ring
      if (slot == next_slot && !(r.shadow.exists(slot) && r.shadow[slot] == bits)) begin
        if (cqe_phase(bits) != phase)
          tb_error($sformatf("%s: completion %0d written with phase %0d, expected %0d", where, r.written,
                             cqe_phase(bits), phase));
        if (longint'(r.written) - longint'(r.returned) >= r.size())
          tb_error($sformatf("%s: completion %0d written while software has returned only %0d slots (ring of %0d)",
                             where, r.written, r.returned, r.size()));
        r.written++;
        if (error) begin
          nv_tb_failed_entry f = new;
          r.failed_index[slot] = (r.written - 1) & 16'hFFFF;
          f.engine = r.engine;
          f.cq = r.cq;
          f.slot = slot;
          f.entry = c;
          r.failed[slot] = bits;
          failures.push_back(f);
          beat_failures.push_back(f);
        end else begin
          r.shadow[slot] = bits;
        end
        return;
      end

      // The same bytes again, which software cannot tell from the first write
      if (r.shadow.exists(slot) && r.shadow[slot] == bits) begin
        r.repeats++;
        return;
      end
      tb_error($sformatf("%s written (QPN %0d %s index %0d %s phase %0d), but the next completion goes to slot %0d",
                         where, c.qpn, c.recv ? "recv" : "send", c.index, status_name(c.status), cqe_phase(bits),
                         next_slot));
    endfunction

    // RING ERROR
    // The first rewrite that fails stops the ring at its slot. Failed
    // entries of other writes still waiting for their rewrite are counted,
    // since the rule is about those rewrites.
    function void ring_error(nv_tb_cq_ring r, int slot, nv_tb_write_beat_t b);
      if (r.in_error) return;
      r.in_error = 1;
      r.error_slot = slot;
      r.error_index = r.failed_index.exists(slot) ? r.failed_index[slot] : 0;
      r.error_from.push_back(b.answered);
      r.error_until.push_back(0);
      r.pending_at_error = 0;
      foreach (r.failed[other]) begin
        longint unsigned addr = r.base + other * CQE_BYTES;
        if (other != slot && !(addr >= b.burst_addr && addr < b.burst_addr + b.burst_beats * LINE_BYTES))
          r.pending_at_error++;
      end
      $display("[%0t] cq: engine %0d CQ %0d in error at slot %0d (index %0d), %0d failed entries of other writes waiting",
               $time, r.engine, r.cq, slot, r.error_index, r.pending_at_error);
    endfunction

    function void drain_snooped();
      while (snooped.size() != 0) check_beat(snooped.pop_front());
    endfunction

    // DRAINED QPS
    // From a failed completion write on, the test judges the QP's entries
    // itself: a failed entry reads the status of its rewrite, the send queue
    // has one error completion, and FLUSHED ends each queue.
    function void take_over(int e, nv_tb_cqe_t c, int rewrite_status);
      int key = e * 65536 + c.qpn;
      if (!taken.exists(key)) begin
        taken[key] = new;
        model.expect_drain(e, c.qpn, ST_DMA_ERROR);
      end
      taken[key].rewrite_status[$sformatf("%0d/%0d", c.recv, c.index)] = rewrite_status;
      if (!c.recv && rewrite_status == ST_DMA_ERROR) taken[key].error_sends++;
    endfunction

    function void taken_completion(int e, nv_tb_cqe_t c);
      nv_tb_taken_qp t = taken[e * 65536 + c.qpn];
      nv_tb_qp qp = model.find(e, c.qpn);
      string where = $sformatf("cq: engine %0d CQ %0d slot %0d QPN %0d %s index %0d", e, c.cq, c.slot, c.qpn,
                               c.recv ? "recv" : "send", c.index);
      string failed_key = $sformatf("%0d/%0d", c.recv, c.index);
      string model_key = model.entry_key(e, c.qpn, c.recv, c.index);
      int rewrite = t.rewrite_status.exists(failed_key) ? t.rewrite_status[failed_key] : -1;
      int normal;
      model.completions_seen[e]++;

      // The model's error tap applies the same rule on its own
      if (model.failed_completion.exists(model_key) != (rewrite >= 0) ||
          (rewrite >= 0 && model.failed_completion[model_key] != rewrite))
        tb_error($sformatf("%s: the completion tap expects the rewrite %s, the model's error tap %s", where,
                           rewrite >= 0 ? status_name(rewrite) : "none",
                           model.failed_completion.exists(model_key) ? status_name(model.failed_completion[model_key])
                                                                     : "none"));
      model.failed_completion.delete(model_key);
      if (!c.reserved_ok) tb_error($sformatf("%s has nonzero reserved bits", where));
      if (c.status <= ST_FLUSHED) t.count[c.recv][c.status]++;
      if (c.recv) begin
        nv_tb_recv_entry entry;
        nv_tb_qp peer = model.find(qp.peer_engine, qp.peer_qpn);
        if (qp.rq_pending.size() == 0) begin
          tb_error($sformatf("%s: extra receive completion", where));
          return;
        end
        entry = qp.rq_pending.pop_front();
        get_store(e).close_region(entry.region);
        qp.recv_done++;
        if (c.index != entry.index || c.wr_id != entry.wr_id)
          tb_error($sformatf("%s wr_id 0x%0h, expected index %0d wr_id 0x%0h", where, c.wr_id, entry.index,
                             entry.wr_id));
        normal = -1;
        if (peer != null && entry.position < peer.messages.size())
          normal = peer.messages[entry.position].length > entry.length ? ST_LENGTH_ERROR : ST_OK;
        if (c.status <= ST_FLUSHED) qp.status_count[c.status]++;
        if (c.status == ST_OK && normal == ST_OK) begin
          nv_tb_message sent = peer.messages[entry.position];
          if (c.byte_count != sent.length[31:0])
            tb_error($sformatf("%s byte count %0d, expected the message length %0d", where, c.byte_count, sent.length));
          if (!entry.checked) void'(model.compare_buffer(e, entry, peer.engine, sent, peer.mtu_log, where));
          entry.checked = 1;
        end
      end else begin
        nv_tb_send_entry entry;
        if (qp.sq_pending.size() == 0) begin
          tb_error($sformatf("%s: extra send completion", where));
          return;
        end
        entry = qp.sq_pending.pop_front();
        qp.send_done++;
        if (c.index != entry.index || c.wr_id != entry.wr_id || c.byte_count != entry.length[31:0])
          tb_error($sformatf("%s wr_id 0x%0h bytes %0d, expected index %0d wr_id 0x%0h bytes %0d", where, c.wr_id,
                             c.byte_count, entry.index, entry.wr_id, entry.length));
        normal = entry.msn < 0 ? ST_LENGTH_ERROR : ST_OK;
        if (c.status <= ST_FLUSHED) qp.status_count[c.status]++;
      end

      if (rewrite == ST_DMA_ERROR) begin
        if (c.status != ST_DMA_ERROR)
          tb_error($sformatf("%s: its first write failed as the QP's first entry in that write, so it must read DMA_ERROR, not %s",
                             where, status_name(c.status)));
        t.dma_errors[c.recv]++;
        return;
      end

      // Written again with its own status, then held to the queue's rules
      if (rewrite >= 0 && c.status != rewrite)
        tb_error($sformatf("%s: its first write failed behind another entry of the QP or as a drain entry, so it must read its own %s, not %s",
                           where, status_name(rewrite), status_name(c.status)));
      if (t.flushed[c.recv]) begin
        if (c.status != ST_FLUSHED)
          tb_error($sformatf("%s %s after the queue's drain began, expected FLUSHED", where, status_name(c.status)));
        return;
      end
      if (c.status == ST_FLUSHED) begin
        t.flushed[c.recv] = 1;
        return;
      end
      if (!c.recv && c.status == ST_DMA_ERROR && t.error_sends == 0 && t.dma_errors[0] == 0) begin
        t.dma_errors[0]++;
        t.flushed[0] = 1;
        return;
      end
      if (c.status != normal)
        tb_error($sformatf("%s %s, expected %s, FLUSHED%s", where, status_name(c.status),
                           normal < 0 ? "no completion before the drain" : status_name(normal),
                           !c.recv && t.error_sends == 0 ? " or one DMA_ERROR" : ""));
    endfunction

    // POLLING
    // One poller for both engines: the tap is checked first, then every ring
    // not held is read up to its first slot without the current phase, and
    // one doorbell returns the slots read.
    function void account(int e, nv_tb_cqe_t c);
      nv_tb_cq_ring r = ring(e, c.cq);
      r.completed++;
      if (hosts[e].rings.exists(c.qpn)) begin
        if (c.recv) hosts[e].rings[c.qpn].rq_outstanding--;
        else hosts[e].rings[c.qpn].sq_outstanding--;
      end
      if (cpl_count == 0) cpl_first_cycle = cycle;
      cpl_last_cycle = cycle;
      cpl_count++;
      cpl_cycles.push_back(cycle);
    endfunction

    function void handle_completion(int e, nv_tb_cqe_t c);
      account(e, c);
      if (taken.exists(e * 65536 + c.qpn)) taken_completion(e, c);
      else model.completion(e, c);
    endfunction

    // Reads slot consumer of a ring, returns 0 when its phase is not the current one
    function bit read_slot(nv_tb_cq_ring r, output nv_tb_cqe_t c);
      nv_tb_store store = get_store(r.engine);
      longint unsigned addr = r.base + (r.consumer & (r.size() - 1)) * CQE_BYTES;
      bit phase = !r.consumer[r.log_size];
      if ((store.read_byte(addr + 31) & 1) != phase) return 0;
      c = decode_cqe(store, addr);
      c.cq = r.cq;
      c.slot = r.consumer & 16'hFFFF;
      r.consumer = (r.consumer + 1) & 16'hFFFF;
      return 1;
    endfunction

    task run_pollers();
      forever begin
        nv_tb_cq_ring list[$];
        drain_snooped();
        foreach (cq_rings[key]) if (!cq_rings[key].held) list.push_back(cq_rings[key]);
        foreach (list[i]) begin
          nv_tb_cqe_t c;
          int count = 0;
          while (count < list[i].size() && read_slot(list[i], c)) begin
            handle_completion(list[i].engine, c);
            count++;
          end
          if (count != 0) begin
            if (hosts[list[i].engine].cqs.exists(list[i].cq))
              hosts[list[i].engine].cqs[list[i].cq].consumer = list[i].consumer;
            doorbell_busy[list[i].engine] = 1;
            cq_doorbell(list[i], list[i].consumer);
            doorbell_busy[list[i].engine] = 0;
          end
        end
        @(tick);
      end
    endtask

    // Stops the host's own pollers and starts the tap and this class's poller
    task start_checks();
      // The host pollers start at the first tick of the test
      @(tick);
      hosts[0].poll_enable = 0;
      hosts[1].poll_enable = 0;
      repeat (2) @(tick);
      snooped.delete();
      snoop_on = 1;
      fork
        run_pollers();
      join_none
    endtask

    // Connections qa[i] to qb[i] with random PSNs, B's completions on cq_b
    task open_pairs(input int qa[$], input int qb[$], input int mtu_log, input int ring_log, input int scq_a,
                    input int rcq_a, input int cq_b);
      foreach (qa[i]) begin
        logic [23:0] psn_ab = $urandom;
        logic [23:0] psn_ba = $urandom;
        host_qp_open(1, qb[i], qa[i], mtu_log, ring_log, ring_log, psn_ba, psn_ab, cq_b, cq_b);
        host_qp_open(0, qa[i], qb[i], mtu_log, ring_log, ring_log, psn_ab, psn_ba, scq_a, rcq_a);
      end
    endtask

    // POSTING
    // Every post carries a random 64-bit wr_id. A post waits until the
    // entries outstanding on its CQ leave room for its completion, as
    // software sizes its rings.
    function longint unsigned random_wr_id();
      return {32'($urandom), 32'($urandom)};
    endfunction

    task wait_cq_room(input int e, input int cq, input int count = 1);
      nv_tb_cq_ring r = ring(e, cq);
      if (r.held) return;
      while (r.posted - r.completed + count > r.size()) @(tick);
    endtask

    task post_one(input int e, input int qpn, input bit recv, input longint unsigned length);
      nv_tb_qp qp = model.find(e, qpn);
      int cq = recv ? qp.rcq : qp.scq;
      longint unsigned addr = get_store(e).alloc(length, 128, $urandom % 128);
      nv_tb_cq_ring r = ring(e, cq);
      wait_cq_room(e, cq);
      r.posted++;
      if (recv) hosts[e].post_recv(qpn, random_wr_id(), addr, length);
      else hosts[e].post_send(qpn, random_wr_id(), addr, length);
    endtask

    // Entries first, one doorbell after them
    task post_batch(input int e, input int qpn, input bit recv, input longint unsigned lengths[$]);
      nv_tb_host host = hosts[e];
      nv_tb_qp qp = model.find(e, qpn);
      nv_tb_cq_ring r = ring(e, recv ? qp.rcq : qp.scq);
      int ring_log = recv ? host.rings[qpn].rq_log : host.rings[qpn].sq_log;
      wait_cq_room(e, r.cq, lengths.size());
      host.lock();
      foreach (lengths[i]) begin
        longint unsigned addr = get_store(e).alloc(lengths[i], 128, $urandom % 128);
        longint unsigned wr_id = random_wr_id();
        while ((recv ? host.rings[qpn].rq_outstanding : host.rings[qpn].sq_outstanding) >= (1 << ring_log)) @(tick);
        r.posted++;
        if (recv) begin
          longint unsigned slot = host.rings[qpn].rq_producer & ((1 << ring_log) - 1);
          host.write_entry(host.rings[qpn].rq_base + slot * WQE_BYTES, wr_id, addr, lengths[i]);
          void'(model.post_recv(e, qpn, wr_id, addr, lengths[i]));
          host.rings[qpn].rq_producer = (host.rings[qpn].rq_producer + 1) & 16'hFFFF;
          host.rings[qpn].rq_outstanding++;
        end else begin
          host.write_send_entry(qpn, wr_id, addr, lengths[i]);
        end
      end
      if (recv) host.reg_write(REG_RQ_DOORBELL, {4'd0, 12'(qpn), 16'(host.rings[qpn].rq_producer)});
      else host.reg_write(REG_SQ_DOORBELL, {4'd0, 12'(qpn), 16'(host.rings[qpn].sq_producer)});
      host.unlock();
    endtask

    // One message: the receive entry first, then the send
    task send_message(input int src, input int qpn_src, input int qpn_dst, input longint unsigned length,
                 input longint unsigned spare);
      post_one(1 - src, qpn_dst, 1, length + spare);
      post_one(src, qpn_src, 0, length);
    endtask

    // END CHECKS OF THE RINGS
    // Completions written match CQ_STAT's producer and what software polled,
    // and every failed entry came back.
    task check_rings(input string what);
      foreach (cq_rings[key]) begin
        nv_tb_cq_ring r = cq_rings[key];
        bit overrun;
        int unsigned producer;
        hosts[r.engine].cq_stat(r.cq, overrun, producer);
        if (producer != (r.written & 16'hFFFF) || (!r.held && r.consumer != (r.written & 16'hFFFF)))
          tb_error($sformatf("%s: engine %0d CQ %0d: CQ_STAT producer %0d, %0d completions written, %0d polled", what,
                             r.engine, r.cq, producer, r.written, r.consumer));
        if (r.in_error)
          tb_error($sformatf("%s: engine %0d CQ %0d is still in error at index %0d", what, r.engine, r.cq,
                             r.error_index));
        else if (r.failed.size() != 0)
          tb_error($sformatf("%s: engine %0d CQ %0d has %0d failed entries never written again", what, r.engine, r.cq,
                             r.failed.size()));
      end
    endtask

    function string histogram_line();
      string line = "";
      foreach (beat_histogram[n]) line = {line, $sformatf(" %0d:%0d", n, beat_histogram[n])};
      return line == "" ? " none" : line;
    endfunction

    function string ring_line();
      string line = "";
      foreach (cq_rings[key])
        line = {line, $sformatf(" %s CQ %0d (%0d entries) %0d written, %0d passes, %0d repeated;",
                                cq_rings[key].engine == 0 ? "A" : "B", cq_rings[key].cq, cq_rings[key].size(),
                                cq_rings[key].written, cq_rings[key].written >> cq_rings[key].log_size,
                                cq_rings[key].repeats)};
      return line;
    endfunction

    // WRAP ON SMALL RINGS
    // Rings of 2 to 32 entries, one of them in the upper half of a line, each
    // shared by the send and receive queues of several QPs. Messages of 0 to
    // 3 MTUs in both directions wrap every ring many times.
    task test_cq_ring_wrap();
      int qa[$] = '{10, 11, 12, 13, 14, 15};
      int qb[$] = '{20, 21, 22, 23, 24, 25};
      int scq_a[$] = '{1, 1, 2, 3, 3, 3};
      int rcq_a[$] = '{1, 1, 3, 2, 3, 1};
      int scq_b[$] = '{4, 4, 1, 1, 5, 5};
      int rcq_b[$] = '{4, 1, 1, 5, 5, 1};
      int messages = 400;
      void'($value$plusargs("CQ_MESSAGES=%d", messages));
      start_checks();
      cq_create(0, 1, 1, 64);
      cq_create(0, 2, 2, 128);
      cq_create(0, 3, 3, 256);
      cq_create(1, 1, 2, 0);
      cq_create(1, 4, 1, 0);
      cq_create(1, 5, 5, 1024);
      foreach (qa[i]) begin
        logic [23:0] psn_ab = $urandom;
        logic [23:0] psn_ba = $urandom;
        host_qp_open(1, qb[i], qa[i], 10, 2, 2, psn_ba, psn_ab, scq_b[i], rcq_b[i]);
        host_qp_open(0, qa[i], qb[i], 10, 2, 2, psn_ab, psn_ba, scq_a[i], rcq_a[i]);
      end
      for (int m = 0; m < messages; m++) begin
        int i = $urandom % qa.size();
        int src = $urandom % 2;
        int kind = $urandom % 4;
        longint unsigned length = kind == 0 ? 0 : kind == 3 ? rand_range(1025, 3072) : rand_range(1, 1024);
        send_message(src, src == 0 ? qa[i] : qb[i], src == 0 ? qb[i] : qa[i], length, rand_range(0, 64));
      end
      wait_idle("cq_ring_wrap");
      repeat (500) @(tick);
      drain_snooped();
      check_rings("cq_ring_wrap");
      $display("figure: cq_ring_wrap %0d messages, %0d completions polled;%s completion write beats by entries:%s",
               messages, cpl_count, ring_line(), histogram_line());
      foreach (cq_rings[key])
        if (cq_rings[key].written >> cq_rings[key].log_size < 3)
          tb_error($sformatf("cq_ring_wrap: engine %0d CQ %0d went round only %0d times", cq_rings[key].engine,
                             cq_rings[key].cq, cq_rings[key].written >> cq_rings[key].log_size));
    endtask

    // OVERRUN
    // A ring of 8 entries that software stops reading. Exactly the first 8
    // completions are written, each queue's dropped entries are the tail of
    // what it completed, and HI_CQ_OVERRUN counts the rest. Returning 4 slots
    // lets exactly 4 more in on the second pass, returning all lets traffic
    // flow again with the flag still set, and CQ_CMD clears it.
    task overrun_round(input int qa[$], input int qb[$], input int per_queue, input bit held);
      longint unsigned lengths[$];
      foreach (qa[i]) begin
        lengths.delete();
        for (int m = 0; m < per_queue; m++) lengths.push_back(rand_range(0, 2000));
        post_batch(0, qa[i], 1, lengths);
        post_batch(1, qb[i], 1, lengths);
      end
      settle();
      foreach (qa[i]) begin
        lengths.delete();
        for (int m = 0; m < per_queue; m++) lengths.push_back(rand_range(0, 2000));
        post_batch(0, qa[i], 0, lengths);
        lengths.delete();
        for (int m = 0; m < per_queue; m++) lengths.push_back(rand_range(0, 2000));
        post_batch(1, qb[i], 0, lengths);
      end
    endtask

    // Waits until the counter and the producer index stop at their values
    task wait_overrun(input int unsigned overruns, input int unsigned producer, input string what);
      int unsigned seen;
      bit flag;
      int unsigned index;
      for (int i = 0; i < 400; i++) begin
        counter(0, "HI_CQ_OVERRUN", seen);
        hosts[0].cq_stat(6, flag, index);
        if (seen >= overruns && index >= producer) break;
        repeat (250) @(tick);
      end
      repeat (3000) @(tick);
      drain_snooped();
      counter(0, "HI_CQ_OVERRUN", seen);
      hosts[0].cq_stat(6, flag, index);
      $display("figure: cq_overrun_lines %s: HI_CQ_OVERRUN %0d, CQ_STAT overrun %0d producer %0d, %0d completions written",
               what, seen, flag, index, ring(0, 6).written);
      if (seen != overruns || !flag || index != producer || ring(0, 6).written != producer)
        tb_error($sformatf("cq_overrun_lines %s: HI_CQ_OVERRUN %0d, overrun %0d, producer %0d, %0d written; expected %0d, 1, %0d, %0d",
                           what, seen, flag, index, ring(0, 6).written, overruns, producer, producer));
    endtask

    // Software reads the slots the engine wrote, then the model drops the
    // entries that were not written, which must be the tails of their queues
    task take_written(input int count, input int qa[$], input int dropped, input string what);
      nv_tb_cq_ring r = ring(0, 6);
      int left = 0;
      for (int i = 0; i < count; i++) begin
        nv_tb_cqe_t c;
        if (!read_slot(r, c)) begin
          tb_error($sformatf("cq_overrun_lines %s: slot %0d has not the phase of completion %0d", what,
                             r.consumer & (r.size() - 1), r.consumer));
          break;
        end
        handle_completion(0, c);
      end
      begin
        nv_tb_cqe_t c;
        if (read_slot(r, c)) begin
          tb_error($sformatf("cq_overrun_lines %s: slot %0d holds a completion beyond the %0d written", what,
                             c.slot & (r.size() - 1), count));
          r.consumer = (r.consumer - 1) & 16'hFFFF;
        end
      end
      foreach (qa[i]) begin
        nv_tb_qp qp = model.find(0, qa[i]);
        left += qp.sq_pending.size() + qp.rq_pending.size();
        while (qp.sq_pending.size() != 0) begin
          void'(qp.sq_pending.pop_front());
          hosts[0].rings[qa[i]].sq_outstanding--;
          r.completed++;
        end
        while (qp.rq_pending.size() != 0) begin
          void'(qp.rq_pending.pop_front());
          hosts[0].rings[qa[i]].rq_outstanding--;
          r.completed++;
        end
      end
      if (left != dropped)
        tb_error($sformatf("cq_overrun_lines %s: %0d entries of A were not written, HI_CQ_OVERRUN says %0d", what,
                           left, dropped));
    endtask

    task test_cq_overrun_lines();
      int qa[$] = '{30, 31, 32};
      int qb[$] = '{40, 41, 42};
      int again = 30;               // messages after the return, one completion each on A
      nv_tb_cq_ring r;
      bit flag;
      int unsigned producer;
      int unsigned seen;
      start_checks();
      cq_create(1, 0, 10);
      cq_create(0, 6, 3, 256, 1);
      r = ring(0, 6);
      open_pairs(qa, qb, 11, 4, 6, 6, 0);

      // First pass: 18 completions for 8 slots
      overrun_round(qa, qb, 3, 1);
      wait_overrun(10, 8, "ring held");
      take_written(8, qa, 10, "ring held");

      // Four slots returned: 12 completions, 4 written with phase 0
      cq_doorbell(r, 4);
      overrun_round(qa, qb, 2, 1);
      wait_overrun(18, 12, "4 slots returned");
      take_written(4, qa, 8, "4 slots returned");

      // Every slot returned: the ring works again, the flag stays
      r.posted = 0;
      r.completed = 0;
      cq_doorbell(r, 12);
      r.held = 0;
      for (int m = 0; m < again; m++) begin
        int i = $urandom % qa.size();
        int src = $urandom % 2;
        send_message(src, src == 0 ? qa[i] : qb[i], src == 0 ? qb[i] : qa[i], rand_range(0, 3000), 0);
      end
      wait_idle("cq_overrun_lines");
      repeat (500) @(tick);
      drain_snooped();
      counter(0, "HI_CQ_OVERRUN", seen);
      hosts[0].cq_stat(6, flag, producer);
      if (seen != 18 || !flag || producer != (r.written & 16'hFFFF) || r.written != 12 + again)
        tb_error($sformatf("cq_overrun_lines after return: HI_CQ_OVERRUN %0d, overrun %0d, producer %0d, %0d written; expected 18, 1, %0d, %0d",
                           seen, flag, producer, r.written, r.written & 16'hFFFF, 12 + again));

      // CQ_CMD clears the flag and the indices, phase 1 from slot 0
      r.held = 1;
      get_store(0).fill(r.base, r.size() * CQE_BYTES, 8'h00);
      r.clear();
      cq_command(r);
      hosts[0].cq_stat(6, flag, producer);
      if (flag || producer != 0)
        tb_error($sformatf("cq_overrun_lines: after CQ_CMD overrun %0d producer %0d, expected 0 and 0", flag, producer));
      r.held = 0;
      for (int m = 0; m < 12; m++) send_message(m % 2, m % 2 == 0 ? qa[m % 3] : qb[m % 3], m % 2 == 0 ? qb[m % 3] : qa[m % 3],
                                           rand_range(0, 3000), 0);
      wait_idle("cq_overrun_lines after CQ_CMD");
      repeat (500) @(tick);
      drain_snooped();
      check_rings("cq_overrun_lines");
      counter(0, "HI_CQ_OVERRUN", seen);
      if (seen != 18) tb_error($sformatf("cq_overrun_lines: HI_CQ_OVERRUN %0d at the end, expected 18", seen));
      injected[0][counter_index("HI_CQ_OVERRUN")] = 18;
      $display("figure: cq_overrun_lines %0d completions polled;%s", cpl_count, ring_line());
    endtask

    // FAILED COMPLETION WRITE
    // Four QPs of A share a ring of 64 entries, and the first completion write
    // to its second line answers SLVERR. Every entry of that beat is written
    // once more, the first of each QP with DMA_ERROR and the rest with their
    // own status, each QP with such an entry drains and ends in error with
    // DMA_ERROR, and the others are unaffected. Two receive
    // entries a QP of A have no message, so a drain has entries to flush and
    // the other QPs are reset at the end.
    task test_cq_write_beat();
      int qa[$] = '{50, 51, 52, 53};
      int qb[$] = '{60, 61, 62, 63};
      int per_queue = 4;
      nv_tb_error_range range;
      nv_tb_cq_ring r;
      longint unsigned lengths[$];
      int unsigned axi_errors;
      void'($value$plusargs("CQ_PER_QUEUE=%d", per_queue));
      axi_error_expected[0] = 1;
      check_packet_count = 0;
      start_checks();
      cq_create(1, 0, 10);
      cq_create(0, 3, 6);
      r = ring(0, 3);
      open_pairs(qa, qb, 10, 4, 3, 3, 0);
      get_store(0).add_error_range(r.base + LINE_BYTES, r.base + 2 * LINE_BYTES, 1, CPL_WRITE_ID, 1);
      range = get_store(0).err_ranges[$];

      // Receives on both sides, then every send at once: completions crowd
      foreach (qa[i]) begin
        lengths.delete();
        for (int m = 0; m < per_queue; m++) lengths.push_back(rand_range(0, 1024));
        post_batch(1, qb[i], 1, lengths);
        lengths.push_back(rand_range(0, 1024));
        lengths.push_back(rand_range(0, 1024));
        post_batch(0, qa[i], 1, lengths);
      end
      settle();
      foreach (qa[i]) begin
        lengths.delete();
        for (int m = 0; m < per_queue; m++) lengths.push_back(m % 2 == 0 ? 0 : rand_range(1, 1024));
        post_batch(0, qa[i], 0, lengths);
        lengths.delete();
        for (int m = 0; m < per_queue; m++) lengths.push_back(rand_range(0, 1024));
        post_batch(1, qb[i], 0, lengths);
      end

      // The failed QPs end in error, their peers are reset, the rest finish
      while (range.hits == 0 && cycle < 200000) @(tick);
      repeat (200) @(tick);
      if (range.hits == 0) tb_error("cq_write_beat: no completion write reached the second line of the ring");
      foreach (qa[i]) begin
        if (taken.exists(qa[i])) begin
          wait_qp_state(0, qa[i], QP_STATE_ERROR);
          host_qp_reset(1, qb[i]);
        end else begin
          while (model.pending_qp(0, qa[i]) > 2 || model.pending_qp(1, qb[i]) != 0) @(tick);
          host_qp_reset(0, qa[i]);
        end
      end
      wait_idle("cq_write_beat");
      repeat (500) @(tick);
      drain_snooped();
      check_rings("cq_write_beat");
      foreach (qa[i]) begin
        if (taken.exists(qa[i])) begin
          nv_tb_taken_qp t = taken[qa[i]];
          expect_qp_state(0, qa[i], QP_STATE_ERROR, ST_DMA_ERROR);
          wait_qp_state(1, qb[i], QP_STATE_RESET);
          if (t.error_sends == 0 && t.count[0][ST_FLUSHED] != 0 && t.dma_errors[0] != 1)
            tb_error($sformatf("cq_write_beat: QP %0d flushed its send queue with %0d DMA_ERROR send completions, expected 1",
                               qa[i], t.dma_errors[0]));
          $display("figure: cq_write_beat QP %0d: %0d failed entries; sends %0d OK %0d DMA_ERROR %0d FLUSHED; receives %0d OK %0d DMA_ERROR %0d FLUSHED",
                   qa[i], t.rewrite_status.size(), t.count[0][ST_OK], t.count[0][ST_DMA_ERROR], t.count[0][ST_FLUSHED],
                   t.count[1][ST_OK], t.count[1][ST_DMA_ERROR], t.count[1][ST_FLUSHED]);
        end else begin
          wait_qp_state(0, qa[i], QP_STATE_RESET);
        end
      end
      foreach (failures[i])
        $display("figure: cq_write_beat failed entry: slot %0d QPN %0d %s index %0d %s, %0d entries in its beat, %s",
                 failures[i].slot, failures[i].entry.qpn, failures[i].entry.recv ? "recv" : "send",
                 failures[i].entry.index, status_name(failures[i].entry.status), failures[i].beat_entries,
                 failures[i].rewritten ? $sformatf("written again with %s", status_name(failures[i].rewrite_status))
                                       : "never written again");
      if (failures.size() == 0) tb_error("cq_write_beat: the failed burst carried no completion entry");
      counter(0, "HI_AXI_ERROR", axi_errors);
      if (axi_errors != range.hits)
        tb_error($sformatf("cq_write_beat: HI_AXI_ERROR %0d, expected %0d, one a failed write", axi_errors, range.hits));
      $display("figure: cq_write_beat %0d completion writes answered SLVERR, %0d entries in them; completion write beats by entries:%s",
               range.hits, failures.size(), histogram_line());
    endtask

    // REWRITE FAILS TWICE
    // Lines 2 and 3 of A's ring answer SLVERR to every completion write, so
    // the first write to each fails and its rewrite fails too. The memory
    // holds the failed response of line 2 until line 3's write has been
    // accepted (AXI_WR_ERR_HOLD), and completion writes on one ID are
    // answered in order, so line 3's failed write is answered before line
    // 2's rewrite and its rewrite is still to come when that one fails.
    // Latency alone cannot keep the two writes together, because line 2 goes
    // out long before line 3 fills when the completions trickle in.
    // The ring must stop at the first failed rewrite: CQ_STAT shows the
    // error, CQ_ERR_INDEX that slot's index, no completion write is issued
    // after that response, software polls every slot below it, and
    // HI_CQ_ERROR counts the completions of the CQ whose write was never
    // issued. Software then resets the QPs, sets the ring up again with
    // CQ_CMD and traffic completes on it.
    task test_cq_rewrite_fail_twice();
      int qa[$];
      int qb[$];
      int per_queue = 8;
      int cq = 3;
      nv_tb_error_range windows[2];
      nv_tb_cq_ring r;
      longint unsigned lengths[$];
      longint unsigned frames;
      bit overrun;
      bit error = 0;
      int unsigned producer;
      int unsigned error_index;
      int unsigned later_producer;
      int unsigned axi_errors;
      int unsigned cq_errors;
      int unsigned posted;
      int unsigned polled;
      int unsigned issued;
      int unsigned never_issued;
      int discarded = 0;
      int quiet = 0;
      void'($value$plusargs("CQ_PER_QUEUE=%d", per_queue));
      for (int i = 0; i < 8; i++) begin
        qa.push_back(qp_number(150 + i));
        qb.push_back(qp_number(170 + i));
      end
      axi_error_expected[0] = 1;
      check_packet_count = 0;
      start_checks();
      cq_create(1, 0, 10);
      cq_create(0, cq, 8);
      r = ring(0, cq);
      open_pairs(qa, qb, 10, 4, cq, cq, 0);
      foreach (windows[w]) begin
        longint unsigned lo = r.base + (2 + w) * LINE_BYTES;
        get_store(0).add_error_range(lo, lo + LINE_BYTES, 1, CPL_WRITE_ID);
        windows[w] = get_store(0).err_ranges[$];
      end

      // Receives at B, then every send of A at once
      foreach (qb[i]) begin
        lengths.delete();
        for (int m = 0; m < per_queue; m++) lengths.push_back(1024);
        post_batch(1, qb[i], 1, lengths);
      end
      settle();
      foreach (qa[i]) begin
        lengths.delete();
        for (int m = 0; m < per_queue; m++) lengths.push_back(rand_range(0, 1024));
        post_batch(0, qa[i], 0, lengths);
      end

      // Software sees the error
      for (int waited = 0; !error && waited < 100000; waited += 64) begin
        repeat (64) @(tick);
        hosts[0].cq_state(cq, overrun, error, producer, error_index);
      end
      if (!error) begin
        tb_error($sformatf("cq_rewrite_fail_twice: CQ_STAT of CQ %0d shows no error after %0d failed completion writes",
                           cq, windows[0].hits + windows[1].hits));
        return;
      end

      // Traffic stops, then every QP is reset
      while (quiet < 3000) begin
        frames = links[0].frames + links[1].frames;
        repeat (100) @(tick);
        quiet = links[0].frames + links[1].frames == frames ? quiet + 100 : 0;
      end
      foreach (qa[i]) begin
        int state = QP_STATE_DRAINING;
        int status;
        for (int waited = 0; state == QP_STATE_DRAINING && waited < 100000; waited += 64) begin
          host_qp_state(0, qa[i], state, status);
          if (state == QP_STATE_DRAINING) repeat (64) @(tick);
        end
        if (state == QP_STATE_DRAINING)
          tb_error($sformatf("cq_rewrite_fail_twice: QP %0d of A still draining with its ring in error", qa[i]));
        host_qp_reset(0, qa[i]);
      end
      foreach (qa[i]) wait_qp_state(0, qa[i], QP_STATE_RESET);
      foreach (qb[i]) host_qp_reset(1, qb[i]);
      foreach (qb[i]) wait_qp_state(1, qb[i], QP_STATE_RESET);
      foreach (qb[i]) wait_qp_idle(1, qb[i]);
      repeat (500) @(tick);
      drain_snooped();

      // The ring as software and the tap see it
      hosts[0].cq_state(cq, overrun, error, later_producer, error_index);
      counter(0, "HI_AXI_ERROR", axi_errors);
      counter(0, "HI_CQ_ERROR", cq_errors);
      posted = r.posted;
      polled = r.completed;
      issued = r.issued.size();
      never_issued = posted - issued;
      $display("figure: cq_rewrite_fail_twice %0d and %0d completion writes to lines 2 and 3 answered SLVERR; ring stopped at slot %0d (index %0d) with %0d failed entries of other writes waiting; %0d completions posted, %0d issued, %0d polled; CQ_STAT error %0d producer %0d, CQ_ERR_INDEX %0d, HI_CQ_ERROR %0d, HI_AXI_ERROR %0d",
               windows[0].hits, windows[1].hits, r.error_slot, r.error_index, r.pending_at_error, posted, issued, polled,
               error, later_producer, error_index, cq_errors, axi_errors);
      if (!r.in_error) tb_error("cq_rewrite_fail_twice: the tap saw no rewrite fail");
      if (windows[0].hits < 2 || windows[1].hits < 1)
        tb_error($sformatf("cq_rewrite_fail_twice: %0d writes to line 2 and %0d to line 3 failed, expected a write and its rewrite on line 2 and at least a write on line 3",
                           windows[0].hits, windows[1].hits));
      if (r.pending_at_error == 0)
        tb_error("cq_rewrite_fail_twice: no failed entry of a second write was waiting for its rewrite when the first rewrite failed");
      if (!error || error_index != r.error_index)
        tb_error($sformatf("cq_rewrite_fail_twice: CQ_STAT error %0d and CQ_ERR_INDEX %0d, expected 1 and the index %0d of slot %0d",
                           error, error_index, r.error_index, r.error_slot));
      if (later_producer != producer)
        tb_error($sformatf("cq_rewrite_fail_twice: CQ_STAT producer moved from %0d to %0d with the ring in error", producer,
                           later_producer));
      if (r.consumer != r.error_index)
        tb_error($sformatf("cq_rewrite_fail_twice: software polled up to index %0d, the ring stopped at %0d", r.consumer,
                           r.error_index));
      if (never_issued == 0) tb_error("cq_rewrite_fail_twice: every completion of the CQ was issued, so none was counted");
      if (cq_errors != never_issued)
        tb_error($sformatf("cq_rewrite_fail_twice: HI_CQ_ERROR %0d, expected %0d (%0d completions of CQ %0d, %0d issued)",
                           cq_errors, never_issued, posted, cq, issued));
      if (axi_errors != windows[0].hits + windows[1].hits)
        tb_error($sformatf("cq_rewrite_fail_twice: HI_AXI_ERROR %0d, expected %0d, one a failed write", axi_errors,
                           windows[0].hits + windows[1].hits));
      hi_cq_error_expected[0] = cq_errors;

      // Software gives up the entries past the error and sets the ring up again
      foreach (qa[i]) begin
        discarded += model.discard_pending(0, qa[i]);
        hosts[0].rings[qa[i]].sq_outstanding = 0;
        hosts[0].rings[qa[i]].rq_outstanding = 0;
        taken.delete(qa[i]);
      end
      if (discarded != posted - polled)
        tb_error($sformatf("cq_rewrite_fail_twice: the model gave up %0d entries, %0d posted and %0d polled", discarded,
                           posted, polled));
      get_store(0).err_ranges.delete();
      cq_restart(r);
      hosts[0].cq_state(cq, overrun, error, producer, error_index);
      if (overrun || error || error_index != 0 || producer != 0)
        tb_error($sformatf("cq_rewrite_fail_twice: after CQ_CMD overrun %0d error %0d CQ_ERR_INDEX %0d producer %0d, expected all zero",
                           overrun, error, error_index, producer));

      // The ring works again
      open_pairs(qa, qb, 10, 4, cq, cq, 0);
      for (int m = 0; m < 4 * qa.size(); m++) begin
        int i = m % qa.size();
        int src = m / qa.size() % 2;
        send_message(src, src == 0 ? qa[i] : qb[i], src == 0 ? qb[i] : qa[i], rand_range(0, 3000), 0);
      end
      wait_idle("cq_rewrite_fail_twice reopened");
      repeat (500) @(tick);
      drain_snooped();
      check_rings("cq_rewrite_fail_twice");
      $display("figure: cq_rewrite_fail_twice %0d completions polled on CQ %0d after CQ_CMD;%s", r.completed, cq,
               ring_line());
    endtask

    // DEEP QUEUES
    // More entries posted than the 16-entry caches hold, so wr_ids must
    // survive cache refills: 56 sends from A (one in eight over 16 MB, which
    // complete LENGTH_ERROR unsent) and 40 from B. Then A posts 40 receives
    // and 20 sends that B has no receive entry for, and a reset flushes them
    // all, most of them never fetched.
    task test_cq_wr_id_deep();
      int qa = 70;
      int qb = 80;
      logic [23:0] psn_ab = $urandom;
      logic [23:0] psn_ba = $urandom;
      longint unsigned sends[$];
      longint unsigned receives[$];
      longint unsigned batch[$];
      nv_tb_qp qp;
      check_packet_count = 0;
      start_checks();
      cq_create(0, 1, 7);
      cq_create(1, 1, 7);
      host_qp_open(1, qb, qa, 11, 6, 6, psn_ba, psn_ab, 1, 1);
      host_qp_open(0, qa, qb, 11, 6, 6, psn_ab, psn_ba, 1, 1);

      // Both directions, receives first
      for (int m = 0; m < 56; m++) begin
        int kind = $urandom % 8;
        sends.push_back(kind == 0 ? MAX_MSG_BYTES + 1 + $urandom % 4096 : kind < 3 ? 0 : rand_range(1, 3000));
        if (kind != 0) receives.push_back(sends[$] + rand_range(0, 100));
      end
      post_batch(1, qb, 1, receives);
      receives.delete();
      for (int m = 0; m < 40; m++) receives.push_back(rand_range(0, 3000));
      post_batch(0, qa, 1, receives);
      settle();
      for (int b = 0; b < 7; b++) begin
        batch.delete();
        for (int m = 0; m < 8; m++) batch.push_back(sends[8 * b + m]);
        post_batch(0, qa, 0, batch);
      end
      for (int b = 0; b < 5; b++) begin
        batch.delete();
        for (int m = 0; m < 8; m++) batch.push_back(receives[8 * b + m] > 0 ? receives[8 * b + m] - $urandom % 2 : 0);
        post_batch(1, qb, 0, batch);
      end
      wait_idle("cq_wr_id_deep traffic");

      // Entries the reset flushes
      receives.delete();
      for (int m = 0; m < 40; m++) receives.push_back(rand_range(0, 3000));
      post_batch(0, qa, 1, receives);
      sends.delete();
      for (int m = 0; m < 20; m++) sends.push_back(rand_range(0, 3000));
      post_batch(0, qa, 0, sends);
      repeat (300) @(tick);
      host_qp_reset(0, qa);
      wait_idle("cq_wr_id_deep reset");
      wait_qp_state(0, qa, QP_STATE_RESET);
      repeat (500) @(tick);
      drain_snooped();
      check_rings("cq_wr_id_deep");
      qp = model.find(0, qa);
      $display("figure: cq_wr_id_deep QP %0d of A: %0d OK, %0d LENGTH_ERROR, %0d FLUSHED; %0d completions polled;%s completion write beats by entries:%s",
               qa, qp.status_count[ST_OK], qp.status_count[ST_LENGTH_ERROR], qp.status_count[ST_FLUSHED], cpl_count,
               ring_line(), histogram_line());
      if (qp.status_count[ST_FLUSHED] < 40)
        tb_error($sformatf("cq_wr_id_deep: %0d FLUSHED completions, the 40 receive entries alone take 40",
                           qp.status_count[ST_FLUSHED]));
    endtask

    // RATE OF SMALL MESSAGES
    // 64 QP pairs with zero-length and single-packet messages both ways,
    // rings of 256 entries, four rounds of four messages a QP and direction.
    // Memory latency and backpressure come from the plusargs.
    task test_cq_rate();
      int qpn_a[$];
      int qpn_b[$];
      int used_a[int];
      int used_b[int];
      int mtu[$];
      int qps = 64;
      int rounds = 4;
      int per_round = 4;
      longint unsigned posted;
      real rate;
      real middle;
      void'($value$plusargs("CQ_QPS=%d", qps));
      void'($value$plusargs("CQ_ROUNDS=%d", rounds));
      start_checks();
      for (int cq = 0; cq < 4; cq++) begin
        cq_create(0, cq, 8);
        cq_create(1, cq, 8);
      end
      for (int i = 0; i < qps; i++) begin
        int a;
        int b;
        logic [23:0] psn_ab = $urandom;
        logic [23:0] psn_ba = $urandom;
        do a = $urandom % 256; while (used_a.exists(a));
        do b = $urandom % 256; while (used_b.exists(b));
        used_a[a] = 1;
        used_b[b] = 1;
        qpn_a.push_back(a);
        qpn_b.push_back(b);
        mtu.push_back(rand_range(8, 12));
        host_qp_open(1, b, a, mtu[i], 5, 5, psn_ba, psn_ab, $urandom % 4, $urandom % 4);
        host_qp_open(0, a, b, mtu[i], 5, 5, psn_ab, psn_ba, $urandom % 4, $urandom % 4);
      end
      for (int round = 0; round < rounds; round++) begin
        longint unsigned ab[int][$];
        longint unsigned ba[int][$];
        for (int i = 0; i < qps; i++)
          for (int m = 0; m < per_round; m++) begin
            ab[i].push_back($urandom % 2 ? 0 : rand_range(1, 1 << mtu[i]));
            ba[i].push_back($urandom % 2 ? 0 : rand_range(1, 1 << mtu[i]));
          end
        for (int i = 0; i < qps; i++) begin
          longint unsigned spare_ab[$];
          longint unsigned spare_ba[$];
          for (int m = 0; m < per_round; m++) begin
            spare_ab.push_back(ab[i][m] + rand_range(0, 64));
            spare_ba.push_back(ba[i][m] + rand_range(0, 64));
          end
          post_batch(1, qpn_b[i], 1, spare_ab);
          post_batch(0, qpn_a[i], 1, spare_ba);
        end
        if (round == 0) settle();
        for (int i = 0; i < qps; i++) begin
          post_batch(0, qpn_a[i], 0, ab[i]);
          post_batch(1, qpn_b[i], 0, ba[i]);
        end
        posted += 4 * qps * per_round;
      end
      wait_idle("cq_rate");
      repeat (500) @(tick);
      drain_snooped();
      check_rings("cq_rate");
      rate = cpl_last_cycle > cpl_first_cycle ? real'(cpl_count - 1) / real'(cpl_last_cycle - cpl_first_cycle) : 0.0;
      if (cpl_cycles.size() >= 10) begin
        int lo = cpl_cycles.size() / 10;
        int hi = cpl_cycles.size() * 9 / 10;
        if (cpl_cycles[hi] > cpl_cycles[lo]) middle = real'(hi - lo) / real'(cpl_cycles[hi] - cpl_cycles[lo]);
      end
      $display("figure: cq_rate %0d QP pairs, %0d completions of %0d posted entries polled over %0d cycles: %0.3f completions a cycle for both engines, %0.3f between the 10%% and 90%% marks; AXI ready %0d%% valid %0d%%, read latency %0d to %0d, write latency %0d to %0d;%s completion write beats by entries:%s",
               qps, cpl_count, posted, cpl_last_cycle - cpl_first_cycle, rate, middle, get_store(0).ready_pct,
               get_store(0).valid_pct, get_store(0).rd_lat_min, get_store(0).rd_lat_max, get_store(0).wr_lat_min,
               get_store(0).wr_lat_max, ring_line(), histogram_line());
      if (cpl_count != posted)
        tb_error($sformatf("cq_rate: %0d completions polled for %0d posted entries", cpl_count, posted));
    endtask

    // SIXTEEN-BIT WRAP
    // One QP pair sends zero-length messages from A to B, one packet each,
    // until A's SQ index, B's RQ index and both CQ producer indices have
    // passed 65,535. A's CQ has 2^15 entries, so its producer wraps as the
    // ring completes its second pass. B posts receives ahead of A's sends
    // from a thread of its own.
    task test_cq_index_wrap();
      int qa = 90;
      int qb = 91;
      int messages = 65536 + 1024;
      int batch = 32;
      int ring_log_b = 7;
      int queue_log = 7;
      logic [23:0] psn_ab = $urandom;
      logic [23:0] psn_ba = $urandom;
      longint unsigned start_cycle;
      longint unsigned received;
      nv_tb_qp qp;
      nv_tb_qp peer;
      void'($value$plusargs("CQ_MESSAGES=%d", messages));
      check_packet_count = 0;
      start_checks();
      cq_create(0, 1, 15);
      cq_create(1, 2, ring_log_b);
      host_qp_open(1, qb, qa, 12, queue_log, queue_log, psn_ba, psn_ab, 2, 2);
      host_qp_open(0, qa, qb, 12, queue_log, queue_log, psn_ab, psn_ba, 1, 1);
      start_cycle = cycle;
      fork
        for (int m = 0; m < messages; m += batch) begin
          longint unsigned zeros[$];
          for (int k = 0; k < batch && m + k < messages; k++) zeros.push_back(0);
          post_batch(1, qb, 1, zeros);
          received += zeros.size();
        end
        for (int m = 0; m < messages; m += batch) begin
          longint unsigned zeros[$];
          for (int k = 0; k < batch && m + k < messages; k++) zeros.push_back(0);
          while (received < m + zeros.size()) @(tick);
          post_batch(0, qa, 0, zeros);
          if (m % 8192 == 0 && m != 0)
            $display("[%0t] cq_index_wrap: %0d messages posted, %0d completions polled", $time, m, cpl_count);
        end
      join
      wait_idle("cq_index_wrap");
      repeat (500) @(tick);
      drain_snooped();
      check_rings("cq_index_wrap");
      qp = model.find(0, qa);
      peer = model.find(1, qb);
      $display("figure: cq_index_wrap %0d zero-length messages in %0d cycles (%0.2f cycles a message), %0d completions polled; A SQ index now %0d, B RQ index now %0d;%s completion write beats by entries:%s",
               messages, cycle - start_cycle, real'(cycle - start_cycle) / messages, cpl_count,
               qp.sq_posted & 16'hFFFF, peer.rq_posted & 16'hFFFF, ring_line(), histogram_line());
      if (qp.send_done != messages || peer.recv_done != messages || qp.status_count[ST_OK] != messages ||
          peer.status_count[ST_OK] != messages)
        tb_error($sformatf("cq_index_wrap: %0d sends and %0d receives completed (%0d and %0d OK) of %0d messages",
                           qp.send_done, peer.recv_done, qp.status_count[ST_OK], peer.status_count[ST_OK], messages));
      if (messages > 65536 && (ring(0, 1).written <= 65536 || ring(1, 2).written <= 65536))
        tb_error($sformatf("cq_index_wrap: %0d and %0d completions written, the producer indices did not wrap",
                           ring(0, 1).written, ring(1, 2).written));
    endtask

    // LARGEST RING
    // A ring of 2^15 entries on A that software leaves alone while eight QP
    // pairs send zero-length messages both ways. Exactly 32,768 completions
    // are written, the 64 after them are dropped and counted, and the
    // producer index reads 32,768. Software then reads the ring and returns
    // every slot, and the second pass is written with phase 0.
    task test_cq_ring_log15();
      int qa[$] = '{100, 101, 102, 103, 104, 105, 106, 107};
      int qb[$] = '{110, 111, 112, 113, 114, 115, 116, 117};
      int extra = 64;
      int batch = 64;
      int per_queue = ((1 << 15) + extra) / (2 * qa.size());
      int unsigned seen;
      int unsigned producer;
      bit flag;
      nv_tb_cq_ring r;
      check_packet_count = 0;
      start_checks();
      cq_create(1, 0, 15);
      cq_create(0, 6, 15, 0, 1);
      r = ring(0, 6);
      open_pairs(qa, qb, 12, 12, 6, 6, 0);

      // Receives of each round ahead of its sends
      for (int m = 0; m < per_queue; m += batch) begin
        longint unsigned zeros[$];
        for (int k = 0; k < batch && m + k < per_queue; k++) zeros.push_back(0);
        foreach (qa[i]) begin
          post_batch(1, qb[i], 1, zeros);
          post_batch(0, qa[i], 1, zeros);
        end
        if (m == 0) settle();
        foreach (qa[i]) begin
          post_batch(0, qa[i], 0, zeros);
          post_batch(1, qb[i], 0, zeros);
        end
      end
      do begin
        repeat (2000) @(tick);
        counter(0, "HI_CQ_OVERRUN", seen);
        hosts[0].cq_stat(6, flag, producer);
      end while (seen < extra || producer < (1 << 15));
      wait_overrun(extra, 1 << 15, "ring of 2^15 held");
      take_written(1 << 15, qa, extra, "ring of 2^15 held");
      wait_idle("cq_ring_log15 first pass");

      // Every slot returned: the second pass has phase 0, the flag stays
      r.posted = 0;
      r.completed = 0;
      cq_doorbell(r, 1 << 15);
      r.held = 0;
      for (int m = 0; m < 64; m++) begin
        int i = $urandom % qa.size();
        int src = $urandom % 2;
        send_message(src, src == 0 ? qa[i] : qb[i], src == 0 ? qb[i] : qa[i], rand_range(0, 5000), rand_range(0, 64));
      end
      wait_idle("cq_ring_log15 second pass");
      repeat (500) @(tick);
      drain_snooped();
      check_rings("cq_ring_log15");
      counter(0, "HI_CQ_OVERRUN", seen);
      hosts[0].cq_stat(6, flag, producer);
      if (seen != extra || !flag || r.written != (1 << 15) + 64)
        tb_error($sformatf("cq_ring_log15 second pass: HI_CQ_OVERRUN %0d, overrun %0d, %0d written; expected %0d, 1, %0d",
                           seen, flag, r.written, extra, (1 << 15) + 64));
      injected[0][counter_index("HI_CQ_OVERRUN")] = extra;
      $display("figure: cq_ring_log15 %0d messages a QP and direction on %0d QP pairs, %0d completions polled;%s completion write beats by entries:%s",
               per_queue, qa.size(), cpl_count, ring_line(), histogram_line());
    endtask

    // ENGINE RESET WITH COMPLETIONS IN FLIGHT
    // A is reset while completion writes of its own wait for their responses.
    // Its rings hold exactly the completions whose writes were answered, no
    // completion is written after the reset, every QP of A is in reset, and
    // every QP of B times out to RETRY_EXCEEDED. After a reset of B's QPs and
    // new opens, A's rings start again at slot 0 with phase 1.
    task test_cq_engine_reset();
      int qa[$] = '{130, 131, 132, 133, 134, 135};
      int qb[$] = '{140, 141, 142, 143, 144, 145};
      int per_queue = 24;
      longint unsigned beats_at_reset;
      int unsigned producer;
      bit flag;
      void'($value$plusargs("CQ_PER_QUEUE=%d", per_queue));
      check_packet_count = 0;
      start_checks();
      cq_create(0, 1, 8);
      cq_create(0, 2, 8);
      cq_create(1, 1, 10);
      open_pairs(qa, qb, 10, 6, 1, 2, 1);

      // Everything posted at once, receives first
      begin
        longint unsigned ab[int][$];
        longint unsigned ba[int][$];
        foreach (qa[i]) begin
          longint unsigned room[$];
          for (int m = 0; m < per_queue; m++) begin
            ab[i].push_back($urandom % 3 == 0 ? 0 : rand_range(1, 3000));
            ba[i].push_back($urandom % 3 == 0 ? 0 : rand_range(1, 3000));
          end
          for (int m = 0; m < per_queue; m++) room.push_back(ab[i][m] + rand_range(0, 64));
          post_batch(1, qb[i], 1, room);
          room.delete();
          for (int m = 0; m < per_queue; m++) room.push_back(ba[i][m] + rand_range(0, 64));
          post_batch(0, qa[i], 1, room);
        end
        settle();
        foreach (qa[i]) begin
          post_batch(0, qa[i], 0, ab[i]);
          post_batch(1, qb[i], 0, ba[i]);
        end
      end

      // Polling of A stops, then the reset comes with a completion write open
      foreach (qb[i]) model.expect_drain(1, qb[i], ST_RETRY_EXCEEDED);
      while (cpl_count < 30) @(tick);
      for (int cq = 1; cq <= 2; cq++) begin
        nv_tb_cq_ring r = ring(0, cq);
        r.held = 1;
      end
      while (doorbell_busy[0]) @(tick);
      hosts[0].lock();
      while (completion_writes_open[0] == 0 && model.pending(0) != 0) @(tick);
      $display("[%0t] cq_engine_reset: A in reset with %0d completion writes open, %0d completions polled", $time,
               completion_writes_open[0], cpl_count);
      engine_reset_request[0] = 1;
      repeat (3) @(tick);
      beats_at_reset = completion_beats[0];
      if (completion_writes_abandoned[0] == 0)
        tb_error("cq_engine_reset: no completion write of A was open at the reset");

      // Software reads what A wrote: exactly the answered completions
      drain_snooped();
      for (int cq = 1; cq <= 2; cq++) begin
        nv_tb_cq_ring r = ring(0, cq);
        nv_tb_cqe_t c;
        while (read_slot(r, c)) handle_completion(0, c);
        if (r.consumer != (r.written & 16'hFFFF) || r.failed.size() != 0)
          tb_error($sformatf("cq_engine_reset: A's CQ %0d holds %0d completions, %0d were written and answered",
                             cq, r.consumer, r.written));
      end
      forget_engine(0);
      repeat (40) @(tick);
      engine_reset_request[0] = 0;
      hosts[0].unlock();
      hosts[0].wait_init_done();
      hosts[0].configure(MAC_A, GW_MAC_A, IP_A, UDP_PORT, timer_div, timeout_base, retry_limit, ack_coalesce,
                         dup_thresh);
      foreach (qa[i]) expect_qp_state(0, qa[i], QP_STATE_RESET);

      // B's QPs time out with one more send each
      foreach (qb[i]) post_one(1, qb[i], 0, rand_range(1, 3000));
      foreach (qb[i]) wait_qp_state(1, qb[i], QP_STATE_ERROR);
      wait_idle("cq_engine_reset drain");
      foreach (qb[i]) expect_qp_state(1, qb[i], QP_STATE_ERROR, ST_RETRY_EXCEEDED);
      drain_snooped();
      if (completion_beats[0] != beats_at_reset)
        tb_error($sformatf("cq_engine_reset: A wrote %0d completion beats after its reset",
                           completion_beats[0] - beats_at_reset));

      // New rings and QPs: slot 0, phase 1, indices from 0
      for (int cq = 1; cq <= 2; cq++) begin
        nv_tb_cq_ring r = ring(0, cq);
        cq_restart(r);
        hosts[0].cq_stat(cq, flag, producer);
        if (flag || producer != 0)
          tb_error($sformatf("cq_engine_reset: A's CQ %0d after CQ_CMD has overrun %0d producer %0d", cq, flag,
                             producer));
      end
      foreach (qb[i]) host_qp_reset(1, qb[i]);
      foreach (qb[i]) wait_qp_state(1, qb[i], QP_STATE_RESET);
      open_pairs(qa, qb, 10, 6, 1, 2, 1);
      for (int m = 0; m < 4 * qa.size(); m++) begin
        int i = m % qa.size();
        int src = m / qa.size() % 2;
        send_message(src, src == 0 ? qa[i] : qb[i], src == 0 ? qb[i] : qa[i], rand_range(0, 3000), 0);
      end
      wait_idle("cq_engine_reset reopened");
      repeat (500) @(tick);
      drain_snooped();
      check_rings("cq_engine_reset");
      $display("figure: cq_engine_reset %0d completion writes of A abandoned by the reset; %0d completions polled;%s",
               completion_writes_abandoned[0], cpl_count, ring_line());
    endtask

    // The model and the host forget what the engine held, as after hold_engine
    function void forget_engine(int e);
      foreach (model.qps[key])
        if (model.qps[key].engine == e) begin
          nv_tb_qp q = model.qps[key];
          foreach (q.rq_pending[i]) get_store(e).close_region(q.rq_pending[i].region);
          q.sq_pending.delete();
          q.rq_pending.delete();
          q.opened = 0;
          if (hosts[e].rings.exists(q.qpn)) begin
            hosts[e].rings[q.qpn].sq_outstanding = 0;
            hosts[e].rings[q.qpn].rq_outstanding = 0;
          end
        end
      foreach (cq_rings[key])
        if (cq_rings[key].engine == e) begin
          cq_rings[key].posted = 0;
          cq_rings[key].completed = 0;
        end
      hosts[e].cqs.delete();
      links[e].data_frames = 0;
      links[e].ack_frames = 0;
      links[e].frames = 0;
      links[e].retransmitted = 0;
      links[e].seen_psn.delete();
      links[1 - e].bad_frames = 0;
      model.packets_expected[e] = 0;
      cmd_refused_expected[e] = 0;
      doorbells_ignored[e] = 0;
      for (int i = 0; i < NUM_COUNTERS; i++) injected[e][i] = 0;
    endfunction

    // Software clears the ring and sets it up again
    task cq_restart(nv_tb_cq_ring r);
      cq_ring_t h;
      get_store(r.engine).fill(r.base, r.size() * CQE_BYTES, 8'h00);
      r.clear();
      r.held = 0;
      cq_command(r);
      if (r.error_until.size() != 0 && r.error_until[$] == 0) r.error_until[$] = $realtime;
      h.base = r.base;
      h.log = r.log_size;
      h.consumer = 0;
      h.region = -1;
      hosts[r.engine].cqs[r.cq] = h;
    endtask

    virtual task run_test();
      case (test_name)
        "cq_ring_wrap":    test_cq_ring_wrap();
        "cq_overrun_lines": test_cq_overrun_lines();
        "cq_write_beat":   test_cq_write_beat();
        "cq_rewrite_fail_twice": test_cq_rewrite_fail_twice();
        "cq_wr_id_deep":   test_cq_wr_id_deep();
        "cq_rate":         test_cq_rate();
        "cq_index_wrap":   test_cq_index_wrap();
        "cq_ring_log15":   test_cq_ring_log15();
        "cq_engine_reset": test_cq_engine_reset();
        default:           super.run_test();
      endcase
    endtask
  endclass

endpackage
