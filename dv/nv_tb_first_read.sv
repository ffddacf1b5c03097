package nv_tb_first_read_pkg;
  import nv_tb_pkg::*;
  import nv_tb_model_pkg::*;
  import nv_tb_link_pkg::*;
  import nv_tb_directed_pkg::*;
  import nv_tb_confirm_pkg::*;
  import nv_tb_hot_pkg::CQE_WRITE_ID;

  typedef class nv_tb_send_round;

  // One payload read burst of the sending QP
  class nv_tb_buffer_read;
    int              id;
    longint unsigned issued;
    longint unsigned returned;   // cycle of the last beat, 0 while out
    nv_tb_send_round round;
  endclass

  // The reads, confirming ACK and OK completion of one send entry
  class nv_tb_send_round;
    longint unsigned  wr_id;
    longint unsigned  addr;
    longint unsigned  length;
    int unsigned      index;
    int               msn;
    nv_tb_buffer_read first;
    nv_tb_buffer_read resends[$];  // IDs 0x20 and 0x21
    int               open;        // reads of the buffer not yet returned
    longint unsigned  ack;
    longint unsigned  written;

    function bit settled();
      return first != null && open == 0;
    endfunction
  endclass

  // READ LATENCY
  // The first read burst into each send buffer of the QP is answered after
  // first_min to first_max cycles, every other read after the drawn latency.
  class nv_tb_first_read_log extends nv_tb_read_watch;
    int                sender_qpn;
    int                first_min = 900;
    int                first_max = 1500;
    nv_tb_send_round   rounds[longint unsigned];   // by wr_id
    nv_tb_buffer_read  open[int][$];               // by ID, in issue order

    function nv_tb_send_round owner(longint unsigned addr, int beats);
      nv_tb_qp qp = get_model().find(0, sender_qpn);
      if (qp == null) return null;
      foreach (qp.sq_pending[i]) begin
        nv_tb_send_entry entry = qp.sq_pending[i];
        nv_tb_send_round round;
        if (entry.length == 0) continue;
        if (addr / LINE_BYTES > (entry.addr + entry.length - 1) / LINE_BYTES) continue;
        if (addr / LINE_BYTES + beats <= entry.addr / LINE_BYTES) continue;
        if (rounds.exists(entry.wr_id)) return rounds[entry.wr_id];
        round = new;
        round.wr_id = entry.wr_id;
        round.addr = entry.addr;
        round.length = entry.length;
        round.index = entry.index;
        round.msn = entry.msn;
        rounds[entry.wr_id] = round;
        return round;
      end
      return null;
    endfunction

    virtual function int latency(int id, longint unsigned addr, int beats, int drawn);
      nv_tb_buffer_read read;
      if (id > LAST_PAYLOAD_READ_ID) return drawn;
      read = new;
      read.id = id;
      read.issued = cycle;
      read.round = owner(addr, beats);
      open[id].push_back(read);
      if (read.round == null) return drawn;
      read.round.open++;
      if (read.round.first == null) begin
        read.round.first = read;
        return draw(first_min, first_max);
      end
      if (id >= RESEND_READ_ID) read.round.resends.push_back(read);
      return drawn;
    endfunction

    virtual function void read_last(int engine, int id);
      nv_tb_buffer_read read;
      if (engine != 0 || !open.exists(id) || open[id].size() == 0) return;
      read = open[id].pop_front();
      read.returned = cycle;
      if (read.round != null) read.round.open--;
    endfunction

    // The first ACK whose confirmed count passes the message
    function void ack_taken(int count);
      foreach (rounds[wr_id]) begin
        nv_tb_send_round round = rounds[wr_id];
        if (round.ack == 0 && ((count - round.msn - 1) & 16'hFFFF) < 16'h8000) round.ack = cycle;
      end
    endfunction

    function void send_written(int unsigned index, longint unsigned at);
      foreach (rounds[wr_id])
        if (rounds[wr_id].index == index && rounds[wr_id].written == 0) rounds[wr_id].written = at;
    endfunction
  endclass

  // ACKs of the QP taken by A
  class nv_tb_confirm_arrival extends nv_tb_stream_watch;
    nv_tb_first_read_log log;

    virtual function void rx_last(int src, const ref byte unsigned bytes[$]);
      if (src != 1 || bytes.size() < TH + 24 || bytes[TH] != 8'h10) return;
      if (int'(field(bytes, TH + 1, 3)) != log.sender_qpn) return;
      log.ack_taken(ack_count(bytes));
    endfunction
  endclass

  // SEND COMPLETION TIMES
  // Completion writes of engine A that carry a send completion of one QP,
  // timed at their write address
  class nv_tb_send_done_times extends nv_tb_write_listener;
    int              qpn;
    longint unsigned addressed[$];
    longint unsigned written;             // the first, 0 until then

    virtual function void address(int engine, int id);
      if (engine == 0 && id == CQE_WRITE_ID) addressed.push_back(cycle);
    endfunction

    virtual function void response(int engine, nv_tb_burst_t burst, logic [1:0] resp);
      nv_tb_cqe_t cqes[$];
      longint unsigned at;
      if (engine != 0 || burst.id != CQE_WRITE_ID || addressed.size() == 0) return;
      at = addressed.pop_front();
      burst_cqes(burst, cqes);
      foreach (cqes[i])
        if (!cqes[i].recv && cqes[i].qpn == qpn) begin
          if (written == 0) written = at;
          send_done(cqes[i], resp, at);
        end
    endfunction

    virtual function void send_done(nv_tb_cqe_t cqe, logic [1:0] resp, longint unsigned at);
    endfunction

    virtual function void reset(int engine);
      if (engine == 0) addressed.delete();
    endfunction
  endclass

  // OK send completions of the QP for the log
  class nv_tb_first_read_done extends nv_tb_send_done_times;
    nv_tb_first_read_log log;

    virtual function void send_done(nv_tb_cqe_t cqe, logic [1:0] resp, longint unsigned at);
      if (resp == 2'b00 && cqe.status == ST_OK) log.send_written(cqe.index, at);
    endfunction
  endclass

  class nv_tb_first_read extends nv_tb_reset_pause_pkg::nv_tb_reset_pause;
    function new();
      super.new();
      if (test_name == "send_done_first_read") timer_defaults(16, 2 + $urandom % 7, 7);
    endfunction

    // FIRST READ AT SEND COMPLETION
    // A sends one single-packet message at a time on one QP. The first read
    // of each buffer is answered after 900 to 1,500 cycles, so the timer
    // expires while it is out and a probe of the same PSN, answered after 20
    // to 60 cycles, reaches B first and draws the confirming ACK. The send
    // guard judges every OK completion against the buffer's open reads.
    task test_send_done_first_read();
      nv_tb_first_read_log reads = new;
      nv_tb_confirm_arrival arrival = new;
      nv_tb_first_read_done written = new;
      nv_tb_store store = get_store(0);
      int rounds = 12;
      int qpn_a = qp_number(6);
      int qpn_b = qp_number(10);
      int corners = 0;
      int overtaken = 0;
      int early_acks = 0;
      int unjudged = 0;
      string name = "send_done_first_read";

      if (!$test$plusargs("AXI_RD_LAT_MIN=")) store.rd_lat_min = 20;
      if (!$test$plusargs("AXI_RD_LAT_MAX=")) store.rd_lat_max = 60;
      if (store.rd_lat_max >= reads.first_min)
        tb_error($sformatf("%s: later reads of A take up to %0d cycles, not below the first read's %0d", name,
                           store.rd_lat_max, reads.first_min));
      reads.sender_qpn = qpn_a;
      arrival.log = reads;
      written.log = reads;
      written.qpn = qpn_a;
      read_watches.push_back(reads);
      store.rd_delay = reads;
      links[1].watches.push_back(arrival);
      write_listeners.push_back(written);

      open_round_pair(qpn_a, qpn_b, rounds);

      for (int r = 0; r < rounds; r++) begin
        nv_tb_qp sender = model.find(0, qpn_a);
        longint unsigned judged = guard_judged[0];
        longint unsigned wr_id;
        longint unsigned deadline;
        nv_tb_send_round round;
        bit resend_back = 0;
        bit ack_early = 0;
        string resend_text = "";

        send(0, qpn_a, rand_range(1, 4096));
        wr_id = sender.sq_pending[$].wr_id;
        wait_qp_idle(0, qpn_a);

        // The buffer's reads come back before the next post to keep the rounds apart
        deadline = cycle + 4000;
        while (!(reads.rounds.exists(wr_id) && reads.rounds[wr_id].settled()) && cycle < deadline) @(tick);
        if (guard_judged[0] != judged + 1) unjudged++;
        if (!reads.rounds.exists(wr_id) || reads.rounds[wr_id].first == null) begin
          tb_error($sformatf("%s round %0d: no payload read of the send buffer was seen", name, r));
          continue;
        end
        round = reads.rounds[wr_id];
        if (round.open != 0)
          tb_error($sformatf("%s round %0d: %0d reads of the send buffer still out 4,000 cycles after its completion",
                             name, r, round.open));
        if (round.written == 0)
          tb_error($sformatf("%s round %0d: no OK completion write of QP %0d send index %0d was seen", name, r, qpn_a,
                             round.index));

        // Corner: a probe or resend read issued and back while the first is out, then the confirming ACK
        foreach (round.resends[i]) begin
          nv_tb_buffer_read resend = round.resends[i];
          resend_text = {resend_text, $sformatf(" 0x%0h at %0d back at %0d", resend.id, resend.issued,
                                                resend.returned)};
          if (round.first.id < RESEND_READ_ID && resend.returned != 0 &&
              (round.first.returned == 0 || resend.returned < round.first.returned))
            resend_back = 1;
        end
        ack_early = round.ack > round.first.issued && (round.first.returned == 0 || round.ack < round.first.returned);
        overtaken += resend_back;
        early_acks += ack_early;
        if (resend_back && ack_early) corners++;
        $display("[%0t] %s round %0d, %0d bytes at 0x%0h: first read ID 0x%0h at cycle %0d back at %0d, resend reads%s, confirming ACK at %0d, OK completion written at %0d%s",
                 $time, name, r, round.length, round.addr, round.first.id, round.first.issued, round.first.returned,
                 resend_text == "" ? " none" : resend_text, round.ack, round.written,
                 resend_back && ack_early ? ", corner" : "");
      end

      links[1].watches.pop_back();
      foreach (write_listeners[i])
        if (write_listeners[i] == written) begin
          write_listeners.delete(i);
          break;
        end
      store.rd_delay = null;
      remove_read_watch(reads);
      wait_idle(name);

      $display("figure: %s, %0d rounds, timer %0d x %0d, first reads in %0d to %0d cycles, others in %0d to %0d: %0d rounds with a resend read back while the first read was out, %0d with the confirming ACK taken while it was out, %0d with both; %0d send completions judged by A's send guard, %0d guard errors",
               name, rounds, timeout_base, timer_div, reads.first_min, reads.first_max, store.rd_lat_min,
               store.rd_lat_max, overtaken, early_acks, corners, guard_judged[0], guard_violations[0]);
      if (unjudged != 0)
        tb_error($sformatf("%s: the send guard judged no OK completion in %0d of %0d rounds", name, unjudged, rounds));
      if (2 * corners < rounds)
        tb_error($sformatf("%s: a resend read overtook the first read and the confirming ACK arrived while it was out in %0d of %0d rounds, at least half needed",
                           name, corners, rounds));
    endtask

    virtual task run_test();
      case (test_name)
        "send_done_first_read": test_send_done_first_read();
        default:                super.run_test();
      endcase
    endtask
  endclass

endpackage
