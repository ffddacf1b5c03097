// Top-level test of a resend request behind another QP's held send completion
package nv_tb_resend_hold_pkg;
  import nv_tb_pkg::*;
  import nv_tb_model_pkg::*;
  import nv_tb_link_pkg::*;
  import nv_tb_tests_pkg::*;
  import nv_tb_directed_pkg::*;
  import nv_tb_hot_pkg::*;
  import nv_tb_confirm_pkg::*;
  import nv_tb_reset_pause_pkg::*;
  import nv_tb_open_hold_pkg::*;

  localparam int RESPONSE_LIMIT = 40;        // SACK to resend read request, in cycles
  localparam int SLOW_READ_MIN = 1200;
  localparam int SLOW_READ_MAX = 1500;
  localparam int CONFIRM_DELAY_MAX = 18;     // release after the slow read, taken within 20 cycles
  localparam int HOLE_GAP_MIN = 200;
  localparam int HOLE_GAP_MAX = 300;

  function automatic void put_field(ref byte unsigned bytes[$], input int start, input int count,
                                    input longint unsigned value);
    for (int i = count - 1; i >= 0; i--) begin
      bytes[start + i] = value[7:0];
      value >>= 8;
    end
  endfunction

  function automatic bit overlaps(longint unsigned addr, int beats, longint unsigned lo, longint unsigned hi);
    return addr < hi && addr + LINE_BYTES * beats > lo;
  endfunction

  // ACK CAPTURE
  // Takes every ACK of B to the listed QPs of A off the link and keeps the
  // last one of each QP, so that the test alone decides what A is told.
  class nv_tb_ack_capture extends nv_tb_link_filter;
    bit              taken_qp[int];
    byte unsigned    last_ack[int][$];
    longint unsigned captured;

    virtual function int judge(int src, const ref byte unsigned bytes[$], input bit is_data, input bit is_ack,
                               input int dest_qpn, input int psn);
      if (src != 1 || !is_ack || !taken_qp.exists(dest_qpn)) return LINK_PASS;
      last_ack[dest_qpn] = bytes;
      captured++;
      return LINK_DROP;
    endfunction

    // B has said that every PSN of the QP arrived and every message reached its completion point
    function bit final_ack(int qpn, logic [23:0] end_psn, int messages);
      byte unsigned bytes[$];
      if (!last_ack.exists(qpn)) return 0;
      bytes = last_ack[qpn];
      return 24'(field(bytes, ACK_CUMULATIVE, 3)) == end_psn && 16'(field(bytes, ACK_CONFIRMED, 2)) == 16'(messages);
    endfunction
  endclass

  // CASE STATE
  // Slows the resend read of a's first packet and, from the cycle its
  // address is accepted, schedules the confirming ACKs of a and b1 to b14
  // and the SACK of c. Records when c's resend read is issued.
  class nv_tb_resend_case extends nv_tb_read_delay;
    int              qpn_a;
    int              qpn_c;
    longint unsigned a_lo;
    longint unsigned a_hi;
    longint unsigned c_lo;
    longint unsigned c_hi;
    bit              a_armed;
    bit              c_armed;
    byte unsigned    confirm_a[$];
    byte unsigned    confirm_b[$][$];
    byte unsigned    sack_c[$];
    int              confirm_delay;
    int              hole_gap;

    realtime         a_read;
    realtime         c_read;
    int              a_read_latency;
    int              slow_bursts;

    virtual function int latency(int id, longint unsigned addr, int beats, int drawn);
      if (id > LAST_PAYLOAD_READ_ID) return drawn;
      if (a_armed && overlaps(addr, beats, a_lo, a_hi)) begin
        int cycles = draw(SLOW_READ_MIN, SLOW_READ_MAX);
        slow_bursts++;
        if (a_read == 0) begin
          a_read = $realtime;
          a_read_latency = cycles;
          schedule();
        end
        return cycles;
      end
      if (c_armed && c_read == 0 && overlaps(addr, beats, c_lo, c_hi)) c_read = $realtime;
      return drawn;
    endfunction

    // The b ACKs follow a's back to back, and c's SACK comes the gap after the last of them
    function void schedule();
      nv_tb_link_dir link = get_link(1);
      link.inject(confirm_a, 0, confirm_delay);
      foreach (confirm_b[i]) link.inject(confirm_b[i], 0, confirm_delay);
      link.inject(sack_c, 0, confirm_delay + confirm_b.size() + 1 + hole_gap);
      c_armed = 1;
    endfunction
  endclass

  // A'S RECEIVE PORT
  // Times the ACKs of the case as A takes them. At c's SACK it notes whether
  // a's resend read is still out, from the send guard's open reads.
  class nv_tb_resend_watch extends nv_tb_stream_watch;
    nv_tb_resend_case the_case;
    nv_tb_send_guard  guard;
    bit               b_qp[int];
    realtime          a_confirmed;
    realtime          last_b_confirmed;
    realtime          c_sacked;
    bit               a_read_open;
    int               b_confirms;

    virtual function void rx_first(int src, const ref byte unsigned bytes[$]);
      int qpn;
      if (src != 1 || bytes.size() < ACK_SACK + 8 || int'(bytes[TH]) != OP_ACK) return;
      qpn = int'(field(bytes, TH + 1, 3));
      if (qpn == the_case.qpn_a && field(bytes, ACK_CONFIRMED, 2) != 0 && a_confirmed == 0) a_confirmed = $realtime;
      if (b_qp.exists(qpn) && field(bytes, ACK_CONFIRMED, 2) != 0) begin
        b_confirms++;
        last_b_confirmed = $realtime;
      end
      if (qpn == the_case.qpn_c && ack_sack_bits(bytes) != 0 && c_sacked == 0) begin
        c_sacked = $realtime;
        foreach (guard.outstanding[id, i])
          if (guard.outstanding[id][i].lo < the_case.a_hi && guard.outstanding[id][i].hi > the_case.a_lo)
            a_read_open = 1;
      end
    endfunction
  endclass

  // Address time of the first completion write that holds a's send
  class nv_tb_send_done_time extends nv_tb_write_listener;
    int      qpn_a;
    realtime written;

    virtual function void response(int engine, nv_tb_burst_t burst, logic [1:0] resp);
      nv_tb_cqe_t cqes[$];
      if (engine != 0 || burst.id != CQE_WRITE_ID || written != 0) return;
      burst_cqes(burst, cqes);
      foreach (cqes[i])
        if (!cqes[i].recv && cqes[i].qpn == qpn_a) written = burst.issued;
    endfunction
  endclass

  class nv_tb_resend_hold extends nv_tb_open_hold;
    function new();
      super.new();
      if (test_name == "resend_behind_send_done") begin
        timer_defaults(timer_div, 32767);
        dup_thresh = setting("DUP_THRESH", dup_thresh, 3);
      end
    endfunction

    function nv_tb_send_guard send_guard(int engine);
      foreach (write_listeners[i]) begin
        nv_tb_send_guard guard;
        if ($cast(guard, write_listeners[i]) && guard.engine == engine) return guard;
      end
      return null;
    endfunction

    // An ACK of B to A's QP with the given fields, on the frame B last sent it
    function void shaped_ack(ref byte unsigned bytes[$], input byte unsigned sent[$],
                             input logic [23:0] cumulative, input int confirmed, input logic [23:0] highest,
                             input logic [63:0] sack);
      bytes = sent;
      put_field(bytes, ACK_CUMULATIVE, 3, 64'(cumulative));
      put_field(bytes, ACK_CONFIRMED, 2, 64'(16'(confirmed)));
      put_field(bytes, ACK_HIGHEST, 3, 64'(highest));
      put_field(bytes, ACK_SACK, 8, sack);
    endfunction

    // RESEND BEHIND A HELD SEND COMPLETION
    // A's QPs a, b1 to b14 and c send with every ACK of B taken off the link.
    // A SACK of a with its first PSN missing draws a resend read, which host
    // memory answers after 1,200 to 1,500 cycles. While it is out, a and
    // b1 to b14 are confirmed, so their send completions wait behind a's
    // read, and a SACK of c with a hole follows 200 to 300 cycles later.
    // c's resend read must be requested within 40 cycles of that SACK.
    task test_resend_behind_send_done();
      localparam int B_QPS = 14;
      nv_tb_ack_capture capture = new;
      nv_tb_resend_case the_case = new;
      nv_tb_resend_watch watch = new;
      nv_tb_send_done_time done_time = new;
      nv_tb_qp sender_a;
      nv_tb_qp sender_c;
      nv_tb_store store_a = get_store(0);
      int qpn_a = qp_number(40);
      int qpn_c = qp_number(40 + B_QPS + 1);
      int qpn_b[$];
      int senders[$];
      int hole;
      int response;
      int unsigned timeouts;
      int waited;
      logic [23:0] hole_psn;
      byte unsigned sack_a[$];
      byte unsigned confirm_c[$];
      string name = "resend_behind_send_done";

      measure_period();
      senders.push_back(qpn_a);
      for (int i = 1; i <= B_QPS; i++) begin
        qpn_b.push_back(qp_number(40 + i));
        senders.push_back(qpn_b[$]);
      end
      senders.push_back(qpn_c);
      host_cq_setup(0, 0, 8);
      host_cq_setup(1, 0, 8);
      foreach (senders[i]) begin
        open_pair(senders[i], qp_number(140 + i), 12, 24'($urandom), 24'($urandom));
        capture.taken_qp[senders[i]] = 1;
      end
      set_filter(capture);

      // Every message sent and received
      recv(1, qp_number(140), 4 * 4096);
      for (int i = 1; i <= B_QPS; i++) recv(1, qp_number(140 + i), 4096);
      recv(1, qp_number(140 + B_QPS + 1), 12 * 4096);
      settle();
      send(0, qpn_a, 4 * 4096);
      foreach (qpn_b[i]) send(0, qpn_b[i], longint'(rand_range(1, 4096)));
      send(0, qpn_c, longint'(rand_range(11 * 4096 + 1, 12 * 4096)));
      foreach (senders[i]) wait_qp_idle(1, qp_number(140 + i));
      for (waited = 0; waited < 20000; waited++) begin
        bit all_final = 1;
        foreach (senders[i]) begin
          nv_tb_qp qp = model.find(0, senders[i]);
          if (!capture.final_ack(senders[i], qp.next_psn, qp.messages.size())) all_final = 0;
        end
        if (all_final) break;
        @(tick);
      end
      if (waited == 20000) begin
        tb_error($sformatf("%s: B sent no ACK with every PSN and message of a QP within 20,000 cycles", name));
        set_filter(null);
        return;
      end
      repeat (100) @(tick);

      // The case: ACKs of B, held back and shaped
      sender_a = model.find(0, qpn_a);
      sender_c = model.find(0, qpn_c);
      hole = rand_range(0, 8);
      hole_psn = psn_add(sender_c.messages[0].first_psn, longint'(hole));
      the_case.qpn_a = qpn_a;
      the_case.qpn_c = qpn_c;
      the_case.a_lo = sender_a.messages[0].addr;
      the_case.a_hi = the_case.a_lo + 4096;
      the_case.c_lo = sender_c.messages[0].addr + 4096 * hole;
      the_case.c_hi = the_case.c_lo + 4096;
      the_case.confirm_delay = rand_range(0, CONFIRM_DELAY_MAX);
      the_case.hole_gap = rand_range(HOLE_GAP_MIN, HOLE_GAP_MAX);
      the_case.confirm_a = capture.last_ack[qpn_a];
      foreach (qpn_b[i]) the_case.confirm_b.push_back(capture.last_ack[qpn_b[i]]);
      shaped_ack(the_case.sack_c, capture.last_ack[qpn_c], hole_psn, 0, psn_add(hole_psn, 3), 64'h7);
      shaped_ack(sack_a, capture.last_ack[qpn_a], sender_a.messages[0].first_psn, 0,
                 psn_add(sender_a.messages[0].first_psn, 3), 64'h7);
      confirm_c = capture.last_ack[qpn_c];
      watch.the_case = the_case;
      watch.guard = send_guard(0);
      foreach (qpn_b[i]) watch.b_qp[qpn_b[i]] = 1;
      done_time.qpn_a = qpn_a;
      if (watch.guard == null) begin
        tb_error($sformatf("%s: no send guard is bound to A's memory", name));
        set_filter(null);
        return;
      end
      write_listeners.push_back(done_time);
      links[1].watches.push_back(watch);
      store_a.rd_delay = the_case;
      the_case.a_armed = 1;
      links[1].inject(sack_a, 0);

      // c is confirmed once its resend read is out, or 5,000 cycles after its SACK
      for (waited = 0; waited < 20000 && (watch.c_sacked == 0 || the_case.c_read == 0); waited++) begin
        if (watch.c_sacked != 0 && cycles_between(watch.c_sacked, $realtime) >= 5000) break;
        @(tick);
      end
      links[1].inject(confirm_c, 0);
      wait_idle(name);
      store_a.rd_delay = null;
      void'(links[1].watches.pop_back());
      void'(write_listeners.pop_back());
      set_filter(null);

      // Stimulus as planned
      counter(0, "PP_TIMEOUTS", timeouts);
      if (timeouts != 0) tb_error($sformatf("%s: A took %0d timeouts, none may act", name, timeouts));
      if (the_case.a_read == 0) begin
        tb_error($sformatf("%s: A issued no resend read of QP %0d's first packet after its SACK", name, qpn_a));
        return;
      end
      $display("figure: %s a's resend read answered after %0d cycles (%0d bursts), a confirmed %0d cycles after its address, %0d b ACKs, c's SACK %0d cycles after the last, hole at packet %0d of 12",
               name, the_case.a_read_latency, the_case.slow_bursts, cycles_between(the_case.a_read, watch.a_confirmed),
               watch.b_confirms, cycles_between(watch.last_b_confirmed, watch.c_sacked), hole);
      if (watch.a_confirmed == 0 || cycles_between(the_case.a_read, watch.a_confirmed) > 20)
        tb_error($sformatf("%s: a's confirming ACK was not taken within 20 cycles of its resend read", name));
      if (watch.b_confirms < B_QPS)
        tb_error($sformatf("%s: A took %0d confirming ACKs of b1 to b14", name, watch.b_confirms));
      if (watch.c_sacked == 0) begin
        tb_error($sformatf("%s: A never took the SACK of QP %0d", name, qpn_c));
        return;
      end

      // Corner: c's SACK meets a's read out and a's completion not yet written
      if (!watch.a_read_open)
        tb_error($sformatf("%s: a's resend read had returned when c's SACK was taken", name));
      if (done_time.written == 0)
        tb_error($sformatf("%s: no completion write of a's send was seen", name));
      else if (done_time.written <= watch.c_sacked)
        tb_error($sformatf("%s: a's send completion was written before c's SACK was taken", name));

      // Figure
      if (the_case.c_read == 0) begin
        tb_error($sformatf("%s: no resend read of QP %0d PSN 0x%06h within 5,000 cycles of its SACK", name, qpn_c,
                           hole_psn));
        return;
      end
      response = cycles_between(watch.c_sacked, the_case.c_read);
      $display("figure: %s %0d cycles from c's SACK ACK to its resend read address (limit %0d), a's completion written %0d cycles after that SACK",
               name, response, RESPONSE_LIMIT, cycles_between(watch.c_sacked, done_time.written));
      if (response > RESPONSE_LIMIT)
        tb_error($sformatf("%s: resend read of QP %0d PSN 0x%06h %0d cycles after its SACK ACK, limit %0d", name,
                           qpn_c, hole_psn, response, RESPONSE_LIMIT));
    endtask

    virtual task run_test();
      case (test_name)
        "resend_behind_send_done": test_resend_behind_send_done();
        default:                   super.run_test();
      endcase
    endtask
  endclass

endpackage
