module tb_rx_parser;
  import nv_pkg::*;

  localparam int NQP = 64;
  localparam nv_cfg_t CFG = '{
      num_qp: NQP,
      num_cq: 16,
      ev_entries: 1024,
      ev_reserved: 64,
      ev_cap_default: 256,
      wqe_slots: 16,
      window: 256,
      max_reads: 32,
      retx_slots: 2,
      rx_fifo_beats: 128
  };
  localparam logic [15:0] UDP_PORT = 16'h4E56;

  // Parser contract used by the model
  localparam int FIFO_BEATS = 128;
  localparam int HDR_SLOTS = 128;
  localparam int ACK_SLOTS = 8;
  localparam int OUT_SLACK = 3;  // beats read from the frame FIFO, not yet taken
  localparam int MAX_BEATS = 33;  // room held by a data frame is capped here
  localparam int DECIDE_LAT = 2;  // first beat to room decision
  localparam int CRED_LAT = 3;  // last beat to credit request
  localparam int VERDICT_LAT = 5;  // last beat to verdict (credit answer)
  localparam int OUT_LAT = 6;  // last beat to counter, ACK event and header
  localparam longint WATCHDOG = 64'd3_000_000;

  typedef enum int {
    K_NONE,
    K_ACK,
    K_DATA
  } kind_e;

  typedef enum int {
    O_ACCEPT,
    O_FIFO_FULL,
    O_BAD_FLAG,
    O_MALFORMED,
    O_UNKNOWN_QP,
    O_NO_CREDIT
  } outcome_e;

  typedef enum int {
    C_NONE,
    C_ETYPE,
    C_3TAGS,
    C_VERSION,
    C_IHL,
    C_MF,
    C_FRAG,
    C_PROTO,
    C_CSUM,
    C_PORT,
    C_UDPLEN,
    C_OPCODE,
    C_DATA_SHORT,
    C_ACK_LEN,
    C_TOT_SHORT,
    C_TRUNC,
    C_BIG,
    C_COUNT
  } corrupt_e;

  class frame_c;
    int id;
    corrupt_e corrupt;
    bit bad_flag;
    byte unsigned bytes[$];
    logic [DATA_W-1:0] beats[$];
    // reference parse of the first beat
    kind_e kind;
    bit malformed;
    longint qpn24;
    int l2;
    int ihl;
    int tot;
    int udp_len;
    int opcode;
    int psn;
    int msn;
    longint offset;
    logic [63:0] sack;
    int payload_len;
    int payload_start;
    int need;  // frame FIFO beats held from the first beat
    int stored;  // beats forwarded to placement
    // timing and outcome
    longint first_cyc;
    longint last_cyc;
    outcome_e outcome;
    bit res_ack;
    bit res_hdr;
    int res_beats;
    longint pop_cyc;  // ACK event or header taken, -1 before
    longint beat_taken[$];  // cycles its stored beats were taken
    longint drop_cyc;  // verdict cycle of a dropped frame
  endclass

  // DUT
  logic                        clk;
  logic                        rst_n;
  nv_csr_cfg_t                 csr;
  logic                        init_done;
  logic                        rx_tvalid;
  logic                        rx_tready;
  logic           [DATA_W-1:0] rx_tdata;
  logic           [KEEP_W-1:0] rx_tkeep;
  logic                        rx_tlast;
  logic                        rx_tuser;
  logic                        qps_rd_valid;
  qpn_t                        qps_rd_qpn;
  logic                        qps_rd_ready;
  logic                        cred_req_valid;
  nv_credit_req_t              cred_req;
  logic                        cred_rsp_valid;
  logic                        cred_rsp_ok;
  logic                        ack_ev_valid;
  logic                        ack_ev_ready;
  nv_event_t                   ack_ev;
  logic                        pkt_valid;
  logic                        pkt_ready;
  nv_rx_pkt_t                  pkt;
  logic                        beat_valid;
  logic                        beat_ready;
  nv_rx_beat_t                 beat;
  nv_cnt_vec_t                 cnt_inc;

  nv_rx_parser #(
      .CFG(CFG)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .csr           (csr),
      .init_done     (init_done),
      .rx_tvalid     (rx_tvalid),
      .rx_tready     (rx_tready),
      .rx_tdata      (rx_tdata),
      .rx_tkeep      (rx_tkeep),
      .rx_tlast      (rx_tlast),
      .rx_tuser      (rx_tuser),
      .qps_rd_valid  (qps_rd_valid),
      .qps_rd_qpn    (qps_rd_qpn),
      .qps_rd_ready  (qps_rd_ready),
      .cred_req_valid(cred_req_valid),
      .cred_req      (cred_req),
      .cred_rsp_valid(cred_rsp_valid),
      .cred_rsp_ok   (cred_rsp_ok),
      .ack_ev_valid  (ack_ev_valid),
      .ack_ev_ready  (ack_ev_ready),
      .ack_ev        (ack_ev),
      .pkt_valid     (pkt_valid),
      .pkt_ready     (pkt_ready),
      .pkt           (pkt),
      .beat_valid    (beat_valid),
      .beat_ready    (beat_ready),
      .beat          (beat),
      .cnt_inc       (cnt_inc)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  longint cyc;
  int     errors;
  bit     verbose;

  always @(posedge clk) begin
    cyc <= cyc + 1;
  end

  always @(posedge clk) begin
    if (cyc > WATCHDOG) begin
      $fatal(1, "watchdog: %0d cycles", cyc);
    end
  end

  task automatic fail(input string msg);
    errors++;
    $error("[%0d] %s", cyc, msg);
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endtask

  // FRAME BUILDER
  function automatic int rand_tpid();
    return ($urandom_range(1) == 1) ? 16'h8100 : 16'h88A8;
  endfunction

  function automatic void push16(ref byte unsigned b[$], input int value);
    b.push_back(8'(value >> 8));
    b.push_back(8'(value));
  endfunction

  function automatic void push_rand(ref byte unsigned b[$], input int count);
    repeat (count) b.push_back(8'($urandom));
  endfunction

  function automatic int ones_sum(ref byte unsigned b[$], input int start, input int words);
    int sum = 0;
    for (int i = 0; i < words; i++) begin
      sum += {b[start+2*i], b[start+2*i+1]};
    end
    while (sum > 16'hFFFF) begin
      sum = (sum & 16'hFFFF) + (sum >> 16);
    end
    return sum;
  endfunction

  // A frame of the wire format, with one corruption or none
  function automatic frame_c build(input int ntags, input int ihl, input kind_e kind,
                                   input longint qpn24, input int payload, input int pad,
                                   input bit bad_flag, input corrupt_e corrupt);
    frame_c f = new();
    int     ip;
    int     hdr_len;
    int     udp_len;
    int     tot;
    int     ihl_field;
    int     opcode;
    int     frame_len;
    int     sum;

    f.corrupt  = corrupt;
    f.bad_flag = bad_flag;
    if (corrupt == C_BIG) begin
      kind    = K_DATA;
      payload = 4097 + $urandom_range(60);
    end
    if (corrupt == C_ACK_LEN) kind = K_ACK;
    hdr_len = (kind == K_ACK) ? 24 : 16;
    if (kind == K_ACK) begin
      opcode = 8'h10;
    end else begin
      opcode = $urandom_range(4, 1);
    end
    if (corrupt == C_OPCODE) begin
      int bad_ops[6] = '{0, 5, 6, 8'h0F, 8'h11, 8'hFF};
      opcode = bad_ops[$urandom_range(5)];
    end
    udp_len = 8 + hdr_len + payload;
    if (corrupt == C_DATA_SHORT) begin
      udp_len = 8 + $urandom_range(15);
    end
    if (corrupt == C_ACK_LEN) begin
      udp_len = ($urandom_range(1) == 1) ? 8 + 16 + $urandom_range(7) :
          8 + 25 + $urandom_range(200);
    end
    tot = 4 * ihl + udp_len;
    if (corrupt == C_TOT_SHORT) begin
      tot     = 4 * ihl + $urandom_range(7);
      udp_len = tot - 4 * ihl;
    end
    ihl_field = ihl;
    if (corrupt == C_IHL) begin
      ihl_field = $urandom_range(4);
    end

    // Ethernet and tags
    push_rand(f.bytes, 12);
    for (int t = 0; t < ((corrupt == C_3TAGS) ? 3 : ntags); t++) begin
      push16(f.bytes, rand_tpid());
      push_rand(f.bytes, 2);
    end
    push16(f.bytes, (corrupt == C_ETYPE) ? 16'h86DD : 16'h0800);

    // IPv4
    ip = f.bytes.size();
    f.bytes.push_back(8'({(corrupt == C_VERSION) ? 4'd6 : 4'd4, 4'(ihl_field)}));
    push_rand(f.bytes, 1);
    push16(f.bytes, tot);
    push_rand(f.bytes, 2);
    begin
      int flags = ($urandom_range(1) == 1) ? 16'h4000 : 16'h0000;
      if (corrupt == C_MF) flags |= 16'h2000;
      if (corrupt == C_FRAG) flags |= $urandom_range(16'h1FFF, 1);
      if ($urandom_range(3) == 0) flags |= 16'h8000;  // reserved bit, not checked
      push16(f.bytes, flags);
    end
    push_rand(f.bytes, 1);
    f.bytes.push_back((corrupt == C_PROTO) ? 8'd6 : IP_PROTO_UDP);
    push16(f.bytes, 0);
    push_rand(f.bytes, 8 + 4 * (ihl - 5));
    sum = ones_sum(f.bytes, ip, 2 * ((ihl_field >= 5) ? ihl_field : 5));
    sum = 16'hFFFF & ~sum;
    if (corrupt == C_CSUM) begin
      sum ^= 1 << $urandom_range(15);
    end
    f.bytes[ip+10] = 8'(sum >> 8);
    f.bytes[ip+11] = 8'(sum);

    // UDP
    push_rand(f.bytes, 2);
    push16(f.bytes, (corrupt == C_PORT) ? int'(UDP_PORT ^ 16'(1 << $urandom_range(15))) : UDP_PORT);
    push16(f.bytes, (corrupt == C_UDPLEN) ? (udp_len + $urandom_range(8, 1)) % 65536 : udp_len);
    push_rand(f.bytes, 2);

    // Transport header
    f.bytes.push_back(8'(opcode));
    f.bytes.push_back(8'(qpn24 >> 16));
    f.bytes.push_back(8'(qpn24 >> 8));
    f.bytes.push_back(8'(qpn24));
    push_rand(f.bytes, hdr_len - 4);
    push_rand(f.bytes,
              (corrupt == C_BIG) ? payload : (udp_len > 8 + hdr_len ? udp_len - 8 - hdr_len : 0));
    push_rand(f.bytes, pad);

    frame_len = f.bytes.size();
    if (corrupt == C_TRUNC) begin
      // often one byte short, the case a byte count off by one lets through
      frame_len = ($urandom_range(1) == 1) ? ip + tot - 1 : $urandom_range(ip + tot - 1, 1);
      while (f.bytes.size() > frame_len) void'(f.bytes.pop_back());
    end

    // Beats, with noise past the end of the frame
    for (int start = 0; start < f.bytes.size(); start += KEEP_W) begin
      logic [DATA_W-1:0] data;
      for (int n = 0; n < KEEP_W; n++) begin
        data[8*n+:8] = (start + n < f.bytes.size()) ? f.bytes[start+n] : 8'($urandom);
      end
      f.beats.push_back(data);
    end
    analyze(f);
    return f;
  endfunction

  // REFERENCE PARSE AND CHECKS
  // Field positions follow the tags and IHL (read as 5 when below); every
  // wire-format rule is checked on the bytes of the first beat.
  function automatic void analyze(frame_c f);
    byte unsigned b       [$];
    int           t1;
    int           t2;
    int           t3;
    bit           tag1;
    bit           tag2;
    int           etype;
    int           ip;
    int           ver;
    int           ihl_pos;
    int           flags;
    int           sum;
    int           u;
    int           t;
    int           dport;
    bit           len_ok;

    for (int n = 0; n < KEEP_W; n++) begin
      b.push_back(f.beats[0][8*n+:8]);
    end
    t1 = {b[12], b[13]};
    t2 = {b[16], b[17]};
    t3 = {b[20], b[21]};
    tag1 = (t1 == 16'h8100) || (t1 == 16'h88A8);
    tag2 = tag1 && ((t2 == 16'h8100) || (t2 == 16'h88A8));
    f.l2 = tag2 ? 22 : tag1 ? 18 : 14;
    etype = tag2 ? t3 : tag1 ? t2 : t1;
    ip = f.l2;
    ver = b[ip] >> 4;
    f.ihl = b[ip] & 15;
    ihl_pos = (f.ihl < 5) ? 5 : f.ihl;
    f.tot = {b[ip+2], b[ip+3]};
    flags = {b[ip+6], b[ip+7]};
    sum = ones_sum(b, ip, 2 * f.ihl);
    u = ip + 4 * ihl_pos;
    dport = {b[u+2], b[u+3]};
    f.udp_len = {b[u+4], b[u+5]};
    t = u + 8;
    f.opcode = b[t];
    f.qpn24 = {b[t+1], b[t+2], b[t+3]};
    f.psn = {b[t+5], b[t+6], b[t+7]};
    f.msn = {b[t+8], b[t+9]};
    f.offset = {b[t+12], b[t+13], b[t+14], b[t+15]};
    f.sack = {b[t+16], b[t+17], b[t+18], b[t+19], b[t+20], b[t+21], b[t+22], b[t+23]};
    f.kind = (f.opcode == 8'h10) ? K_ACK : ((f.opcode >= 1) && (f.opcode <= 4)) ? K_DATA : K_NONE;
    f.payload_len = f.udp_len - 24;
    f.payload_start = f.l2 + 4 * f.ihl + 24;
    if (f.kind == K_ACK) begin
      len_ok = (f.udp_len == 32);
    end else begin
      len_ok = (f.udp_len >= 24) && (f.udp_len <= 24 + 4096);
    end
    f.malformed = !((etype == 16'h0800) && (ver == 4) && (f.ihl >= 5) && ((flags & 16'h3FFF) == 0)
                    && (b[ip+9] == 17) && (sum == 16'hFFFF) && (dport == UDP_PORT)
                    && (f.tot >= 4 * f.ihl) && (f.udp_len == f.tot - 4 * f.ihl)
                    && (f.kind != K_NONE) && len_ok && (f.bytes.size() >= f.l2 + f.tot));
    f.need = 0;
    if ((f.kind == K_DATA) && (f.udp_len > 24)) begin
      f.need = (f.l2 + f.tot + KEEP_W - 1) / KEEP_W;
      if (f.need > MAX_BEATS) f.need = MAX_BEATS;
    end
    f.stored   = (!f.malformed && (f.kind == K_DATA) && (f.payload_len > 0)) ? f.need : 0;
    f.pop_cyc  = -1;
    f.drop_cyc = -1;
  endfunction

  // ENVIRONMENT STATE
  bit qp_ready[NQP];
  int credit_pct;  // chance a credit is granted
  int ready_pct;  // chance each output is ready in a cycle
  int pkt_ready_pct;  // the same for headers
  int beat_ready_pct;  // the same for payload beats
  bit strict;  // all outputs ready: latencies are exact
  frame_c frames[$];  // sent, in order
  frame_c tx_queue[$];  // to send
  frame_c rx_queue[$];  // beats under way at the port, in order
  frame_c wait_verdict[$];  // last beat in, waiting for the verdict
  frame_c holders[$];  // frames that may still hold FIFO room
  frame_c exp_ack[$];
  frame_c exp_pkt[$];
  frame_c exp_beat_frame[$];
  int exp_beat_idx;
  longint credit_req_cyc[$];
  int credit_req_qpn[$];
  bit credit_req_ok[$];
  int rx_beat;
  int gap_max;  // idle cycles between frames, at most
  int beat_gap_pct;  // chance of an idle cycle inside a frame
  int count[O_NO_CREDIT+1];
  int by_corrupt[C_COUNT];
  int accepted_data_beats;
  int full_either;

  // QP STATE AND CREDIT RESPONDERS
  bit qps_expect;
  int qps_expect_qpn;
  bit cred_pipe_valid;
  bit cred_pipe_ok;

  always @(posedge clk) begin
    if (!rst_n) begin
      qps_rd_ready   <= 1'b0;
      cred_rsp_valid <= 1'b0;
      cred_rsp_ok    <= 1'b0;
      cred_pipe_valid = 1'b0;
    end else begin
      // lookup: answer in the next cycle, noise when there was no lookup
      if (qps_rd_valid) begin
        qps_rd_ready <= qp_ready[qps_rd_qpn];
      end else begin
        qps_rd_ready <= 1'($urandom);
      end

      // credit: answer two cycles after the request
      cred_rsp_valid <= cred_pipe_valid;
      cred_rsp_ok    <= cred_pipe_valid ? cred_pipe_ok : 1'($urandom);
      cred_pipe_valid = cred_req_valid;
      cred_pipe_ok    = ($urandom_range(99) < credit_pct);
      if (cred_req_valid) begin
        credit_req_cyc.push_back(cyc);
        credit_req_qpn.push_back(int'(cred_req.qpn));
        credit_req_ok.push_back(cred_pipe_ok);
      end
    end
  end

  // OUTPUT READY
  always @(posedge clk) begin
    ack_ev_ready <= ($urandom_range(99) < ready_pct);
    pkt_ready    <= ($urandom_range(99) < pkt_ready_pct);
    beat_ready   <= ($urandom_range(99) < beat_ready_pct);
  end

  // ROOM MODEL
  // A frame's room is decided DECIDE_LAT cycles after its first beat. Earlier
  // frames hold their slots until their output is taken or until their verdict
  // when dropped. Frame FIFO beats are freed when read, which is up to
  // OUT_SLACK beats before they are taken.
  function automatic void room_at(input longint d, output int acks, output int hdrs,
                                  output int beats_hi);
    acks     = 0;
    hdrs     = 0;
    beats_hi = 0;
    foreach (holders[i]) begin
      frame_c g = holders[i];
      bit holding;
      if (g.drop_cyc >= 0) begin
        holding = (g.drop_cyc >= d);
        if (holding) beats_hi += g.res_beats;
      end else begin
        holding = (g.pop_cyc < 0) || (g.pop_cyc >= d);
        for (int k = 0; k < g.res_beats; k++) begin
          if ((k >= g.beat_taken.size()) || (g.beat_taken[k] >= d)) beats_hi++;
        end
      end
      if (holding && g.res_ack) acks++;
      if (holding && g.res_hdr) hdrs++;
    end
  endfunction

  function automatic void prune_holders(input longint d);
    while (holders.size() != 0) begin
      frame_c g = holders[0];
      longint done;
      if (g.drop_cyc >= 0) begin
        done = g.drop_cyc;
      end else if ((g.res_ack || g.res_hdr) && (g.pop_cyc < 0)) begin
        break;
      end else if (g.beat_taken.size() < g.res_beats) begin
        break;
      end else begin
        done = g.pop_cyc;
        if (g.res_beats != 0)
          done = (g.beat_taken[g.res_beats-1] > done) ? g.beat_taken[g.res_beats-1] : done;
      end
      if (done >= d) break;
      void'(holders.pop_front());
    end
  endfunction

  // Verdict of the oldest frame waiting, seen as one counter pulse
  task automatic check_verdict(input outcome_e got);
    frame_c   f;
    outcome_e expect_o;
    longint   d;
    int       acks;
    int       hdrs;
    int       beats_hi;
    int       beats_lo;
    bit       must_full;
    bit       may_full;
    int       req;

    if (wait_verdict.size() == 0) begin
      fail($sformatf("verdict %s without a frame", got.name()));
      return;
    end
    f = wait_verdict.pop_front();
    if (cyc != f.last_cyc + OUT_LAT) begin
      fail($sformatf("frame %0d verdict after %0d cycles", f.id, cyc - f.last_cyc));
    end

    // room
    d = f.first_cyc + DECIDE_LAT;
    prune_holders(d);
    room_at(d, acks, hdrs, beats_hi);
    beats_lo  = (beats_hi > OUT_SLACK) ? beats_hi - OUT_SLACK : 0;
    must_full = 1'b0;
    may_full  = 1'b0;
    if (f.kind == K_ACK) begin
      must_full = (acks >= ACK_SLOTS);
      may_full  = must_full;
    end else if (f.kind == K_DATA) begin
      must_full = (hdrs >= HDR_SLOTS) || (beats_lo + f.need > FIFO_BEATS);
      may_full  = (hdrs >= HDR_SLOTS) || (beats_hi + f.need > FIFO_BEATS);
    end

    // credit request, made only for a frame passing every other check
    req = -1;
    foreach (credit_req_cyc[i]) begin
      if (credit_req_cyc[i] == f.last_cyc + CRED_LAT) req = i;
    end

    if (must_full) begin
      expect_o = O_FIFO_FULL;
    end else if (may_full && (got == O_FIFO_FULL)) begin
      // within the few beats the output stage may have taken early
      expect_o = O_FIFO_FULL;
      full_either++;
    end else if (f.bad_flag) begin
      expect_o = O_BAD_FLAG;
    end else if (f.malformed) begin
      expect_o = O_MALFORMED;
    end else if ((f.qpn24 >= NQP) || !qp_ready[f.qpn24]) begin
      expect_o = O_UNKNOWN_QP;
    end else if (req < 0) begin
      expect_o = O_ACCEPT;
      fail($sformatf("frame %0d: no credit request", f.id));
    end else begin
      expect_o = credit_req_ok[req] ? O_ACCEPT : O_NO_CREDIT;
    end
    if (got != expect_o) begin
      fail($sformatf("frame %0d (%s, kind %s, bad %0d, malformed %0d, QPN %0d): %s, expected %s",
                     f.id, f.corrupt.name(), f.kind.name(), f.bad_flag, f.malformed, f.qpn24,
                     got.name(), expect_o.name()));
    end
    if ((req >= 0) != ((got == O_ACCEPT) || (got == O_NO_CREDIT))) begin
      fail($sformatf("frame %0d: credit request %0d with verdict %s", f.id, req >= 0, got.name()));
    end
    if (req >= 0) begin
      if (credit_req_qpn[req] != f.qpn24) begin
        fail($sformatf("frame %0d: credit for QPN %0d", f.id, credit_req_qpn[req]));
      end
      credit_req_cyc.delete(req);
      credit_req_qpn.delete(req);
      credit_req_ok.delete(req);
    end
    if ((credit_req_cyc.size() != 0) && (credit_req_cyc[0] < f.last_cyc + CRED_LAT)) begin
      fail("credit request for no frame");
      void'(credit_req_cyc.pop_front());
      void'(credit_req_qpn.pop_front());
      void'(credit_req_ok.pop_front());
    end

    f.outcome = got;
    count[got]++;
    if (verbose) begin
      $display("[%0d] frame %0d %s kind %s need %0d: %s (acks %0d hdrs %0d beats %0d)", cyc, f.id,
               f.corrupt.name(), f.kind.name(), f.need, got.name(), acks, hdrs, beats_hi);
    end

    // room held by this frame, as the parser sees it
    if (got != O_FIFO_FULL) begin
      f.res_ack   = (f.kind == K_ACK);
      f.res_hdr   = (f.kind == K_DATA);
      f.res_beats = f.need;
    end
    if (got != O_ACCEPT) begin
      f.drop_cyc = f.last_cyc + VERDICT_LAT;
    end else if (f.kind == K_ACK) begin
      exp_ack.push_back(f);
    end else begin
      exp_pkt.push_back(f);
      if (f.stored != 0) begin
        exp_beat_frame.push_back(f);
        accepted_data_beats += f.stored;
      end
    end
    if (f.res_ack || f.res_hdr) begin
      holders.push_back(f);
    end
  endtask

  // MONITOR
  always @(posedge clk) begin
    if (rst_n) begin
      // QP lookup one cycle after each first beat
      if (qps_expect != qps_rd_valid) begin
        fail($sformatf("QP lookup %0d, expected %0d", qps_rd_valid, qps_expect));
      end else if (qps_expect && (int'(qps_rd_qpn) != qps_expect_qpn)) begin
        fail($sformatf("QP lookup for %0d, expected %0d", qps_rd_qpn, qps_expect_qpn));
      end
      qps_expect = 1'b0;

      // port
      if (rx_tvalid && rx_tready) begin
        frame_c f;
        if (rx_queue.size() == 0) begin
          fail("beat with no frame");
        end else begin
          f = rx_queue[0];
          if (rx_beat == 0) begin
            f.first_cyc    = cyc;
            qps_expect     = (f.qpn24 < NQP);
            qps_expect_qpn = int'(f.qpn24);
          end
          if (rx_tlast) begin
            f.last_cyc = cyc;
            wait_verdict.push_back(f);
            void'(rx_queue.pop_front());
            rx_beat = 0;
          end else begin
            rx_beat++;
          end
        end
      end

      // verdicts
      if (cnt_inc != '0) begin
        outcome_e got;
        if (!$onehot(cnt_inc)) begin
          fail($sformatf("counters %b", cnt_inc));
        end
        got = cnt_inc[CNT_RX_FRAMES] ? O_ACCEPT
            : cnt_inc[CNT_RX_FIFO_FULL] ? O_FIFO_FULL
            : cnt_inc[CNT_RX_BAD_FLAG] ? O_BAD_FLAG
            : cnt_inc[CNT_RX_MALFORMED] ? O_MALFORMED
            : cnt_inc[CNT_RX_UNKNOWN_QP] ? O_UNKNOWN_QP
            : O_NO_CREDIT;
        if ((cnt_inc & ~(nv_cnt_vec_t'(1) << CNT_RX_FRAMES | nv_cnt_vec_t'(1) << CNT_RX_FIFO_FULL
                         | nv_cnt_vec_t'(1) << CNT_RX_BAD_FLAG
                         | nv_cnt_vec_t'(1) << CNT_RX_MALFORMED
                         | nv_cnt_vec_t'(1) << CNT_RX_UNKNOWN_QP
                         | nv_cnt_vec_t'(1) << CNT_RX_NO_CREDIT)) != '0) begin
          fail($sformatf("counter outside the parser's: %b", cnt_inc));
        end
        check_verdict(got);
      end else if ((wait_verdict.size() != 0) && (cyc > wait_verdict[0].last_cyc + OUT_LAT)) begin
        fail($sformatf("frame %0d: no verdict", wait_verdict[0].id));
        void'(wait_verdict.pop_front());
      end

      // ACK events
      if (ack_ev_valid && ack_ev_ready) begin
        if (exp_ack.size() == 0) begin
          fail("unexpected ACK event");
        end else begin
          automatic frame_c f = exp_ack.pop_front();
          if ((ack_ev.kind != EV_RX_ACK) || (longint'(ack_ev.qpn) != f.qpn24)
              || (int'(ack_ev.body.rx_ack.cum_psn) != f.psn)
              || (int'(ack_ev.body.rx_ack.conf_msn) != f.msn)
              || (ack_ev.body.rx_ack.sack != f.sack) || (ack_ev.body.rx_ack.high_psn != psn_t'(f.offset))) begin
            fail($sformatf("frame %0d: ACK event %p", f.id, ack_ev));
          end
          if (strict && (cyc != f.last_cyc + OUT_LAT)) begin
            fail($sformatf("frame %0d: ACK event after %0d cycles", f.id, cyc - f.last_cyc));
          end
          f.pop_cyc = cyc;
        end
      end

      // headers
      if (pkt_valid && pkt_ready) begin
        if (exp_pkt.size() == 0) begin
          fail("unexpected header");
        end else begin
          automatic frame_c f = exp_pkt.pop_front();
          if ((longint'(pkt.qpn) != f.qpn24) || (int'(pkt.opcode) != f.opcode)
              || (int'(pkt.psn) != f.psn) || (int'(pkt.msn) != f.msn)
              || (longint'(pkt.offset) != f.offset) || (int'(pkt.payload_len) != f.payload_len)
              || (int'(pkt.payload_start) != f.payload_start)
              || (pkt.has_payload_beats != (f.payload_len != 0))) begin
            fail($sformatf("frame %0d: header %p", f.id, pkt));
          end
          if (strict && (cyc != f.last_cyc + OUT_LAT)) begin
            fail($sformatf("frame %0d: header after %0d cycles", f.id, cyc - f.last_cyc));
          end
          f.pop_cyc = cyc;
        end
      end

      // payload beats
      if (beat_valid && beat_ready) begin
        if (exp_beat_frame.size() == 0) begin
          fail("unexpected beat");
        end else begin
          automatic frame_c f = exp_beat_frame[0];
          if ((beat.data !== f.beats[exp_beat_idx])
              || (beat.last != (exp_beat_idx == f.stored - 1))) begin
            fail($sformatf("frame %0d: beat %0d of %0d wrong (last %0d)", f.id, exp_beat_idx,
                           f.stored, beat.last));
          end
          f.beat_taken.push_back(cyc);
          exp_beat_idx++;
          if (exp_beat_idx == f.stored) begin
            void'(exp_beat_frame.pop_front());
            exp_beat_idx = 0;
          end
        end
      end
    end
  end

  // DRIVER
  // Beats are driven at the falling edge; the parser never stalls the MAC
  // once init_done is high.
  task automatic drive_frames();
    while (tx_queue.size() != 0) begin
      frame_c f = tx_queue.pop_front();
      rx_queue.push_back(f);
      for (int k = 0; k < f.beats.size(); k++) begin
        if ((k != 0) && ($urandom_range(99) < beat_gap_pct)) begin
          rx_tvalid = 1'b0;
          @(negedge clk);
        end
        rx_tvalid = 1'b1;
        rx_tdata  = f.beats[k];
        rx_tlast  = (k == f.beats.size() - 1);
        rx_tkeep  = rx_tlast ? ((KEEP_W)'(1) << ((f.bytes.size() - 1) % KEEP_W + 1)) - 1'b1 : '1;
        rx_tuser  = rx_tlast ? f.bad_flag : 1'($urandom);
        @(negedge clk);
        while (!rx_tready) @(negedge clk);
      end
      rx_tvalid = 1'b0;
      rx_tdata  = {DATA_W / 32{$urandom}};
      if (gap_max != 0) begin
        repeat ($urandom_range(gap_max)) @(negedge clk);
      end
    end
    rx_tvalid = 1'b0;
  endtask

  int next_id;

  task automatic queue_frame(input frame_c f);
    f.id = next_id++;
    frames.push_back(f);
    tx_queue.push_back(f);
    by_corrupt[f.corrupt]++;
    if ((f.corrupt != C_NONE) == !f.malformed) begin
      fail($sformatf("frame %0d built %s, reference check says malformed %0d", f.id,
                     f.corrupt.name(), f.malformed));
    end
  endtask

  function automatic longint rand_qpn(input int unknown_pct);
    if ($urandom_range(99) < unknown_pct) begin
      return ($urandom_range(1) == 1) ? longint'($urandom_range(NQP * 2 - 1, NQP)) :
          longint'($urandom_range(24'hFFFFFF, NQP));
    end
    return $urandom_range(NQP - 1);
  endfunction

  function automatic int rand_payload(input int max_payload);
    int pick = $urandom_range(99);
    if (pick < 20) return 0;
    if (pick < 50) return $urandom_range((max_payload < 40) ? max_payload : 40);
    if (pick < 60) return max_payload;
    return $urandom_range(max_payload);
  endfunction

  // A random frame: corrupt_pct of them malformed one way, bad_pct flagged
  function automatic frame_c rand_frame(input int corrupt_pct, input int bad_pct,
                                        input int unknown_pct, input int max_payload);
    corrupt_e corrupt = C_NONE;
    kind_e    kind = ($urandom_range(2) == 0) ? K_ACK : K_DATA;
    int       pad = ($urandom_range(3) == 0) ? $urandom_range(300) : 0;
    if ($urandom_range(99) < corrupt_pct) begin
      corrupt = corrupt_e'($urandom_range(C_COUNT - 1, 1));
    end
    return build($urandom_range(2), $urandom_range(15, 5), kind, rand_qpn(unknown_pct),
                 (kind == K_ACK) ? 0 : rand_payload(max_payload), pad,
                 ($urandom_range(99) < bad_pct), corrupt);
  endfunction

  task automatic settle();
    int idle_cycles = 0;
    while ((tx_queue.size() != 0) || (rx_queue.size() != 0) || (wait_verdict.size() != 0)
           || (exp_ack.size() != 0) || (exp_pkt.size() != 0) || (exp_beat_frame.size() != 0)) begin
      @(negedge clk);
      idle_cycles++;
      if (idle_cycles > 200000) begin
        $fatal(1, "outputs never drained");
      end
    end
    repeat (20) @(negedge clk);
    strict = (ready_pct == 100) && (pkt_ready_pct == 100) && (beat_ready_pct == 100);
  endtask

  // Latencies are exact only once the outputs have drained with ready held high
  task automatic set_outputs(input int pct);
    ready_pct      = pct;
    pkt_ready_pct  = pct;
    beat_ready_pct = pct;
    strict         = 1'b0;
  endtask

  // TEST
  int seed;

  initial begin
    errors              = 0;
    cyc                 = 0;
    next_id             = 0;
    rx_beat             = 0;
    exp_beat_idx        = 0;
    credit_pct          = 100;
    gap_max             = 0;
    beat_gap_pct        = 0;
    accepted_data_beats = 0;
    full_either         = 0;
    qps_expect          = 1'b0;
    verbose             = $test$plusargs("verbose");
    for (int o = 0; o <= O_NO_CREDIT; o++) count[o] = 0;
    for (int c = 0; c < C_COUNT; c++) by_corrupt[c] = 0;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end
    for (int q = 0; q < NQP; q++) qp_ready[q] = 1'b1;
    set_outputs(100);
    csr          = '0;
    csr.udp_port = UDP_PORT;
    init_done    = 1'b0;
    rx_tvalid    = 1'b0;
    rx_tdata     = '0;
    rx_tkeep     = '0;
    rx_tlast     = 1'b0;
    rx_tuser     = 1'b0;
    rst_n        = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    if (rx_tready) fail("rx_tready before init_done");
    init_done = 1'b1;
    @(negedge clk);

    // Every tag count and IHL, payload sizes to 4 KB, one frame at a time
    for (int tags = 0; tags <= 2; tags++) begin
      for (int ihl = 5; ihl <= 15; ihl++) begin
        queue_frame(build(tags, ihl, K_ACK, rand_qpn(0), 0, 0, 0, C_NONE));
        queue_frame(build(tags, ihl, K_DATA, rand_qpn(0), rand_payload(4096), 0, 0, C_NONE));
      end
    end
    begin
      automatic int sizes[10] = '{0, 1, 57, 58, 127, 128, 129, 4000, 4095, 4096};
      foreach (sizes[i]) begin
        queue_frame(build($urandom_range(2), $urandom_range(15, 5), K_DATA, rand_qpn(0), sizes[i],
                          $urandom_range(200), 0, C_NONE));
      end
    end
    gap_max = 3;
    drive_frames();
    settle();

    // Back-to-back single-beat frames, one a cycle
    gap_max = 0;
    for (int i = 0; i < 600; i++) begin
      automatic kind_e kind = ($urandom_range(1) == 1) ? K_ACK : K_DATA;
      automatic int    tags = $urandom_range(2);
      automatic int    ihl  = $urandom_range(15, 5);
      automatic int    room = 128 - (14 + 4 * tags) - 4 * ihl - 8 - ((kind == K_ACK) ? 24 : 16);
      queue_frame(build(tags, ihl, kind, rand_qpn(0), (kind == K_ACK) ? 0 : $urandom_range(room),
                        0, 0, C_NONE));
    end
    begin
      automatic int accepted_before = count[O_ACCEPT];
      drive_frames();
      settle();
      if (count[O_ACCEPT] - accepted_before != 600) begin
        fail($sformatf("back to back: %0d of 600 accepted", count[O_ACCEPT] - accepted_before));
      end
    end

    // Every malformed class, bad flag, unknown QP, QPs not ready, credit refusals
    for (int c = 1; c < C_COUNT; c++) begin
      repeat (12) begin
        queue_frame(build($urandom_range(2), $urandom_range(15, 5),
                          ($urandom_range(1) == 1) ? K_ACK : K_DATA, rand_qpn(10), rand_payload(600),
                          ($urandom_range(1) == 1) ? $urandom_range(100) : 0, ($urandom_range(9) == 0),
                          corrupt_e'(c)));
      end
    end
    gap_max = 2;
    drive_frames();
    settle();
    for (int q = 0; q < NQP; q++) qp_ready[q] = ($urandom_range(3) != 0);
    credit_pct   = 70;
    beat_gap_pct = 10;
    repeat (1500) queue_frame(rand_frame(20, 5, 10, 4096));
    drive_frames();
    settle();

    // Output backpressure: frames that do not fit are dropped, the MAC never waits
    for (int round = 0; round < 3; round++) begin
      set_outputs((round == 0) ? 50 : (round == 1) ? 15 : 3);
      gap_max      = (round == 2) ? 0 : 4;
      beat_gap_pct = 0;
      repeat (1500) queue_frame(rand_frame(10, 3, 5, (round == 1) ? 4096 : 300));
      drive_frames();
      set_outputs(100);
      settle();
    end

    // Back-to-back single-beat frames into stalled outputs
    set_outputs(0);
    gap_max = 0;
    for (int i = 0; i < 100; i++) begin
      automatic kind_e kind = ($urandom_range(1) == 1) ? K_ACK : K_DATA;
      queue_frame(build(0, 5, kind, rand_qpn(0), (kind == K_ACK) ? 0 : $urandom_range(60), 0, 0,
                        C_NONE));
    end
    drive_frames();
    repeat (50) @(negedge clk);
    set_outputs(100);
    settle();

    // Frame FIFO filled exactly: payload beats held back, 26-beat frames. With
    // two beats taken into the output stage, the fifth frame fills the 128
    // beats exactly and the sixth does not fit.
    set_outputs(100);
    beat_ready_pct = 0;
    gap_max        = 0;
    credit_pct     = 100;
    qp_ready[1]    = 1'b1;
    begin
      automatic int accepted_before = count[O_ACCEPT];
      automatic int full_before = count[O_FIFO_FULL];
      for (int i = 0; i < 8; i++) begin
        queue_frame(build(0, 5, K_DATA, 1, 3200, 0, 0, C_NONE));
        if (frames[$].need != 26) fail("fill frame is not 26 beats");
        drive_frames();
        repeat (20) @(negedge clk);
      end
      if ((count[O_ACCEPT] - accepted_before != 5) || (count[O_FIFO_FULL] - full_before != 3)) begin
        fail($sformatf("FIFO fill: %0d accepted, %0d full, expected 5 and 3",
                       count[O_ACCEPT] - accepted_before, count[O_FIFO_FULL] - full_before));
      end
    end
    beat_ready_pct = 100;
    settle();

    // Header store filled exactly: data frames without payload hold no frame
    // FIFO beats, so with headers held back the header slots run out first.
    set_outputs(100);
    pkt_ready_pct = 0;
    begin
      automatic int accepted_before = count[O_ACCEPT];
      automatic int full_before = count[O_FIFO_FULL];
      for (int i = 0; i < HDR_SLOTS + 12; i++) begin
        queue_frame(build($urandom_range(2), $urandom_range(15, 5), K_DATA, 1, 0,
                          $urandom_range(100), 0, C_NONE));
      end
      drive_frames();
      repeat (20) @(negedge clk);
      if ((count[O_ACCEPT] - accepted_before != HDR_SLOTS)
          || (count[O_FIFO_FULL] - full_before != 12)) begin
        fail($sformatf("header fill: %0d accepted, %0d full, expected %0d and 12",
                       count[O_ACCEPT] - accepted_before, count[O_FIFO_FULL] - full_before,
                       HDR_SLOTS));
      end
    end
    pkt_ready_pct = 100;
    settle();

    // Mixed random
    for (int q = 0; q < NQP; q++) qp_ready[q] = ($urandom_range(7) != 0);
    credit_pct = 85;
    set_outputs(70);
    gap_max      = 3;
    beat_gap_pct = 5;
    repeat (3000) queue_frame(rand_frame(10, 3, 5, 4096));
    drive_frames();
    set_outputs(100);
    settle();

    if (credit_req_cyc.size() != 0)
      fail($sformatf("%0d credit requests for no frame", credit_req_cyc.size()));
    $display(
        "tb_rx_parser: %0d frames: accepted %0d, fifo full %0d (%0d in the band), bad flag %0d,",
        frames.size(), count[O_ACCEPT], count[O_FIFO_FULL], full_either, count[O_BAD_FLAG]);
    $display("tb_rx_parser: malformed %0d, unknown QP %0d, no credit %0d; %0d payload beats",
             count[O_MALFORMED], count[O_UNKNOWN_QP], count[O_NO_CREDIT], accepted_data_beats);
    for (int c = 1; c < C_COUNT; c++) begin
      if (by_corrupt[c] == 0) fail($sformatf("no frame with %s", corrupt_e'(c)));
    end
    if ((count[O_FIFO_FULL] == 0) || (count[O_NO_CREDIT] == 0) || (count[O_BAD_FLAG] == 0)
        || (count[O_UNKNOWN_QP] == 0) || (count[O_MALFORMED] == 0)) begin
      fail("a drop class never occurred");
    end
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $error("FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
