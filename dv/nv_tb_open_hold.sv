// Top-level test of a QP open made while another QP's send completion waits for its probe read
package nv_tb_open_hold_pkg;
  import nv_tb_pkg::*;
  import nv_tb_model_pkg::*;
  import nv_tb_host_pkg::*;
  import nv_tb_link_pkg::*;
  import nv_tb_tests_pkg::*;
  import nv_tb_directed_pkg::*;
  import nv_tb_confirm_pkg::*;
  import nv_tb_reset_pause_pkg::*;
  import nv_tb_first_read_pkg::*;

  localparam int PROBE_LATENCY_MIN = 1200;
  localparam int PROBE_LATENCY_MAX = 1500;
  localparam int PEER_START = 600;        // cycles from the open to the peer's first post
  localparam int OPEN_DELAY_MIN = 50;     // cycles from the confirmation to the open
  localparam int OPEN_DELAY_MAX = 150;

  // Engine A's resend reads, fed by the read tap
  int              resend_reads_open;     // address taken, last beat not yet given
  longint unsigned resend_last_return;

  // Engine A's QP opens, fed by the register tap
  longint unsigned open_cycle[int];
  int              open_reads[int];       // resend reads open at that cycle

  function automatic void open_written(int qpn);
    open_cycle[qpn] = cycle;
    open_reads[qpn] = resend_reads_open;
  endfunction

  // PROBE READ LATENCY
  // A's resend read that releases the held confirmation, and any resend read
  // of A after it until the round ends, is answered after 1,200 to 1,500
  // cycles. The hold is released from here, at the read's address, so that
  // the latency and the release see the same read.
  class nv_tb_probe_delay extends nv_tb_read_watch;
    nv_tb_probe_hold hold;
    bit              probing;
    longint unsigned probe_cycle;
    int              probe_id;
    int              probe_latency;

    virtual function int latency(int id, longint unsigned addr, int beats, int drawn);
      longint unsigned released = hold.probe_reads;
      if (id < RESEND_READ_ID || id > LAST_RESEND_READ_ID) return drawn;
      hold.read_address(id);
      if (hold.probe_reads != released) begin
        probing = 1;
        probe_cycle = cycle;
        probe_id = id;
        probe_latency = draw(PROBE_LATENCY_MIN, PROBE_LATENCY_MAX);
        return probe_latency;
      end
      if (probing) return draw(PROBE_LATENCY_MIN, PROBE_LATENCY_MAX);
      return drawn;
    endfunction

    virtual function void read_address(int engine, int id);
      if (engine == 0 && id >= RESEND_READ_ID) resend_reads_open++;
    endfunction

    virtual function void read_last(int engine, int id);
      if (engine != 0 || id < RESEND_READ_ID) return;
      resend_reads_open--;
      resend_last_return = cycle;
    endfunction

    virtual function void reset(int engine);
      if (engine == 0) resend_reads_open = 0;
    endfunction
  endclass

  // Frames that engine A takes: the confirming ACK of the sender, and the data
  // frames of the opened QP
  class nv_tb_open_watch extends nv_tb_stream_watch;
    int              sender_qpn;
    int              confirmed;           // count the confirming ACK carries
    longint unsigned confirm_cycle;
    int              opened_qpn = -1;
    int              opened_frames;
    longint unsigned first_frame_cycle;

    virtual function void rx_last(int src, const ref byte unsigned bytes[$]);
      int dest_qpn;
      int psn;
      bit is_ack;
      bit is_data;
      if (src != 1) return;
      is_data = get_link(1).classify(bytes, dest_qpn, psn, is_ack);
      if (is_ack && dest_qpn == sender_qpn && confirm_cycle == 0 && ack_count(bytes) == (confirmed & 16'hFFFF))
        confirm_cycle = cycle;
      if (is_data && dest_qpn == opened_qpn) begin
        if (opened_frames == 0) first_frame_cycle = cycle;
        opened_frames++;
      end
    endfunction
  endclass

  class nv_tb_open_hold extends nv_tb_first_read;
    function new();
      super.new();
      if (test_name == "open_behind_send_done") probe_hold_timer();
    endfunction

    task unknown_qp_drops(output int unsigned value);
      logic [31:0] data;
      hosts[0].lock();
      hosts[0].reg_read(REG_COUNTER_BASE + 16'(4 * counter_index("RX_UNKNOWN_QP")), data);
      hosts[0].unlock();
      value = data;
    endtask

    // OPEN BEHIND A HELD SEND COMPLETION
    // QP a of A sends one message a round. B's ACK that confirms it is held
    // until a's timer probes the last PSN, whose read is answered after 1,200
    // to 1,500 cycles, and reaches A 0 to 40 cycles after that read is issued.
    // A new QP of A is opened 50 to 150 cycles after the confirmation, and its
    // peer on B posts messages from 600 cycles after the open. The open must
    // have finished by then, so no frame of the new QP may be dropped.
    task test_open_behind_send_done();
      nv_tb_probe_hold hold = new;
      nv_tb_probe_delay delay = new;
      nv_tb_open_watch watch = new;
      nv_tb_send_done_times done_time = new;
      nv_tb_store memory = get_store(0);
      int rounds = 3;
      int messages = 12;
      int qpn_a = qp_number(5);
      int qpn_b = qp_number(9);
      logic [23:0] psn_ab = $urandom;
      logic [23:0] psn_ba = $urandom;
      int lead;
      int failed_rounds = 0;
      longint unsigned call;
      string name = "open_behind_send_done";

      hold.sender_qpn = qpn_a;
      delay.hold = hold;
      memory.rd_delay = delay;
      read_watches.push_back(delay);
      set_filter(hold);
      links[1].watches.push_back(watch);
      write_listeners.push_back(done_time);
      watch.sender_qpn = qpn_a;
      done_time.qpn = qpn_a;

      host_cq_setup(0, 0, 8);
      host_cq_setup(1, 0, 8);
      host_qp_open(1, qpn_b, qpn_a, 12, 6, 6, psn_ba, psn_ab, 0, 0);
      call = cycle;
      host_qp_open(0, qpn_a, qpn_b, 12, 6, 6, psn_ab, psn_ba, 0, 0);
      if (!open_cycle.exists(qpn_a)) begin
        tb_error($sformatf("%s: the register tap saw no open of QP %0d of A", name, qpn_a));
        return;
      end
      lead = int'(open_cycle[qpn_a] - call);
      post_recvs(1, qpn_b, rounds, 4096);
      settle();

      for (int r = 0; r < rounds; r++) begin
        int qpn_x = qp_number(200 + r);
        int qpn_y = qp_number(400 + r);
        logic [23:0] psn_xy = $urandom;
        logic [23:0] psn_yx = $urandom;
        int target = rand_range(OPEN_DELAY_MIN, OPEN_DELAY_MAX);
        int unsigned drops_before;
        int unsigned drops_after;
        int unsigned drops;
        longint unsigned opened;
        longint unsigned deadline;
        string round = $sformatf("%s round %0d", name, r);

        // New QP's peer, open on B ahead of it
        host_qp_open(1, qpn_y, qpn_x, 10, 6, 6, psn_yx, psn_xy, 0, 0);

        // Message of a, its confirmation held until the probe read
        hold.arm(r, psn_add(model.find(0, qpn_a).next_psn, 1));
        watch.confirmed = r + 1;
        watch.confirm_cycle = 0;
        watch.opened_qpn = qpn_x;
        watch.opened_frames = 0;
        done_time.written = 0;
        send(0, qpn_a, rand_range(1, 4096));
        deadline = cycle + 40000;
        while (hold.armed && cycle < deadline) @(tick);
        if (hold.armed) begin
          tb_error($sformatf("%s: no probe read of QP %0d with every PSN acknowledged", round, qpn_a));
          hold.armed = 0;
          foreach (links[1].held[i]) links[1].enqueue(links[1].held[i]);
          links[1].held.delete();
        end
        deadline = cycle + 2000;
        while (watch.confirm_cycle == 0 && cycle < deadline) @(tick);
        if (watch.confirm_cycle == 0) tb_error($sformatf("%s: the confirmation of QP %0d never reached A", round, qpn_a));

        // Open timed from the confirmation
        while (cycle + lead < watch.confirm_cycle + target) @(tick);
        host_qp_open(0, qpn_x, qpn_y, 10, 6, 6, psn_xy, psn_yx, 0, 0);
        if (!open_cycle.exists(qpn_x)) begin
          tb_error($sformatf("%s: the register tap saw no open of QP %0d of A", round, qpn_x));
          return;
        end
        opened = open_cycle[qpn_x];
        post_recvs(0, qpn_x, messages, 2048);
        unknown_qp_drops(drops_before);
        if (cycle >= opened + PEER_START)
          tb_error($sformatf("%s: the receives and counter read took until %0d cycles after the open", round,
                             cycle - opened));

        // Peer's messages
        while (cycle < opened + PEER_START) @(tick);
        for (int m = 0; m < messages; m++) begin
          send(1, qpn_y, rand_range(1, 2048));
          repeat (rand_range(40, 80)) @(tick);
        end
        deadline = cycle + 100000;
        while (model.pending_qp(0, qpn_a) + model.pending_qp(0, qpn_x) + model.pending_qp(1, qpn_y) != 0 &&
               cycle < deadline)
          @(tick);
        if (cycle >= deadline)
          tb_error($sformatf("%s: entries of QPs %0d and %0d of A or %0d of B still pending", round, qpn_a, qpn_x,
                             qpn_y));
        delay.probing = 0;
        unknown_qp_drops(drops_after);
        drops = drops_after - drops_before;

        $display("figure: %s: probe read ID 0x%0h at cycle %0d answered after %0d cycles, confirmation at A %0d cycles after it, QP %0d opened %0d cycles after the confirmation; from the open: probe read returned at %0d, send completion of QP %0d addressed at %0d, first frame of QP %0d at %0d; %0d frames of QP %0d taken by A, %0d dropped as RX_UNKNOWN_QP",
                 round, delay.probe_id, delay.probe_cycle, delay.probe_latency,
                 longint'(watch.confirm_cycle) - longint'(delay.probe_cycle), qpn_x,
                 longint'(opened) - longint'(watch.confirm_cycle),
                 longint'(resend_last_return) - longint'(opened), qpn_a,
                 longint'(done_time.written) - longint'(opened), qpn_x,
                 longint'(watch.first_frame_cycle) - longint'(opened), watch.opened_frames, qpn_x, drops);

        // Case reached
        if (opened < watch.confirm_cycle + OPEN_DELAY_MIN || opened > watch.confirm_cycle + OPEN_DELAY_MAX)
          tb_error($sformatf("%s: QP %0d was opened %0d cycles after the confirmation, outside %0d to %0d", round,
                             qpn_x, longint'(opened) - longint'(watch.confirm_cycle), OPEN_DELAY_MIN,
                             OPEN_DELAY_MAX));
        if (open_reads[qpn_x] == 0)
          tb_error($sformatf("%s: the probe read of QP %0d had returned when QP %0d was opened", round, qpn_a,
                             qpn_x));
        if (done_time.written == 0)
          tb_error($sformatf("%s: no send completion of QP %0d was written", round, qpn_a));
        else if (done_time.written <= opened)
          tb_error($sformatf("%s: the send completion of QP %0d was addressed %0d cycles before QP %0d was opened",
                             round, qpn_a, opened - done_time.written, qpn_x));
        if (watch.opened_frames == 0 || watch.first_frame_cycle < opened + PEER_START)
          tb_error($sformatf("%s: the peer's first frame reached A at %0d cycles after the open, %0d frames", round,
                             longint'(watch.first_frame_cycle) - longint'(opened), watch.opened_frames));

        // Open finished in time
        if (drops != 0) begin
          failed_rounds++;
          tb_error($sformatf("%s: %0d frames of QP %0d dropped as RX_UNKNOWN_QP from %0d cycles after its open",
                             round, drops, qpn_x, PEER_START));
        end
      end

      set_filter(null);
      memory.rd_delay = null;
      remove_read_watch(delay);
      wait_idle(name);
      $display("figure: %s, %0d rounds, timer %0d x %0d: %0d rounds with frames of the new QP dropped", name, rounds,
               timeout_base, timer_div, failed_rounds);
    endtask

    virtual task run_test();
      case (test_name)
        "open_behind_send_done": test_open_behind_send_done();
        default:                 super.run_test();
      endcase
    endtask
  endclass

endpackage

// Engine A's QP_CMD opens for the open test, taken when both address and data are
module nv_tb_open_hold_command_tap
  import nv_tb_pkg::*;
  import nv_tb_open_hold_pkg::*;
#(
  parameter int ENGINE = 0
) (
  input logic        clk,
  input logic        rst_n,
  input logic        awvalid,
  input logic        awready,
  input logic [15:0] awaddr,
  input logic        wvalid,
  input logic        wready,
  input logic [31:0] wdata
);

  bit          address_taken;
  bit          data_taken;
  logic [15:0] address;
  logic [31:0] data;

  always @(posedge clk)
    if (!rst_n) begin
      address_taken = 0;
      data_taken = 0;
    end else begin
      if (awvalid && awready) begin
        address_taken = 1;
        address = awaddr;
      end
      if (wvalid && wready) begin
        data_taken = 1;
        data = wdata;
      end
      if (address_taken && data_taken) begin
        if (ENGINE == 0 && address == REG_QP_CMD && data[31:28] == QP_CMD_OPEN) open_written(int'(data[15:0]));
        address_taken = 0;
        data_taken = 0;
      end
    end

endmodule

bind nv_tb_axil nv_tb_open_hold_command_tap #(
  .ENGINE (ENGINE)
) u_open_hold_command_tap (
  .clk     (clk),
  .rst_n   (rst_n),
  .awvalid (awvalid),
  .awready (awready),
  .awaddr  (awaddr),
  .wvalid  (wvalid),
  .wready  (wready),
  .wdata   (wdata)
);
