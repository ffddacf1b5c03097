package nv_tb_link_pkg;
  import nv_tb_pkg::*;
  import nv_tb_model_pkg::*;

  typedef struct {
    byte unsigned    bytes[$];
    longint unsigned release_cycle;
    bit              bad;
  } frame_t;

  // FRAME FILTER
  // A directed test's filter sees every frame before the random faults. It
  // returns LINK_PASS, an extra delay in cycles, or one of the actions below.
  localparam int LINK_PASS = 0;
  localparam int LINK_DROP = -1;
  localparam int LINK_HOLD = -2;
  localparam int LINK_RELEASE = -3;    // pass, with every held frame right behind it

  class nv_tb_link_filter;
    virtual function int judge(int src, const ref byte unsigned bytes[$], input bit is_data, input bit is_ack,
                               input int dest_qpn, input int psn);
      return LINK_PASS;
    endfunction

    // Changes a frame's bytes after capture and the wire check
    virtual function void rewrite(int src, ref byte unsigned bytes[$]);
    endfunction
  endclass

  // Sees the first beat of every frame the transmit stream takes, and the
  // first and last beat of every frame the receive stream takes
  class nv_tb_stream_watch;
    virtual function void first_beat(int src, logic [1023:0] data, realtime offered);
    endfunction

    virtual function void rx_first(int src, const ref byte unsigned bytes[$]);
    endfunction

    virtual function void rx_last(int src, const ref byte unsigned bytes[$]);
    endfunction
  endclass

  // One direction of the link: faults, counts and capture
  class nv_tb_link_dir;
    int src;

    // Settings (parts per million of frames)
    int drop_ppm = 0;
    int dup_ppm = 0;
    int reorder_ppm = 0;
    int reorder_depth = 4;
    int bad_ppm = 0;
    int latency = 16;
    int tx_ready_pct = 100;
    int bubble_pct = 0;
    int fault_data_only = 0;
    bit tx_paused;                       // MAC pause: TX ready held low
    realtime pause_from;                 // timed MAC pause, set from this edge until pause_until
    realtime pause_until;
    int pcap_fd = 0;

    frame_t flight[$];
    frame_t held[$];
    nv_tb_link_filter filter;
    nv_tb_stream_watch watches[$];
    bit seen_psn[int][int];

    longint unsigned frames;
    longint unsigned data_frames;
    longint unsigned ack_frames;
    longint unsigned lost;
    longint unsigned retransmitted;
    longint unsigned dropped;
    longint unsigned duplicated;
    longint unsigned reordered;
    longint unsigned bad_frames;
    longint unsigned delivered;
    longint unsigned injected;

    function new(int src);
      string path;
      this.src = src;
      void'($value$plusargs("LINK_DROP_PPM=%d", drop_ppm));
      void'($value$plusargs("LINK_DUP_PPM=%d", dup_ppm));
      void'($value$plusargs("LINK_REORDER_PPM=%d", reorder_ppm));
      void'($value$plusargs("LINK_REORDER_DEPTH=%d", reorder_depth));
      void'($value$plusargs("LINK_BAD_PPM=%d", bad_ppm));
      void'($value$plusargs("LINK_LATENCY=%d", latency));
      void'($value$plusargs("LINK_TX_READY_PCT=%d", tx_ready_pct));
      void'($value$plusargs("LINK_BUBBLE_PCT=%d", bubble_pct));
      void'($value$plusargs("LINK_FAULT_DATA_ONLY=%d", fault_data_only));
      if ($value$plusargs("PCAP=%s", path)) open_pcap({path, src == 0 ? "_a2b.pcap" : "_b2a.pcap"});
    endfunction

    function void set_faults(int drop, int dup, int reorder, int depth, int bad);
      drop_ppm = drop;
      dup_ppm = dup;
      reorder_ppm = reorder;
      reorder_depth = depth;
      bad_ppm = bad;
    endfunction

    function void clear_seen(int dest_qpn);
      if (seen_psn.exists(dest_qpn)) seen_psn.delete(dest_qpn);
    endfunction

    // PCAP
    function void put32(int fd, int unsigned value);
      $fwrite(fd, "%c%c%c%c", value[7:0], value[15:8], value[23:16], value[31:24]);
    endfunction

    // The capture folder is made here, since the test runner does not know it
    function void open_pcap(string path);
      for (int i = path.len() - 1; i > 0; i--)
        if (path[i] == "/") begin
          void'($system({"mkdir -p ", path.substr(0, i - 1)}));
          break;
        end
      pcap_fd = $fopen(path, "wb");
      if (pcap_fd == 0) begin
        tb_error($sformatf("link%0d: cannot write %s", src, path));
        return;
      end
      put32(pcap_fd, 32'hA1B2_C3D4);
      $fwrite(pcap_fd, "%c%c%c%c", 8'd2, 8'd0, 8'd4, 8'd0);
      put32(pcap_fd, 0);
      put32(pcap_fd, 0);
      put32(pcap_fd, 65535);
      put32(pcap_fd, 1);
    endfunction

    // One pcap microsecond a clock cycle
    function void write_pcap(const ref byte unsigned bytes[$]);
      if (pcap_fd == 0) return;
      put32(pcap_fd, cycle / 1000000);
      put32(pcap_fd, cycle % 1000000);
      put32(pcap_fd, bytes.size());
      put32(pcap_fd, bytes.size());
      foreach (bytes[i]) $fwrite(pcap_fd, "%c", bytes[i]);
    endfunction

    function void close_pcap();
      if (pcap_fd != 0) $fclose(pcap_fd);
      pcap_fd = 0;
    endfunction

    // Returns 1 for a data packet, with its destination QPN and PSN
    function bit classify(const ref byte unsigned bytes[$], output int dest_qpn, output int psn, output bit is_ack);
      int at = 12;
      int ether_type;
      int ihl;
      is_ack = 0;
      dest_qpn = -1;
      psn = -1;
      if (bytes.size() < 14) return 0;
      ether_type = {bytes[12], bytes[13]};
      while ((ether_type == 16'h8100 || ether_type == 16'h88A8) && bytes.size() >= at + 6) begin
        at += 4;
        ether_type = {bytes[at], bytes[at + 1]};
      end
      at += 2;
      if (ether_type != 16'h0800 || bytes.size() < at + 20) return 0;
      ihl = bytes[at] & 4'hF;
      if (bytes[at + 9] != 17) return 0;
      at += ihl * 4 + 8;
      if (bytes.size() < at + 16) return 0;
      dest_qpn = {bytes[at + 1], bytes[at + 2], bytes[at + 3]};
      psn = {bytes[at + 5], bytes[at + 6], bytes[at + 7]};
      is_ack = bytes[at] == OP_ACK;
      return bytes[at] >= OP_FIRST && bytes[at] <= OP_ONLY;
    endfunction

    function bit chance(int ppm);
      return ppm > 0 && int'($urandom % 1000000) < ppm;
    endfunction

    function void enqueue(frame_t f);
      int at = flight.size();
      while (at > 0 && flight[at - 1].release_cycle > f.release_cycle) at--;
      flight.insert(at, f);
    endfunction

    // A whole frame from the transmitter: capture, check, count, then fault
    function void frame_done(ref byte unsigned current[$]);
      frame_t f;
      int dest_qpn;
      int psn;
      bit is_ack;
      bit is_data;
      bit faults_apply;
      frames++;
      write_pcap(current);
      get_model().wire_frame(src, current);
      is_data = classify(current, dest_qpn, psn, is_ack);
      if (is_data) begin
        data_frames++;
        if (seen_psn.exists(dest_qpn) && seen_psn[dest_qpn].exists(psn)) retransmitted++;
        else seen_psn[dest_qpn][psn] = 1;
      end
      if (is_ack) ack_frames++;
      f.bytes = current;
      f.bad = 0;
      f.release_cycle = cycle + latency;
      current.delete();
      if (filter != null) filter.rewrite(src, f.bytes);
      if (filter != null) begin
        int verdict = filter.judge(src, f.bytes, is_data, is_ack, dest_qpn, psn);
        if (verdict == LINK_DROP) begin
          dropped++;
          if (is_data) lost++;
          return;
        end
        if (verdict == LINK_HOLD) begin
          held.push_back(f);
          return;
        end
        if (verdict == LINK_RELEASE) begin
          enqueue(f);
          foreach (held[i]) begin
            held[i].release_cycle = f.release_cycle;
            enqueue(held[i]);
          end
          held.delete();
          return;
        end
        if (verdict > 0) f.release_cycle += verdict;
      end
      faults_apply = is_data || !fault_data_only;
      if (faults_apply && chance(drop_ppm)) begin
        dropped++;
        if (is_data) lost++;
        return;
      end
      if (faults_apply && chance(bad_ppm)) begin
        bad_frames++;
        if (is_data) lost++;
        f.bad = 1;
      end
      if (faults_apply && chance(reorder_ppm)) begin
        reordered++;
        f.release_cycle += 40 * (1 + $urandom % (reorder_depth > 0 ? reorder_depth : 1));
      end
      enqueue(f);
      if (faults_apply && chance(dup_ppm)) begin
        duplicated++;
        f.bad = 0;
        f.release_cycle += 1 + $urandom % 200;
        enqueue(f);
      end
    endfunction

    // A hand-built frame for the receiver, queued behind frames already due
    function void inject(input byte unsigned bytes[$], input bit bad, input int delay = 0);
      frame_t f;
      f.bytes = bytes;
      f.bad = bad;
      f.release_cycle = cycle + delay;
      if (bad) bad_frames++;
      injected++;
      enqueue(f);
    endfunction

    function bit frame_ready();
      return flight.size() != 0 && flight[0].release_cycle <= cycle;
    endfunction

    function string summary();
      return $sformatf("link %s: %0d frames (%0d data, %0d ACK), %0d data packets lost, %0d retransmitted, %0d dropped, %0d bad, %0d duplicated, %0d reordered",
                       src == 0 ? "A->B" : "B->A", frames, data_frames, ack_frames, lost, retransmitted, dropped,
                       bad_frames, duplicated, reordered);
    endfunction
  endclass

  nv_tb_link_dir links[2];

  function automatic nv_tb_link_dir get_link(int src);
    if (links[src] == null) links[src] = new(src);
    return links[src];
  endfunction

endpackage

// One direction of the link: TX of one engine to RX of the other
module nv_tb_link_path
  import nv_tb_pkg::*;
  import nv_tb_link_pkg::*;
#(
  parameter int SRC = 0
) (
  input  logic          clk,
  input  logic          tx_rst_n,     // with the transmitting engine
  input  logic          rx_rst_n,     // with the receiving engine

  input  logic          tx_tvalid,
  output logic          tx_tready,
  input  logic [1023:0] tx_tdata,
  input  logic [127:0]  tx_tkeep,
  input  logic          tx_tlast,

  output logic          rx_tvalid,
  input  logic          rx_tready,
  output logic [1023:0] rx_tdata,
  output logic [127:0]  rx_tkeep,
  output logic          rx_tlast,
  output logic          rx_tuser
);

  nv_tb_link_dir link = get_link(SRC);
  byte unsigned current[$];
  frame_t presenting;
  bit busy;
  int beat;
  bit tready_seen;
  bit offering;
  realtime offered;          // first edge at which the beat waiting now was valid

  // TX SIDE
  always @(posedge clk or negedge tx_rst_n) begin
    if (!tx_rst_n) begin
      tx_tready <= 1'b0;
      current.delete();
      offering = 0;
    end else begin
      if (tx_tvalid && !offering) begin
        offering = 1;
        offered = $realtime;
      end
      if (tx_tvalid && tx_tready) begin
        automatic int count = 0;
        offering = 0;
        for (int i = 0; i < 128; i++) count += tx_tkeep[i];
        if (!tx_tlast && tx_tkeep != '1)
          tb_error($sformatf("link%0d: TX beat before the last has TKEEP %h", SRC, tx_tkeep));
        if (tx_tlast && (count == 0 || tx_tkeep != (129'(1) << count) - 1))
          tb_error($sformatf("link%0d: TX last beat has TKEEP %h, not a run from lane 0", SRC, tx_tkeep));
        if (current.size() == 0) foreach (link.watches[i]) link.watches[i].first_beat(SRC, tx_tdata, offered);
        for (int i = 0; i < count; i++) current.push_back(tx_tdata[8*i +: 8]);
        if (tx_tlast) link.frame_done(current);
      end
      tx_tready <= !link.tx_paused && !($realtime >= link.pause_from && $realtime < link.pause_until) &&
                   (link.tx_ready_pct >= 100 || int'($urandom % 100) < link.tx_ready_pct);
    end
  end

  // RX SIDE
  // Frames leave without waiting for rx_tready, which must stay high once up
  always @(posedge clk or negedge rx_rst_n) begin
    if (!rx_rst_n) begin
      rx_tvalid <= 1'b0;
      rx_tlast <= 1'b0;
      rx_tuser <= 1'b0;
      rx_tkeep <= '0;
      rx_tdata <= '0;
      link.flight.delete();
      busy = 0;
      tready_seen = 0;
    end else begin
      if (rx_tready) tready_seen = 1;
      else if (tready_seen) tb_error($sformatf("link%0d: rx_tready low after it was high (MAC back-pressured)", SRC));
      if (rx_tvalid) begin
        if (!rx_tready) tb_error($sformatf("link%0d: RX beat presented while rx_tready is low", SRC));
        if (beat == 0) foreach (link.watches[i]) link.watches[i].rx_first(SRC, presenting.bytes);
        beat++;
        if (rx_tlast) begin
          busy = 0;
          link.delivered++;
          foreach (link.watches[i]) link.watches[i].rx_last(SRC, presenting.bytes);
        end
      end
      rx_tvalid <= 1'b0;
      rx_tlast <= 1'b0;
      rx_tuser <= 1'b0;
      if (!busy && rx_tready && link.frame_ready()) begin
        presenting = link.flight.pop_front();
        busy = 1;
        beat = 0;
      end
      if (busy && !(beat != 0 && link.bubble_pct > 0 && int'($urandom % 100) < link.bubble_pct)) begin
        automatic int first = beat * 128;
        automatic int count = presenting.bytes.size() - first;
        automatic logic [1023:0] data = '0;
        if (count > 128) count = 128;
        for (int i = 0; i < count; i++) data[8*i +: 8] = presenting.bytes[first + i];
        rx_tvalid <= 1'b1;
        rx_tdata <= data;
        rx_tkeep <= (129'(1) << count) - 1;
        rx_tlast <= first + count == presenting.bytes.size();
        rx_tuser <= presenting.bad && first + count == presenting.bytes.size();
      end
    end
  end

endmodule

// Link between engine A and engine B, one path each way
module nv_tb_link (
  input  logic          clk,
  input  logic          a_rst_n,
  input  logic          b_rst_n,

  input  logic          a_tx_tvalid,
  output logic          a_tx_tready,
  input  logic [1023:0] a_tx_tdata,
  input  logic [127:0]  a_tx_tkeep,
  input  logic          a_tx_tlast,
  output logic          a_rx_tvalid,
  input  logic          a_rx_tready,
  output logic [1023:0] a_rx_tdata,
  output logic [127:0]  a_rx_tkeep,
  output logic          a_rx_tlast,
  output logic          a_rx_tuser,

  input  logic          b_tx_tvalid,
  output logic          b_tx_tready,
  input  logic [1023:0] b_tx_tdata,
  input  logic [127:0]  b_tx_tkeep,
  input  logic          b_tx_tlast,
  output logic          b_rx_tvalid,
  input  logic          b_rx_tready,
  output logic [1023:0] b_rx_tdata,
  output logic [127:0]  b_rx_tkeep,
  output logic          b_rx_tlast,
  output logic          b_rx_tuser
);

  nv_tb_link_path #(
    .SRC (0)
  ) u_a2b (
    .clk       (clk),
    .tx_rst_n  (a_rst_n),
    .rx_rst_n  (b_rst_n),
    .tx_tvalid (a_tx_tvalid),
    .tx_tready (a_tx_tready),
    .tx_tdata  (a_tx_tdata),
    .tx_tkeep  (a_tx_tkeep),
    .tx_tlast  (a_tx_tlast),
    .rx_tvalid (b_rx_tvalid),
    .rx_tready (b_rx_tready),
    .rx_tdata  (b_rx_tdata),
    .rx_tkeep  (b_rx_tkeep),
    .rx_tlast  (b_rx_tlast),
    .rx_tuser  (b_rx_tuser)
  );

  nv_tb_link_path #(
    .SRC (1)
  ) u_b2a (
    .clk       (clk),
    .tx_rst_n  (b_rst_n),
    .rx_rst_n  (a_rst_n),
    .tx_tvalid (b_tx_tvalid),
    .tx_tready (b_tx_tready),
    .tx_tdata  (b_tx_tdata),
    .tx_tkeep  (b_tx_tkeep),
    .tx_tlast  (b_tx_tlast),
    .rx_tvalid (a_rx_tvalid),
    .rx_tready (a_rx_tready),
    .rx_tdata  (a_rx_tdata),
    .rx_tkeep  (a_rx_tkeep),
    .rx_tlast  (a_rx_tlast),
    .rx_tuser  (a_rx_tuser)
  );

endmodule
