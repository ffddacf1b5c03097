// Unit testbench of the packet generator
module tb_pktgen;

  import nv_pkg::*;

  localparam nv_cfg_t CFG = NV_CFG_DEFAULT;
  localparam int unsigned MAXQ = 16;
  localparam int unsigned NRAND = 6;  // QPs of the random phase
  localparam int unsigned RAND_OPS = 5000;
  localparam longint WATCHDOG = 600000;
  localparam int unsigned PSN_MASK = 32'h00FF_FFFF;
  localparam int unsigned HALF = 32'h0080_0000;
  localparam int unsigned WINDOW = 256;
  localparam int unsigned SQ_SLOTS = 16;
  localparam int unsigned LAT_TARGET = 8;  // GI_UPDATE to resend AR, cycles
  localparam real CLOCK_NS = 3.125;
  localparam real WIRE_OVERHEAD = 24.0;  // preamble, FCS and gap per frame
  localparam real LINE_RATE_GBPS = 200.0;
  localparam real TABLE_RATE_MIN = 0.75;  // table instructions taken a cycle while turns wait
  localparam longint STOP_CYCLES = 8;  // GI_FLUSH taken to the first cycle its QP's frames stop

  typedef logic [7:0] bytes_t[$];

  typedef struct {
    int unsigned start;
    int unsigned npkts;
    int unsigned msn;
    int unsigned len;
    logic [63:0] addr;
  } msg_t;

  typedef struct {
    int unsigned qpn;
    int unsigned psn;
    int unsigned high;
    int unsigned msn;
    logic [63:0] sack;
    bit          may_drop;  // its QP was flushed after the ACK was queued
  } ack_t;

  typedef struct {
    logic [63:0] addr;
    int unsigned beats;
    int unsigned beat;
    longint      ready;
    longint      issued;
  } burst_t;

  // CLOCK, RESET, DUT
  logic                       clk = 1'b0;
  logic                       rst_n;
  nv_csr_cfg_t                csr;
  logic                       init_done;
  logic                       instr_valid;
  logic                       instr_ready;
  nv_gen_instr_t              instr;
  logic                       sq_fill_valid;
  nv_sq_fill_t                sq_fill;
  logic                       tmpl_wr_valid;
  nv_tmpl_wr_t                tmpl_wr;
  logic                       txn_rd_valid;
  qpn_t                       txn_rd_qpn;
  psn_t                       txn_rd_psn;
  qpn_t                       held_qpn;
  logic                       held;
  logic                       ar_valid;
  logic                       ar_ready;
  nv_axi_a_t                  ar;
  logic                       r_valid;
  logic                       r_ready;
  nv_axi_r_t                  r;
  logic                       tx_tvalid;
  logic                       tx_tready;
  logic          [DATA_W-1:0] tx_tdata;
  logic          [KEEP_W-1:0] tx_tkeep;
  logic                       tx_tlast;
  logic                       flush_done_valid;
  qpn_t                       flush_done_qpn;
  logic                       confirm_done_valid;
  nv_confirm_t                confirm_done;
  logic                       dma_err_valid;
  nv_dma_err_t                dma_err;
  logic                       fence_req;
  logic                       fence_done;
  nv_cnt_vec_t                cnt_inc;
  logic                       cnt_not_ready_drop;

  always #1 clk = !clk;

  nv_pkt_gen #(
      .CFG(CFG)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr             (csr),
      .init_done       (init_done),
      .instr_valid     (instr_valid),
      .instr_ready     (instr_ready),
      .instr           (instr),
      .sq_fill_valid   (sq_fill_valid),
      .sq_fill         (sq_fill),
      .tmpl_wr_valid   (tmpl_wr_valid),
      .tmpl_wr         (tmpl_wr),
      .txn_rd_valid    (txn_rd_valid),
      .txn_rd_qpn      (txn_rd_qpn),
      .txn_rd_psn      (txn_rd_psn),
      .held_qpn        (held_qpn),
      .held            (held),
      .ar_valid        (ar_valid),
      .ar_ready        (ar_ready),
      .ar              (ar),
      .r_valid         (r_valid),
      .r_ready         (r_ready),
      .r               (r),
      .tx_tvalid       (tx_tvalid),
      .tx_tready       (tx_tready),
      .tx_tdata        (tx_tdata),
      .tx_tkeep        (tx_tkeep),
      .tx_tlast        (tx_tlast),
      .flush_done_valid(flush_done_valid),
      .flush_done_qpn  (flush_done_qpn),
      .confirm_done_valid(confirm_done_valid),
      .confirm_done    (confirm_done),
      .dma_err_valid   (dma_err_valid),
      .dma_err         (dma_err),
      .fence_req       (fence_req),
      .fence_done      (fence_done),
      .cnt_inc           (cnt_inc),
      .cnt_not_ready_drop(cnt_not_ready_drop)
  );

  // CYCLE COUNT AND WATCHDOG
  longint cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  bit trace = 1'b0;

  initial trace = $test$plusargs("trace");

  // PSN ARITHMETIC
  function automatic int unsigned padd(input int unsigned a, input int unsigned b);
    return (a + b) & PSN_MASK;
  endfunction

  function automatic int unsigned pdist(input int unsigned a, input int unsigned b);
    return (a - b) & PSN_MASK;
  endfunction

  function automatic bit pbefore(input int unsigned a, input int unsigned b);
    return (a != b) && (pdist(a, b) >= HALF);
  endfunction

  // HOST MEMORY
  function automatic logic [7:0] mem_byte(input logic [63:0] addr);
    logic [63:0] mixed;
    mixed = addr * 64'h9E37_79B9_7F4A_7C15;
    return mixed[63:56] ^ mixed[39:32] ^ addr[7:0];
  endfunction

  logic        [63:0] err_lo = '0;
  logic        [63:0] err_hi = '0;

  // The first read of each buffer listed here is answered slow_min to slow_max cycles late.
  logic        [63:0] slow_lo        [$];
  logic        [63:0] slow_hi        [$];
  int                 slow_min = 900;
  int                 slow_max = 1500;

  function automatic void hold_first_read(input logic [63:0] lo, input logic [63:0] hi);
    slow_lo.push_back(lo);
    slow_hi.push_back(hi);
  endfunction

  // REFERENCE MODEL STATE
  bit                 q_used         [MAXQ];
  bit                 q_open         [MAXQ];
  bit                 q_flushing     [MAXQ];
  int unsigned        q_qpn          [MAXQ];
  int unsigned        q_mtu_log      [MAXQ];
  int unsigned        q_peer_qpn     [MAXQ];
  int unsigned        q_peer_ip      [MAXQ];
  int unsigned        q_snd_end      [MAXQ];
  int unsigned        q_msn_next     [MAXQ];
  int unsigned        q_sq_next      [MAXQ];
  int unsigned        q_una          [MAXQ];
  int unsigned        q_limit        [MAXQ];
  int unsigned        q_next_new     [MAXQ];
  bit                 q_probe_out    [MAXQ];
  int unsigned        q_probe_psn    [MAXQ];
  int unsigned        q_skip_lo      [MAXQ];
  int unsigned        q_skip_n       [MAXQ];
  longint             q_open_ticket  [MAXQ];
  int                 q_pending      [MAXQ];
  msg_t               q_msgs         [MAXQ]             [$];
  msg_t               q_unconf       [MAXQ]             [$];  // posted and not yet confirmed
  int unsigned        q_buf_page     [MAXQ];  // next free page of the random phase's buffers
  int                 resend_exp     [longint unsigned];
  int                 qidx_of        [int unsigned];
  ack_t               ack_exp        [   $];

  // Totals predicted by the model and seen on the ports
  longint             model_data = 0;
  longint             model_retx = 0;
  longint             model_ack = 0;
  longint             model_drop = 0;
  longint             seen_data = 0;
  longint             seen_retx = 0;
  longint             seen_ack = 0;
  longint             seen_drop = 0;
  longint             dma_err_count  [MAXQ];
  int                 errors = 0;

  // Frames of a flushed QP dropped before their first beat. Its packets committed to the framer
  // and not seen on the wire are counted at flush_done, less those of a failed read, and its
  // queued ACKs that never leave are counted as they are given up.
  longint             q_committed    [MAXQ];
  longint             q_sent         [MAXQ];
  longint             q_err_pkts     [MAXQ];
  longint             q_flush_ticket [MAXQ];
  longint             q_wire         [MAXQ];  // frames of every kind on the wire
  longint             q_last_end     [MAXQ];  // cycle the last beat of its last frame was taken
  longint             q_done_cycle   [MAXQ];  // cycle of its last flush_done
  longint             model_not_ready = 0;
  longint             seen_not_ready = 0;

  function automatic longint unsigned rkey(input int idx, input int unsigned psn);
    return (longint'(idx) << 32) | longint'(psn);
  endfunction

  function automatic int unsigned mtu_of(input int idx);
    return 32'd1 << q_mtu_log[idx];
  endfunction

  function automatic int unsigned npkts_of(input int idx, input int unsigned len);
    int unsigned mtu;
    mtu = mtu_of(idx);
    return (len == 0) ? 1 : (len + mtu - 1) / mtu;
  endfunction

  function automatic int unsigned new_limit(input int idx, input int unsigned una);
    return (pdist(q_snd_end[idx], una) <= WINDOW) ? q_snd_end[idx] : padd(una, WINDOW);
  endfunction

  // EXPECTED FRAMES
  function automatic void put16(ref bytes_t f, input int unsigned v);
    f.push_back(8'(v >> 8));
    f.push_back(8'(v));
  endfunction

  function automatic void put_headers(ref bytes_t f, input int idx, input int unsigned transport);
    int unsigned ip_total;
    int unsigned sum;
    ip_total = 20 + 8 + transport;
    for (int i = 5; i >= 0; i--) f.push_back(csr.gw_mac[8*i+:8]);
    for (int i = 5; i >= 0; i--) f.push_back(csr.local_mac[8*i+:8]);
    put16(f, 16'h0800);
    f.push_back(8'h45);
    f.push_back(8'h00);
    put16(f, ip_total);
    put16(f, 0);
    put16(f, 16'h4000);
    f.push_back(8'd64);
    f.push_back(8'd17);
    put16(f, 0);
    for (int i = 3; i >= 0; i--) f.push_back(csr.local_ip[8*i+:8]);
    for (int i = 3; i >= 0; i--) f.push_back(8'(q_peer_ip[idx] >> (8 * i)));
    sum = 0;
    for (int i = 14; i < 34; i += 2) sum += {f[i], f[i+1]};
    while (sum > 32'hFFFF) sum = (sum & 32'hFFFF) + (sum >> 16);
    f[24] = 8'(~sum >> 8);
    f[25] = 8'(~sum);
    put16(f, 16'hC000 + q_qpn[idx]);
    put16(f, csr.udp_port);
    put16(f, 8 + transport);
    put16(f, 0);
  endfunction

  function automatic bit find_msg(input int idx, input int unsigned psn, output msg_t m);
    for (int i = 0; i < q_msgs[idx].size(); i++) begin
      if (pdist(psn, q_msgs[idx][i].start) < q_msgs[idx][i].npkts) begin
        m = q_msgs[idx][i];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void data_frame(input int idx, input int unsigned psn, ref bytes_t f);
    msg_t              m;
    int unsigned       offset;
    int unsigned       len;
    int unsigned       mtu;
    bit                first;
    bit                last;
    logic        [7:0] opcode;
    f.delete();
    if (!find_msg(idx, psn, m)) begin
      $error("model has no message for QP %0d PSN %06h", q_qpn[idx], psn);
      errors++;
      return;
    end
    mtu    = mtu_of(idx);
    offset = pdist(psn, m.start) << q_mtu_log[idx];
    len    = (m.len - offset > mtu) ? mtu : m.len - offset;
    first  = (offset == 0);
    last   = (m.len - offset <= mtu);
    opcode = (first && last) ? 8'h04 : first ? 8'h01 : last ? 8'h03 : 8'h02;
    put_headers(f, idx, 16 + len);
    f.push_back(opcode);
    for (int i = 2; i >= 0; i--) f.push_back(8'(q_peer_qpn[idx] >> (8 * i)));
    f.push_back(8'h00);
    for (int i = 2; i >= 0; i--) f.push_back(8'(psn >> (8 * i)));
    put16(f, m.msn);
    put16(f, 0);
    for (int i = 3; i >= 0; i--) f.push_back(8'(offset >> (8 * i)));
    for (int i = 0; i < len; i++) f.push_back(mem_byte(m.addr + 64'(offset) + 64'(i)));
  endfunction

  function automatic void ack_frame(input int idx, input ack_t a, ref bytes_t f);
    f.delete();
    put_headers(f, idx, 24);
    f.push_back(8'h10);
    for (int i = 2; i >= 0; i--) f.push_back(8'(q_peer_qpn[idx] >> (8 * i)));
    f.push_back(8'h00);
    for (int i = 2; i >= 0; i--) f.push_back(8'(a.psn >> (8 * i)));
    put16(f, a.msn);
    for (int i = 0; i < 3; i++) f.push_back(8'h00);
    for (int i = 2; i >= 0; i--) f.push_back(8'(a.high >> (8 * i)));
    for (int i = 7; i >= 0; i--) f.push_back(a.sack[8*i+:8]);
  endfunction

  function automatic void compare(input string what, ref bytes_t got, ref bytes_t want);
    if (got.size() != want.size()) begin
      $error("%s: %0d bytes, expected %0d", what, got.size(), want.size());
      errors++;
      return;
    end
    foreach (want[i]) begin
      if (got[i] !== want[i]) begin
        $error("%s: byte %0d is %02h, expected %02h", what, i, got[i], want[i]);
        errors++;
        return;
      end
    end
  endfunction

  // Frame checker: ACK frames in instruction order, new data in PSN order per QP, resends
  // only where one is outstanding
  function automatic void check_frame(ref bytes_t f);
    bytes_t      want;
    int unsigned qpn;
    int unsigned psn;
    int          idx;
    string       what;
    if (trace)
      $display(
          "%0d FRAME op %02h qpn %0d psn %06h len %0d",
          cycle,
          f[42],
          {f[34], f[35]} - 16'hC000,
          {
            f[47], f[48], f[49]
          },
          f.size()
      );
    if (f.size() < 58) begin
      $error("short frame of %0d bytes", f.size());
      errors++;
      return;
    end
    qpn = {f[34], f[35]} - 16'hC000;
    psn = {f[47], f[48], f[49]};
    if (!qidx_of.exists(qpn)) begin
      $error("frame for unknown QPN %0d", qpn);
      errors++;
      return;
    end
    idx = qidx_of[qpn];
    if (f[42] == 8'h10) begin
      ack_t a;
      if (ack_exp.size() == 0) begin
        $error("unexpected ACK frame for QP %0d", qpn);
        errors++;
        return;
      end
      while ((ack_exp.size() > 1) && ack_exp[0].may_drop && (ack_exp[0].qpn != qpn)) begin
        void'(ack_exp.pop_front());
        model_not_ready++;
      end
      a = ack_exp.pop_front();
      if (a.qpn != qpn) begin
        $error("ACK frame for QP %0d, expected QP %0d", qpn, a.qpn);
        errors++;
        return;
      end
      ack_frame(idx, a, want);
      compare($sformatf("ACK QP %0d", qpn), f, want);
      model_ack++;
      return;
    end
    if (!q_open[idx]) begin
      $error("data frame for QP %0d PSN %06h after its flush", qpn, psn);
      errors++;
      return;
    end
    if ((q_skip_n[idx] != 0) && (q_next_new[idx] == q_skip_lo[idx])) begin
      q_next_new[idx] = padd(q_next_new[idx], q_skip_n[idx]);
      q_skip_n[idx]   = 0;
    end
    if ((psn == q_next_new[idx]) && pbefore(psn, q_limit[idx])) begin
      what = $sformatf("data QP %0d PSN %06h", qpn, psn);
      q_next_new[idx] = padd(psn, 1);
      model_data++;
    end else if (resend_exp.exists(rkey(idx, psn))) begin
      what = $sformatf("resend QP %0d PSN %06h", qpn, psn);
      resend_exp[rkey(idx, psn)]--;
      if (resend_exp[rkey(idx, psn)] == 0) resend_exp.delete(rkey(idx, psn));
      q_pending[idx]--;
      if (q_probe_out[idx] && (q_probe_psn[idx] == psn)) q_probe_out[idx] = 1'b0;
      model_retx++;
    end else begin
      $error("frame QP %0d PSN %06h neither next new PSN %06h nor an outstanding resend", qpn, psn,
             q_next_new[idx]);
      errors++;
      return;
    end
    q_sent[idx]++;
    data_frame(idx, psn, want);
    compare(what, f, want);
  endfunction

  // STIMULUS PORTS
  // One clocked block drives every input, in the order the stimulus queued the items.
  typedef enum int {
    IT_INSTR,
    IT_SQ_FILL,
    IT_TMPL,
    IT_FENCE
  } item_kind_e;

  typedef struct {
    item_kind_e    kind;
    nv_gen_instr_t instr;
    nv_sq_fill_t   sq_fill;
    nv_tmpl_wr_t   tmpl;
  } item_t;

  item_t items[$];
  longint items_queued = 0;
  longint items_done = 0;
  longint accept_cycle[longint];

  always @(posedge clk) begin
    if (!rst_n) begin
      instr_valid   <= 1'b0;
      sq_fill_valid <= 1'b0;
      tmpl_wr_valid <= 1'b0;
      fence_req     <= 1'b0;
    end else begin
      bit busy;
      busy = 1'b0;
      if (instr_valid) begin
        if (instr_ready) begin
          accept_cycle[items_done] = cycle;
          void'(items.pop_front());
          items_done++;
        end else begin
          busy = 1'b1;
        end
      end
      if (sq_fill_valid || tmpl_wr_valid || fence_req) begin
        void'(items.pop_front());
        items_done++;
      end
      instr_valid   <= 1'b0;
      sq_fill_valid <= 1'b0;
      tmpl_wr_valid <= 1'b0;
      fence_req     <= 1'b0;
      if (busy) begin
        instr_valid <= 1'b1;
      end else if (items.size() != 0) begin
        case (items[0].kind)
          IT_INSTR: begin
            instr_valid <= 1'b1;
            instr       <= items[0].instr;
          end
          IT_SQ_FILL: begin
            sq_fill_valid <= 1'b1;
            sq_fill       <= items[0].sq_fill;
          end
          IT_TMPL: begin
            tmpl_wr_valid <= 1'b1;
            tmpl_wr       <= items[0].tmpl;
          end
          default: fence_req <= 1'b1;
        endcase
      end
    end
  end

  function automatic longint queue_item(input item_t it);
    items.push_back(it);
    items_queued++;
    return items_queued - 1;
  endfunction

  task automatic wait_item(input longint ticket);
    while (items_done <= ticket) @(posedge clk);
  endtask

  // Queue an instruction without waiting, so instructions can meet back to back
  function automatic longint post_instr(input nv_gen_instr_t x);
    item_t it;
    it.kind  = IT_INSTR;
    it.instr = x;
    return queue_item(it);
  endfunction

  bit hold_back = 1'b0;

  task automatic send(input nv_gen_instr_t x);
    longint ticket;
    ticket = post_instr(x);
    if (!hold_back || ($urandom_range(0, 3) == 0)) wait_item(ticket);
  endtask

  task automatic idle(input int n);
    repeat (n) @(posedge clk);
  endtask

  function automatic nv_gen_instr_t blank(input nv_gen_op_e op, input int idx);
    nv_gen_instr_t x;
    x     = '0;
    x.op  = op;
    x.qpn = qpn_t'(q_qpn[idx]);
    return x;
  endfunction

  int unsigned next_peer_ip = 0;  // nonzero: the peer IP of the next open

  task automatic open_qp(input int idx, input int unsigned psn0, input int unsigned mtu_log);
    nv_gen_instr_t x;
    q_mtu_log[idx]  = mtu_log;
    q_peer_qpn[idx] = $urandom() & PSN_MASK;
    q_peer_ip[idx]  = (next_peer_ip != 0) ? next_peer_ip : $urandom();
    next_peer_ip    = 0;
    begin
      item_t it;
      it.kind          = IT_TMPL;
      it.tmpl.qpn      = qpn_t'(q_qpn[idx]);
      it.tmpl.peer_qpn = 24'(q_peer_qpn[idx]);
      it.tmpl.peer_ip  = q_peer_ip[idx];
      it.tmpl.mtu_log  = mtu_log_t'(mtu_log);
      void'(queue_item(it));
    end
    x                = blank(GI_OPEN, idx);
    x.psn_a          = psn_t'(psn0);
    x.mtu_log        = mtu_log_t'(mtu_log);
    q_open[idx]      = 1'b1;
    q_snd_end[idx]   = psn0;
    q_una[idx]       = psn0;
    q_limit[idx]     = psn0;
    q_next_new[idx]  = psn0;
    q_msn_next[idx]  = 0;
    q_sq_next[idx]   = 0;
    q_probe_out[idx] = 1'b0;
    q_skip_n[idx]    = 0;
    q_pending[idx]   = 0;
    q_msgs[idx].delete();
    q_unconf[idx].delete();
    q_open_ticket[idx] = post_instr(x);
    if (!hold_back) wait_item(q_open_ticket[idx]);
  endtask

  // Oldest messages leave the SQ once every PSN of theirs and the probe target are behind una
  // and have been sent as new data. A GI_CONFIRM may pass PSNs not yet sent.
  function automatic void retire_msgs(input int idx);
    while (q_msgs[idx].size() != 0) begin
      msg_t m;
      m = q_msgs[idx][0];
      if (pdist(q_una[idx], m.start) <= m.npkts || pbefore(q_una[idx], m.start)) break;
      if (pbefore(q_next_new[idx], padd(m.start, m.npkts))) break;
      if (q_probe_out[idx] && (pdist(q_probe_psn[idx], m.start) < m.npkts)) break;
      void'(q_msgs[idx].pop_front());
    end
  endfunction

  task automatic post(input int idx, input int unsigned len, input logic [63:0] addr);
    nv_gen_instr_t x;
    msg_t          m;
    int unsigned   slot;
    retire_msgs(idx);
    if (q_msgs[idx].size() >= SQ_SLOTS) return;
    slot    = q_sq_next[idx] % SQ_SLOTS;
    m.start = q_snd_end[idx];
    m.npkts = npkts_of(idx, len);
    m.msn   = q_msn_next[idx];
    m.len   = len;
    m.addr  = addr;
    begin
      item_t it;
      it.kind           = IT_SQ_FILL;
      it.sq_fill.qpn    = qpn_t'(q_qpn[idx]);
      it.sq_fill.slot   = slot_t'(slot);
      it.sq_fill.addr   = addr;
      it.sq_fill.length = len;
      void'(queue_item(it));
    end
    q_msgs[idx].push_back(m);
    q_unconf[idx].push_back(m);
    q_snd_end[idx]  = padd(q_snd_end[idx], m.npkts);
    q_msn_next[idx] = (q_msn_next[idx] + 1) & 32'hFFFF;
    q_sq_next[idx]++;
    q_limit[idx] = new_limit(idx, q_una[idx]);
    x            = blank(GI_POST, idx);
    x.psn_a      = psn_t'(m.start);
    x.psn_b      = psn_t'(q_limit[idx]);
    x.msn        = msn_t'(m.msn);
    x.slot       = slot_t'(slot);
    send(x);
  endtask

  // UPDATE with una moved to una_new and a resend mask at base; bits below una_new are dropped
  // silently by the generator, and the model expects the others.
  function automatic nv_gen_instr_t update_instr(input int idx, input int unsigned una_new,
                                                input int unsigned base, input logic [63:0] mask);
    nv_gen_instr_t x;
    q_una[idx]   = una_new;
    q_limit[idx] = new_limit(idx, una_new);
    for (int j = 0; j < 64; j++) begin
      int unsigned psn;
      psn = padd(base, j);
      if (mask[j] && !pbefore(psn, una_new) && (pdist(psn, una_new) < 64)) begin
        if (resend_exp.exists(rkey(idx, psn))) resend_exp[rkey(idx, psn)]++;
        else resend_exp[rkey(idx, psn)] = 1;
        q_pending[idx]++;
      end
    end
    x       = blank(GI_UPDATE, idx);
    x.psn_a = psn_t'(base);
    x.psn_b = psn_t'(q_limit[idx]);
    x.psn_c = psn_t'(una_new);
    x.mask  = mask;
    return x;
  endfunction

  task automatic update(input int idx, input int unsigned una_new, input int unsigned base,
                        input logic [63:0] mask);
    send(update_instr(idx, una_new, base, mask));
  endtask

  // CONFIRMATIONS BY TAG
  // Each GI_CONFIRM goes under a tag of the pipeline's completion buffer and takes over the
  // QP's messages that lie wholly below its una. An answer {tag, count} closes the oldest count
  // GI_CONFIRMs of the tag, each after its mark at T7 and with no read of its messages
  // outstanding that was issued by the mark. A GI_CONFIRM joins its QP's latest tag while that
  // tag is unanswered, as the pipeline merges send-dones.
  localparam int MARK_CYCLES = 7;  // GI_CONFIRM taken to its mark at T7
  localparam int NTAG = CQ_REQ_DEPTH;
  localparam int MERGE_MAX = 16;  // confirmations the pipeline merges into one entry

  typedef struct {
    longint serial;
    int     idx;
    longint ticket;
  } confirm_t;

  typedef struct {
    longint      serial;
    logic [63:0] lo;
    logic [63:0] hi;
  } confirm_range_t;

  typedef struct {
    logic [63:0] lo;
    logic [63:0] hi;
    longint      issued;
    longint      returned;  // -1 while outstanding
  } read_t;

  confirm_t       tag_q             [NTAG][$];  // sent and not yet answered
  int             q_tag             [MAXQ];  // tag of the QP's latest GI_CONFIRM
  confirm_range_t confirm_ranges    [$];
  read_t          reads_out         [  64][$];
  read_t          read_log          [$];  // returned reads, while read_log_on is set
  bit             read_log_on = 1'b0;
  read_t          reads_found       [$];
  longint         confirms_sent = 0;
  longint         confirms_answered = 0;
  longint         answers = 0;
  longint         answers_joined = 0;  // answers of more than one confirmation
  longint         answers_early = 0;  // answers ahead of an older unanswered GI_CONFIRM
  longint         marks_on_answer = 0;  // marks in the cycle their tag was picked for an answer
  longint         answer_cycle      [longint];  // by serial
  int             answer_count      [longint];
  longint         confirm_mark      [longint];

  function automatic bit overlaps(input read_t rd, input logic [63:0] lo, input logic [63:0] hi);
    return (rd.lo < hi) && (lo < rd.hi);
  endfunction

  function automatic void answer(input int tag, input int count);
    if (count == 0) begin
      $error("answer of tag %0d with no confirmation", tag);
      errors++;
    end
    answers++;
    if (count > 1) answers_joined++;
    if (tag_q[tag].size() != 0) begin
      for (int t = 0; t < NTAG; t++) begin
        if ((tag_q[t].size() != 0) && (tag_q[t][0].serial < tag_q[tag][0].serial)) begin
          answers_early++;
          break;
        end
      end
    end
    for (int n = 0; n < count; n++) begin
      confirm_t c;
      longint   mark;
      if (tag_q[tag].size() == 0) begin
        $error("tag %0d answered for %0d confirmations, %0d of them never sent", tag, count,
               count - n);
        errors++;
        return;
      end
      c = tag_q[tag].pop_front();
      mark = (items_done > c.ticket) ? accept_cycle[c.ticket] + MARK_CYCLES : cycle;
      if (mark >= cycle) begin
        $error("GI_CONFIRM %0d of QP %0d answered at cycle %0d, before its mark", c.serial,
               q_qpn[c.idx], cycle);
        errors++;
      end
      for (int i = confirm_ranges.size() - 1; i >= 0; i--) begin
        if (confirm_ranges[i].serial == c.serial) begin
          for (int id = 0; id < 64; id++) begin
            for (int k = 0; k < reads_out[id].size(); k++) begin
              if ((reads_out[id][k].issued <= mark) &&
                  overlaps(reads_out[id][k], confirm_ranges[i].lo, confirm_ranges[i].hi)) begin
                $error("GI_CONFIRM %0d of QP %0d answered at cycle %0d with the read at %h on ID %0h, issued at %0d before its mark, outstanding",
                       c.serial, q_qpn[c.idx], cycle, reads_out[id][k].lo, id,
                       reads_out[id][k].issued);
                errors++;
              end
            end
          end
          confirm_ranges.delete(i);
        end
      end
      confirm_mark[c.serial] = mark;
      answer_cycle[c.serial] = cycle;
      answer_count[c.serial] = count;
      confirms_answered++;
    end
  endfunction

  // An answer is checked against the reads before a last beat of the same cycle is counted.
  always @(posedge clk) begin
    if (rst_n) begin
      if (ar_valid && ar_ready) begin
        read_t rd;
        rd.lo       = ar.addr;
        rd.hi       = ar.addr + 64'(ar.len + 1) * 128;
        rd.issued   = cycle;
        rd.returned = -1;
        reads_out[int'(ar.id)].push_back(rd);
      end
      if (confirm_done_valid) answer(int'(confirm_done.tag), int'(confirm_done.count));
      if ((dut.u_done.mark_hit & dut.u_done.grant) != '0) marks_on_answer++;
      if (r_valid && r_ready && r.last && (reads_out[int'(r.id)].size() != 0)) begin
        read_t rd;
        rd = reads_out[int'(r.id)].pop_front();
        rd.returned = cycle;
        if (read_log_on) read_log.push_back(rd);
      end
    end
  end

  // Reads overlapping [lo, hi), returned or not, in issue order, into reads_found
  function automatic int find_reads(input logic [63:0] lo, input logic [63:0] hi);
    reads_found.delete();
    foreach (read_log[i]) begin
      if (overlaps(read_log[i], lo, hi)) reads_found.push_back(read_log[i]);
    end
    for (int id = 0; id < 64; id++) begin
      for (int k = 0; k < reads_out[id].size(); k++) begin
        if (overlaps(reads_out[id][k], lo, hi)) reads_found.push_back(reads_out[id][k]);
      end
    end
    for (int i = 1; i < reads_found.size(); i++) begin
      for (int j = i; (j > 0) && (reads_found[j].issued < reads_found[j-1].issued); j--) begin
        read_t swap;
        swap              = reads_found[j];
        reads_found[j]    = reads_found[j-1];
        reads_found[j-1]  = swap;
      end
    end
    return reads_found.size();
  endfunction

  // The QP's latest tag while it is unanswered and not full, if merge is set, else a free tag
  // at random, or -1 when none is free
  function automatic int pick_tag(input int idx, input bit merge);
    int free[$];
    int tag;
    tag = q_tag[idx];
    if (merge && (tag >= 0) && (tag_q[tag].size() != 0) && (tag_q[tag].size() < MERGE_MAX) &&
        (tag_q[tag][$].idx == idx)) begin
      return tag;
    end
    for (int t = 0; t < NTAG; t++) begin
      if (tag_q[t].size() == 0) free.push_back(t);
    end
    if (free.size() == 0) return -1;
    return free[$urandom_range(0, free.size() - 1)];
  endfunction

  // GI_CONFIRM: a GI_UPDATE that also confirms the messages below una_new
  task automatic confirm(input int idx, input int unsigned una_new, input int unsigned base,
                         input logic [63:0] mask, input int tag, output longint serial);
    nv_gen_instr_t x;
    confirm_t      c;
    x = update_instr(idx, una_new, base, mask);
    if (tag < 0) begin
      $error("no free tag for a GI_CONFIRM of QP %0d", q_qpn[idx]);
      errors++;
      serial = -1;
      send(x);
      return;
    end
    x.op     = GI_CONFIRM;
    x.tag    = cq_tag_t'(tag);
    serial   = confirms_sent;
    c.serial = serial;
    c.idx    = idx;
    confirms_sent++;
    for (int i = q_unconf[idx].size() - 1; i >= 0; i--) begin
      msg_t m;
      m = q_unconf[idx][i];
      if (!pbefore(una_new, padd(m.start, m.npkts))) begin
        if (m.len != 0) begin
          confirm_range_t range;
          range.serial = serial;
          range.lo     = m.addr;
          range.hi     = m.addr + 64'(m.len);
          confirm_ranges.push_back(range);
        end
        q_unconf[idx].delete(i);
      end
    end
    c.ticket = post_instr(x);
    tag_q[tag].push_back(c);
    q_tag[idx] = tag;
    if (!hold_back || ($urandom_range(0, 3) == 0)) wait_item(c.ticket);
  endtask

  task automatic wait_answer(input longint serial, input int limit_cycles);
    longint start;
    start = cycle;
    while (!answer_cycle.exists(serial) && (cycle - start < limit_cycles)) @(posedge clk);
    if (!answer_cycle.exists(serial)) begin
      $error("GI_CONFIRM %0d not answered within %0d cycles", serial, limit_cycles);
      errors++;
    end
  endtask

  // Nearest outstanding resend at or above una
  function automatic int unsigned pending_floor(input int idx);
    int unsigned best;
    best = HALF;
    foreach (resend_exp[key]) begin
      if (int'(key >> 32) == idx) begin
        int unsigned psn;
        psn = int'(key & 64'hFFFF_FFFF);
        if (pdist(psn, q_una[idx]) < best) best = pdist(psn, q_una[idx]);
      end
    end
    return best;
  endfunction

  task automatic random_update(input int idx);
    int unsigned room;
    int unsigned advance;
    int unsigned una_new;
    int unsigned base;
    int unsigned sent;
    logic [63:0] mask;
    room = pdist(q_next_new[idx], q_una[idx]);
    if (pending_floor(idx) < room) room = pending_floor(idx);
    case ($urandom_range(
        0, 3
    ))
      0: advance = 0;
      1: advance = room;
      default: advance = $urandom_range(0, room);
    endcase
    una_new = padd(q_una[idx], advance);
    base    = una_new;
    if ((advance != 0) && (advance < 64) && ($urandom_range(0, 2) == 0)) base = q_una[idx];
    sent = pdist(q_next_new[idx], base);
    if (sent > 64) sent = 64;
    mask = '0;
    if ((sent != 0) && ($urandom_range(0, 2) == 0)) begin
      repeat ($urandom_range(
          1, 3
      )) begin
        int unsigned j;
        int unsigned psn;
        j   = $urandom_range(0, sent - 1);
        psn = padd(base, j);
        if (pbefore(psn, una_new) || !resend_exp.exists(rkey(idx, psn))) mask[j] = 1'b1;
      end
    end
    // A GI_CONFIRM also ends a pending probe below una, so it goes only without one.
    if (!q_probe_out[idx] && ($urandom_range(0, 2) == 0)) begin
      int tag;
      tag = pick_tag(idx, $urandom_range(0, 1));
      if (tag >= 0) begin
        longint serial;
        confirm(idx, una_new, base, mask, tag, serial);
        return;
      end
    end
    update(idx, una_new, base, mask);
  endtask

  task automatic probe(input int idx);
    nv_gen_instr_t x;
    int unsigned   psn;
    if (q_probe_out[idx] || (q_una[idx] == q_msgs_first_start(idx))) return;
    psn = pdist(q_una[idx], 1);
    q_probe_out[idx] = 1'b1;
    q_probe_psn[idx] = psn;
    if (resend_exp.exists(rkey(idx, psn))) resend_exp[rkey(idx, psn)]++;
    else resend_exp[rkey(idx, psn)] = 1;
    q_pending[idx]++;
    x       = blank(GI_PROBE, idx);
    x.psn_a = psn_t'(psn);
    send(x);
  endtask

  // First PSN still covered by a live message, or una when none is
  function automatic int unsigned q_msgs_first_start(input int idx);
    return (q_msgs[idx].size() != 0) ? q_msgs[idx][0].start : q_una[idx];
  endfunction

  task automatic ack(input int idx);
    nv_gen_instr_t x;
    ack_t          a;
    a.qpn  = q_qpn[idx];
    a.psn  = $urandom() & PSN_MASK;
    a.high = $urandom() & PSN_MASK;
    a.msn  = $urandom() & 32'hFFFF;
    a.sack = {$urandom(), $urandom()};
    a.may_drop = 1'b0;
    ack_exp.push_back(a);
    x       = blank(GI_ACK, idx);
    x.psn_a = psn_t'(a.psn);
    x.psn_b = psn_t'(a.high);
    x.msn   = msn_t'(a.msn);
    x.mask  = a.sack;
    send(x);
  endtask

  task automatic flush(input int idx);
    q_flushing[idx] = 1'b1;
    foreach (ack_exp[i]) begin
      if (ack_exp[i].qpn == q_qpn[idx]) ack_exp[i].may_drop = 1'b1;
    end
    q_flush_ticket[idx] = post_instr(blank(GI_FLUSH, idx));
    if (!hold_back || ($urandom_range(0, 3) == 0)) wait_item(q_flush_ticket[idx]);
  endtask

  task automatic random_post(input int idx);
    int unsigned len;
    logic [63:0] addr;
    int unsigned mtu;
    mtu = mtu_of(idx);
    // Buffers of a QP never share a page, so that a read belongs to one message.
    addr = (64'(idx + 1) << 36) + 64'({q_buf_page[idx], 12'h000}) + 64'($urandom_range(0, 4095));
    case ($urandom_range(
        0, 9
    ))
      0: len = 0;
      1, 2: len = $urandom_range(1, 300);
      3, 4: len = $urandom_range(301, 9000);
      5: len = 65536;
      6, 7: begin
        len  = $urandom_range(mtu, 3 * mtu);
        addr = {addr[63:12], 12'h000} + 64'(4096 - $urandom_range(1, mtu));
      end
      default: len = $urandom_range(1, 20000);
    endcase
    if (pdist(q_snd_end[idx], q_una[idx]) > 3000) return;
    q_buf_page[idx] = 32'((addr + 64'(len) - (64'(idx + 1) << 36)) >> 12) + 1;
    if ((len != 0) && ($urandom_range(0, 7) == 0)) hold_first_read(addr, addr + 64'(len));
    post(idx, len, addr);
  endtask

  // Acknowledge everything sent until every granted PSN and outstanding resend is out.
  task automatic drain(input int first, input int last, input longint limit_cycles);
    longint start;
    bit     busy;
    start = cycle;
    do begin
      busy = 1'b0;
      for (int idx = first; idx <= last; idx++) begin
        if (q_flushing[idx]) busy = 1'b1;
        if (!q_open[idx] || q_flushing[idx]) continue;
        if ((q_next_new[idx] != q_snd_end[idx]) || (q_pending[idx] != 0)) begin
          int unsigned room;
          busy = 1'b1;
          room = pdist(q_next_new[idx], q_una[idx]);
          if (pending_floor(idx) < room) room = pending_floor(idx);
          if (room != 0) update(idx, padd(q_una[idx], room), padd(q_una[idx], room), '0);
        end
      end
      idle(20);
      if (cycle - start > limit_cycles) begin
        $error("drain did not finish in %0d cycles", limit_cycles);
        for (int idx = first; idx <= last; idx++) begin
          if (q_open[idx]) begin
            $display("  QP %0d next %06h end %06h limit %06h una %06h pending %0d flushing %0d",
                     q_qpn[idx], q_next_new[idx], q_snd_end[idx], q_limit[idx], q_una[idx],
                     q_pending[idx], q_flushing[idx]);
          end
        end
        errors++;
        return;
      end
    end while (busy);
  endtask

  // AXI READ SLAVE
  burst_t bursts              [64][$];
  int     lat_min = 8;
  int     lat_max = 150;
  int     ar_pct = 80;
  int     r_pct = 85;
  int     tready_pct = 80;
  bit     tx_pause = 1'b0;
  int     cur_id;
  int     outstanding_ars = 0;
  longint last_retx_ar = -1;

  always @(posedge clk) begin
    if (trace && dut.u_table.commit_valid) begin
      $display(
          "%0d COMMIT retx %0d slot %0d qpn %0d psn %06h npkts %0d lines %0d lines1 %0d split %0d addr %h bytes %0d",
          cycle, dut.commit.retx, dut.commit.id, dut.commit.qpn, dut.commit.psn,
          dut.commit.npkts, dut.commit.lines, dut.commit.lines1, dut.commit.split,
          dut.u_table.loc_addr, dut.u_table.loc_bytes);
    end
    if (trace && r_valid) $display("%0d R id %0h last %0d", cycle, r.id, r.last);
    if (trace && instr_valid && instr_ready)
      $display(
          "%0d INSTR %s qpn %0d a %06h b %06h c %06h mask %h",
          cycle,
          instr.op.name(),
          instr.qpn,
          instr.psn_a,
          instr.psn_b,
          instr.psn_c,
          instr.mask
      );
    if (trace && tx_tvalid && tx_tready && tx_tlast) $display("%0d TX end", cycle);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid  <= 1'b0;
      ar_ready <= 1'b0;
      foreach (bursts[i]) bursts[i].delete();
      outstanding_ars = 0;
    end else begin
      if (ar_valid && ar_ready) begin
        burst_t b;
        int     id;
        id = int'(ar.id);
        if (ar.addr[6:0] != 0) begin
          $error("AR address %h not 128-byte aligned", ar.addr);
          errors++;
        end
        if (ar.len > 31) begin
          $error("AR length %0d over 32 beats", ar.len + 1);
          errors++;
        end
        if (int'(ar.addr[11:0]) + (int'(ar.len) + 1) * 128 > 4096) begin
          $error("AR at %h of %0d beats crosses a 4 KB page", ar.addr, ar.len + 1);
          errors++;
        end
        if (!((id < int'(CFG.max_reads)) || ((id >= 32) && (id < 32 + int'(CFG.retx_slots))))) begin
          $error("AR ID %0h outside the generator's range", id);
          errors++;
        end
        if (bursts[id].size() >= 2) begin
          $error("ID %0h has a third read outstanding", id);
          errors++;
        end
        if (id >= 32) last_retx_ar = cycle;
        if (trace) $display("%0d AR id %0h addr %h beats %0d", cycle, id, ar.addr, ar.len + 1);
        b.addr   = ar.addr;
        b.beats  = int'(ar.len) + 1;
        b.beat   = 0;
        b.issued = cycle;
        b.ready  = cycle + $urandom_range(lat_min, lat_max);
        for (int i = 0; i < slow_lo.size(); i++) begin
          if ((64'(ar.addr) < slow_hi[i]) && (slow_lo[i] < 64'(ar.addr) + 64'(ar.len + 1) * 128)) begin
            b.ready = cycle + $urandom_range(slow_min, slow_max);
            slow_lo.delete(i);
            slow_hi.delete(i);
            break;
          end
        end
        if (bursts[id].size() != 0 && b.ready < bursts[id][$].ready) b.ready = bursts[id][$].ready;
        bursts[id].push_back(b);
        outstanding_ars++;
      end
      if (r_valid) begin
        bursts[cur_id][0].beat++;
        if (bursts[cur_id][0].beat == bursts[cur_id][0].beats) begin
          void'(bursts[cur_id].pop_front());
          outstanding_ars--;
        end
      end
      begin
        int cand[$];
        cand.delete();
        for (int id = 0; id < 64; id++) begin
          if ((bursts[id].size() != 0) && (bursts[id][0].ready <= cycle)) cand.push_back(id);
        end
        if ((cand.size() != 0) && ($urandom_range(0, 99) < r_pct)) begin
          int          id;
          logic [63:0] addr;
          id   = cand[$urandom_range(0, cand.size()-1)];
          addr = bursts[id][0].addr + 64'(128 * bursts[id][0].beat);
          for (int i = 0; i < 128; i++) r.data[8*i+:8] <= mem_byte(addr + 64'(i));
          r.id    <= axi_id_t'(id);
          r.resp  <= ((addr >= err_lo) && (addr < err_hi)) ? 2'b10 : 2'b00;
          r.last  <= (bursts[id][0].beat + 1 == bursts[id][0].beats);
          r_valid <= 1'b1;
          cur_id = id;
        end else begin
          r_valid <= 1'b0;
        end
      end
      ar_ready <= ($urandom_range(0, 99) < ar_pct);
    end
  end

  always @(posedge clk) begin
    if (rst_n && r_valid && !r_ready) begin
      $error("r_ready low out of reset");
      errors++;
    end
  end

  // TRANSMIT SINK
  bytes_t frame_buf;
  longint tx_bytes = 0;
  longint tx_frames = 0;

  // First cycle the beat at the stream head was offered
  longint offer_cycle = 0;
  bit     offer_open = 1'b0;

  int     stream_idx = -1;  // QP of the frame whose first beat was taken, while it lasts

  // First beat of a frame taken: no frame of a flushed QP is offered from STOP_CYCLES after its
  // GI_FLUSH was taken.
  function automatic void first_beat();
    int unsigned qpn;
    qpn = {tx_tdata[8*34+:8], tx_tdata[8*35+:8]} - 16'hC000;
    stream_idx = -1;
    if (qidx_of.exists(qpn)) begin
      int     idx;
      longint ticket;
      idx        = qidx_of[qpn];
      stream_idx = idx;
      ticket = q_flush_ticket[idx];
      q_wire[idx]++;
      if (q_flushing[idx] && (items_done > ticket) &&
          (offer_cycle >= accept_cycle[ticket] + STOP_CYCLES)) begin
        $error("frame of QP %0d offered %0d cycles after its GI_FLUSH was taken", qpn,
               offer_cycle - accept_cycle[ticket]);
        errors++;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      tx_tready <= 1'b0;
      frame_buf.delete();
      offer_open = 1'b0;
    end else begin
      if (tx_tvalid && !offer_open) offer_cycle = cycle;
      offer_open = tx_tvalid && !tx_tready;
      if (tx_tvalid && tx_tready) begin
        if (frame_buf.size() == 0) first_beat();
        for (int b = 0; b < 128; b++) begin
          if (tx_tkeep[b]) frame_buf.push_back(tx_tdata[8*b+:8]);
        end
        if (tx_tlast) begin
          if (stream_idx >= 0) q_last_end[stream_idx] = cycle;
          stream_idx = -1;
          tx_bytes += frame_buf.size();
          tx_frames += 1;
          check_frame(frame_buf);
          frame_buf.delete();
        end
      end
      tx_tready <= !tx_pause && ($urandom_range(0, 99) < tready_pct);
    end
  end

  // HELD THROUGH A PAUSE
  // While held_probe is set, held_qpn names probe_idx every cycle. The model window opens two
  // cycles after the last read beat of the round returns (staging write, then the chunk's done
  // flag) and closes after the cycle in which the last beat of the target frame is taken. held,
  // one cycle late, must be set in the window of a new-data frame and clear in that of a resend,
  // and clear for HELD_QUIET cycles after either. Positions of the target's last beat under the
  // pause are counted from the framer's signals.
  localparam int HELD_QUIET = 20;

  typedef enum int {
    POS_STAGED,
    POS_FRAMER,
    POS_BUFFER,
    POS_STREAM,
    POS_COUNT
  } held_pos_e;

  bit          held_probe = 1'b0;
  int          probe_idx;
  bit          probe_armed = 1'b0;
  bit          probe_retx;
  int unsigned probe_psn;
  int          probe_reads;  // read bursts of the round
  int          probe_returned;
  longint      probe_open = -1;  // first cycle of the window, -1 before the last read returns
  longint      probe_closed = -1;  // cycle in which the target's last beat was taken
  int          probe_stage;  // place of the target's last beat: staged, framer, buffer
  bit          probe_want_prev = 1'b0;
  bit          probe_quiet_prev = 1'b0;
  bit          probe_mid = 1'b0;  // a frame's first beat was taken and its last was not
  bit          probe_mid_target;
  longint      probe_checked = 0;
  longint      probe_quiet_checked = 0;
  longint      probe_misses = 0;
  longint      probe_pos[2][POS_COUNT];

  function automatic bit probe_match(input int unsigned qpn, input int unsigned psn);
    return (qpn == q_qpn[probe_idx]) && (psn == probe_psn);
  endfunction

  always @(posedge clk) begin
    if (rst_n && held_probe) begin
      bit          window;
      bit          want;
      bit          quiet;
      bit          head_target;
      bit          paused;
      int unsigned kind;
      held_qpn <= qpn_t'(q_qpn[probe_idx]);

      // Answer to the query of the previous cycle
      if (probe_want_prev) begin
        probe_checked++;
        if (!held) begin
          probe_misses++;
          if (probe_misses <= 5) begin
            $error("held clear for QP %0d with its last frame, PSN %06h, not yet taken",
                   q_qpn[probe_idx], probe_psn);
          end
          errors++;
        end
      end
      if (probe_quiet_prev) begin
        probe_quiet_checked++;
        if (held) begin
          $error("held set for QP %0d with no new data left to send", q_qpn[probe_idx]);
          errors++;
        end
      end

      // Model state of this cycle
      if (probe_armed && (probe_open < 0) && r_valid && r.last) begin
        probe_returned++;
        if (probe_returned == probe_reads) probe_open = cycle + 2;
      end
      window = probe_armed && (probe_open >= 0) && (cycle >= probe_open) && (probe_closed < 0);
      want = window && !probe_retx;
      quiet = (window && probe_retx) ||
          ((probe_closed >= 0) && (cycle > probe_closed) && (cycle <= probe_closed + HELD_QUIET));

      head_target = 1'b0;
      if (tx_tvalid) begin
        head_target = probe_mid ? probe_mid_target :
            probe_match({tx_tdata[8*34+:8], tx_tdata[8*35+:8]} - 16'hC000,
                        {tx_tdata[8*47+:8], tx_tdata[8*48+:8], tx_tdata[8*49+:8]});
      end

      // Place of the target's last beat in a paused cycle
      paused = window && tx_pause && !tx_tready;
      kind   = int'(probe_retx);
      if (paused) begin
        if (tx_tvalid && tx_tlast && head_target) probe_pos[kind][POS_STREAM]++;
        else if (probe_stage == POS_BUFFER) probe_pos[kind][POS_BUFFER]++;
        else if (probe_stage == POS_FRAMER) probe_pos[kind][POS_FRAMER]++;
        else probe_pos[kind][POS_STAGED]++;
      end
      if (probe_armed && dut.u_frame.en && dut.u_frame.f0_last &&
          (dut.u_frame.em.kind == (probe_retx ? nv_pkt_gen_pkg::PK_RETX : nv_pkt_gen_pkg::PK_DATA)) &&
          probe_match(int'(dut.u_frame.em.qpn), int'(dut.u_frame.em.psn))) begin
        probe_stage = POS_FRAMER;
      end
      if (probe_armed && dut.u_frame.out_push && dut.u_frame.f3.last &&
          (dut.u_frame.f3_hdr.kind != nv_pkt_gen_pkg::PK_ACK) &&
          probe_match(int'(dut.u_frame.f3_hdr.qpn), int'(dut.u_frame.f3_hdr.psn))) begin
        probe_stage = POS_BUFFER;
      end

      // Beats taken
      if (tx_tvalid && tx_tready) begin
        if (tx_tlast) begin
          if (probe_armed && head_target && (probe_open >= 0) && (probe_closed < 0)) begin
            probe_closed = cycle;
          end
          probe_mid = 1'b0;
        end else if (!probe_mid) begin
          probe_mid        = 1'b1;
          probe_mid_target = head_target;
        end
      end
      probe_want_prev  = want;
      probe_quiet_prev = quiet;
    end else begin
      probe_want_prev  = 1'b0;
      probe_quiet_prev = 1'b0;
      probe_mid        = 1'b0;
    end
  end

  // ACTIVITY OF THE RANDOM PHASE, for the log
  longint st_split = 0;
  longint st_zero = 0;
  longint st_chunk_pkts = 0;
  longint st_chunks = 0;
  longint st_fast = 0;
  longint st_flush = 0;
  longint st_same_qp = 0;
  longint st_ack_full = 0;
  qpn_t   last_instr_qpn;
  bit     last_instr_valid = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.commit_valid) begin
        st_chunks++;
        st_chunk_pkts += dut.commit.npkts;
        if (dut.commit.split) st_split++;
        if (dut.commit.lines == 0) st_zero++;
      end
      if (dut.retx_reserve_fast) st_fast++;
      if (dut.commit_valid && qidx_of.exists(int'(dut.commit.qpn))) begin
        q_committed[qidx_of[int'(dut.commit.qpn)]] += dut.commit.npkts;
      end
      if (flush_done_valid) st_flush++;
      if (instr_valid && !instr_ready) st_ack_full++;
      if (instr_valid && instr_ready) begin
        if (last_instr_valid && (instr.qpn == last_instr_qpn)) st_same_qp++;
        last_instr_qpn = instr.qpn;
      end
      last_instr_valid = instr_valid && instr_ready;
    end
  end

  // COUNTERS, FLUSH AND ERROR REPORTS
  always @(posedge clk) begin
    if (rst_n) begin
      seen_data += cnt_inc[CNT_TX_DATA_PKTS];
      seen_retx += cnt_inc[CNT_TX_RETX_PKTS];
      seen_ack += cnt_inc[CNT_TX_ACK_PKTS];
      seen_drop += cnt_inc[CNT_TX_RETX_DROPPED];
      seen_not_ready += cnt_not_ready_drop;
      if (cnt_inc[CNT_HI_AXI_ERROR] != dma_err_valid) begin
        $error("AXI error count differs from the DMA error report");
        errors++;
      end
      if ((cnt_inc & ~(nv_cnt_vec_t'(1) << CNT_TX_DATA_PKTS) & ~(nv_cnt_vec_t'(1) << CNT_TX_RETX_PKTS) &
           ~(nv_cnt_vec_t'(1) << CNT_TX_ACK_PKTS) & ~(nv_cnt_vec_t'(1) << CNT_TX_RETX_DROPPED) &
           ~(nv_cnt_vec_t'(1) << CNT_HI_AXI_ERROR)) != '0) begin
        $error("counter outside the generator's set");
        errors++;
      end
      if (flush_done_valid) begin
        int idx;
        idx = qidx_of.exists(int'(flush_done_qpn)) ? qidx_of[int'(flush_done_qpn)] : -1;
        if ((idx < 0) || !q_flushing[idx]) begin
          $error("flush_done for QP %0d without a flush", flush_done_qpn);
          errors++;
        end else begin
          foreach (resend_exp[key]) begin
            if (int'(key >> 32) == idx) resend_exp.delete(key);
          end
          q_pending[idx]    = 0;
          q_probe_out[idx]  = 1'b0;
          q_flushing[idx]   = 1'b0;
          q_done_cycle[idx] = cycle;
          q_open[idx]      = 1'b0;
          model_not_ready += q_committed[idx] - q_sent[idx] - q_err_pkts[idx];
          q_committed[idx] = 0;
          q_sent[idx]      = 0;
          q_err_pkts[idx]  = 0;
          for (int i = ack_exp.size() - 1; i >= 0; i--) begin
            if (ack_exp[i].qpn == q_qpn[idx]) begin
              ack_exp.delete(i);
              model_not_ready++;
            end
          end
        end
      end
      if (dma_err_valid) begin
        if (qidx_of.exists(int'(dma_err.qpn))) dma_err_count[qidx_of[int'(dma_err.qpn)]]++;
        else begin
          $error("dma_err for unknown QP %0d", dma_err.qpn);
          errors++;
        end
      end
    end
  end

  // tx_next READ PORT: the answer lies between what has left and the grant
  // Held data is asked for the same QP. Chunks still being read are not held, so the answer is
  // checked only after reads have been idle for READ_QUIET cycles, and the check is dropped if a
  // read starts before it ends. A QP answered without held chunks must then have every new PSN
  // below the answer on the wire within the framer's depth, counted in cycles with TX ready.
  localparam int HELD_SLACK = 8;
  localparam int READ_QUIET = 8;

  bit          txn_pending = 1'b0;
  bit          txn_asked = 1'b0;
  int          txn_idx;
  int unsigned txn_low;
  int unsigned txn_high;
  bit          held_watch = 1'b0;
  int          held_idx;
  int unsigned held_psn;
  int          held_ready;
  int          held_checked = 0;
  int          held_seen = 0;
  int          held_skipped = 0;
  longint      read_busy_cycle = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      txn_rd_valid <= 1'b0;
      txn_pending = 1'b0;
      txn_asked   = 1'b0;
    end else begin
      if (ar_valid || (outstanding_ars != 0)) read_busy_cycle = cycle;

      // The request is sampled at the first edge and answered in the cycle after it.
      if (txn_pending) begin
        if (q_open[txn_idx] && !q_flushing[txn_idx] && (pbefore(
                int'(txn_rd_psn), txn_low
            ) || pbefore(
                txn_high, int'(txn_rd_psn)
            ))) begin
          $error("tx_next of QP %0d is %06h, outside [%06h, %06h]", q_qpn[txn_idx], txn_rd_psn,
                 txn_low, txn_high);
          errors++;
        end
        if (held) held_seen++;
        else if (cycle - read_busy_cycle <= READ_QUIET) held_skipped++;
        else if (!held_watch && q_open[txn_idx] && !q_flushing[txn_idx]) begin
          held_watch = 1'b1;
          held_idx   = txn_idx;
          held_psn   = int'(txn_rd_psn);
          held_ready = 0;
        end
      end
      if (held_watch) begin
        if (tx_tready) held_ready++;
        if (!q_open[held_idx] || q_flushing[held_idx] || (q_skip_n[held_idx] != 0) ||
            (read_busy_cycle == cycle)) begin
          held_watch = 1'b0;
        end else if (held_ready >= HELD_SLACK) begin
          if (pbefore(q_next_new[held_idx], held_psn)) begin
            $error("QP %0d answered without held chunks at tx_next %06h, but %06h has not left",
                   q_qpn[held_idx], held_psn, q_next_new[held_idx]);
            errors++;
          end
          held_checked++;
          held_watch = 1'b0;
        end
      end
      txn_pending = txn_asked;
      txn_asked   = 1'b0;
      txn_rd_valid <= 1'b0;
      if (!txn_pending && !held_probe && ($urandom_range(0, 19) == 0)) begin
        int idx;
        idx = $urandom_range(0, MAXQ - 1);
        if (q_used[idx] && q_open[idx] && !q_flushing[idx] && (items_done > q_open_ticket[idx]) &&
            (cycle - accept_cycle[q_open_ticket[idx]] > 12)) begin
          txn_rd_valid <= 1'b1;
          txn_rd_qpn   <= qpn_t'(q_qpn[idx]);
          held_qpn     <= qpn_t'(q_qpn[idx]);
          txn_idx   = idx;
          txn_low   = q_next_new[idx];
          txn_high  = q_limit[idx];
          txn_asked = 1'b1;
        end
      end
    end
  end

  // FENCE CHECK: low from the cycle after the pulse while a read issued before it is out
  bit     fence_armed = 1'b0;
  longint fence_cycle;

  always @(posedge clk) begin
    if (rst_n && fence_armed && (cycle > fence_cycle) && fence_done) begin
      for (int id = 0; id < 64; id++) begin
        for (int i = 0; i < bursts[id].size(); i++) begin
          if (bursts[id][i].issued < fence_cycle) begin
            $error("fence_done high while read %0h issued at %0d is out", id, bursts[id][i].issued);
            errors++;
          end
        end
      end
    end
  end

  // PHASES
  int qpn_list[MAXQ] = '{5, 17, 300, 1023, 2048, 4095, 40, 41, 42, 43, 44, 45, 46, 47, 48, 49};

  task automatic reset_dut();
    rst_n <= 1'b0;
    idle(5);
    rst_n <= 1'b1;
    @(posedge clk);
    while (!init_done) @(posedge clk);
  endtask

  // A QP is opened again only after its queued ACK frames have left, so they keep its template.
  function automatic bit ack_queued(input int idx);
    foreach (ack_exp[i]) begin
      if (ack_exp[i].qpn == q_qpn[idx]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int flushes_open();
    int n;
    n = 0;
    foreach (q_flushing[i]) n += q_flushing[i];
    return n;
  endfunction

  task automatic phase_random();
    int idx;
    for (int op = 0; op < RAND_OPS; op++) begin
      if ($urandom_range(0, 2) != 0) idx = $urandom_range(0, NRAND - 1);
      if (q_flushing[idx]) begin
        idle(1);
        continue;
      end
      if (!q_open[idx] && ack_queued(idx)) begin
        idle(1);
        continue;
      end
      if (!q_open[idx]) begin
        int unsigned psn0;
        psn0 = ($urandom_range(0, 3) == 0) ?
            (PSN_MASK - $urandom_range(0, 40)) : ($urandom() & PSN_MASK);
        open_qp(idx, psn0, $urandom_range(8, 12));
        continue;
      end
      begin
        int pick;
        pick = $urandom_range(0, 99);
        if (pick < 30) random_post(idx);
        else if (pick < 60) random_update(idx);
        else if (pick < 67) probe(idx);
        else if (pick < 85) ack(idx);
        else if (pick < 87) begin
          // The host interface drains one QP at a time; two flushes at once exercise the queue.
          if (flushes_open() < 2) flush(idx);
        end else idle($urandom_range(1, 30));
      end
      if ($urandom_range(0, 3) == 0) idle($urandom_range(1, 3));
    end
  endtask

  task automatic phase_dma_error();
    int                 idx;
    int unsigned        psn0;
    logic        [63:0] addr;
    longint             start;
    idx    = 6;
    psn0   = 24'hFF_FFFA;
    addr   = 64'h0000_0055_0000_0000;
    err_lo = addr + 64'd4096;
    err_hi = addr + 64'd8192;
    lat_min = 150;
    lat_max = 200;
    open_qp(idx, psn0, 10);
    post(idx, 3 * 4096, addr);
    q_skip_lo[idx] = padd(psn0, 4);
    q_skip_n[idx]  = 4;
    q_err_pkts[idx] = 4;
    while (outstanding_ars == 0) @(posedge clk);
    begin
      item_t  it;
      longint ticket;
      it.kind = IT_FENCE;
      ticket  = queue_item(it);
      wait_item(ticket);
      fence_cycle = cycle;
      fence_armed = 1'b1;
    end
    @(posedge clk);
    if (fence_done) begin
      $error("fence_done high the cycle after the fence pulse with reads outstanding");
      errors++;
    end
    start = cycle;
    while (!fence_done && (cycle - start < 20000)) @(posedge clk);
    if (!fence_done) begin
      $error("fence_done never returned");
      errors++;
    end
    fence_armed = 1'b0;
    start = cycle;
    while ((q_next_new[idx] != q_snd_end[idx]) && (cycle - start < 20000)) @(posedge clk);
    idle(20);
    if (dma_err_count[idx] != 1) begin
      $error("QP %0d reported %0d DMA errors, expected 1", q_qpn[idx], dma_err_count[idx]);
      errors++;
    end
    if (q_next_new[idx] != q_snd_end[idx]) begin
      $error("QP %0d sent up to %06h of %06h around its failed read", q_qpn[idx], q_next_new[idx],
             q_snd_end[idx]);
      errors++;
    end
    flush(idx);
    start = cycle;
    while (q_flushing[idx] && (cycle - start < 20000)) @(posedge clk);
    err_lo = '0;
    err_hi = '0;
  endtask

  // Resend of a PSN past tx_next is dropped and counted; one inside goes out.
  task automatic phase_drop();
    int                 idx;
    int unsigned        psn0;
    longint             start;
    logic        [63:0] mask;
    idx = 7;
    psn0 = 24'h12_3456;
    lat_min = 8;
    lat_max = 60;
    open_qp(idx, psn0, 9);
    post(idx, 2048, 64'h0000_0066_0000_0123);
    start = cycle;
    while ((q_next_new[idx] != q_snd_end[idx]) && (cycle - start < 20000)) @(posedge clk);
    idle(30);
    mask = '0;
    mask[1] = 1'b1;
    mask[6] = 1'b1;
    model_drop++;
    q_una[idx] = psn0;
    begin
      nv_gen_instr_t x;
      resend_exp[rkey(idx, padd(psn0, 1))] = 1;
      q_pending[idx]++;
      x       = blank(GI_UPDATE, idx);
      x.psn_a = psn_t'(psn0);
      x.psn_b = psn_t'(q_limit[idx]);
      x.psn_c = psn_t'(psn0);
      x.mask  = mask;
      send(x);
    end
    start = cycle;
    while ((q_pending[idx] != 0) && (cycle - start < 20000)) @(posedge clk);
    idle(30);
    flush(idx);
    while (q_flushing[idx] && (cycle - start < 40000)) @(posedge clk);
  endtask

  // An ACK frame whose header sum carries again in its first fold
  task automatic phase_checksum();
    int          idx;
    int unsigned base;
    longint      start;
    idx = 12;
    base = 32'h4500 + 32'h4000 + 32'h4011 + csr.local_ip[31:16] + csr.local_ip[15:0];
    next_peer_ip = {16'hFFFF, 16'(32'h1_FFFF - 32'hFFFF - base - 52)};
    open_qp(idx, 24'h00_0100, 8);
    ack(idx);
    post(idx, 38, 64'h0000_0077_0000_0040);
    start = cycle;
    while (((ack_exp.size() != 0) || (q_next_new[idx] != q_snd_end[idx])) && (cycle - start < 5000)) begin
      @(posedge clk);
    end
    flush(idx);
    while (q_flushing[idx] && (cycle - start < 10000)) @(posedge clk);
  endtask

  // Frames of two QPs staged behind a MAC pause, then one QP flushed before the pause ends:
  // none of its frames starts and each is counted once, while the other QP's frames leave in
  // order. With head_flushed set, the flushed QP's ACK frame is on the stream at the flush and
  // leaves, because an offered beat stays until it is taken.
  task automatic phase_stop(input bit head_flushed);
    int     a_idx;
    int     b_idx;
    int     a_data;
    int     a_acks;
    longint start;
    longint seen0;
    longint wire0;
    longint dropped;
    a_idx      = 2;
    b_idx      = 3;
    lat_min    = 8;
    lat_max    = 60;
    ar_pct     = 100;
    r_pct      = 100;
    tready_pct = 100;
    close_qp(a_idx);
    close_qp(b_idx);
    open_qp(a_idx, $urandom() & PSN_MASK, 10);
    open_qp(b_idx, $urandom() & PSN_MASK, 9);
    idle(50);
    tx_pause = 1'b1;
    idle(4);
    seen0  = seen_not_ready;
    wire0  = q_wire[a_idx];
    a_data = 0;
    a_acks = 0;

    // The first ACK takes the stream head, the rest wait in the framer and the ACK queue.
    if (head_flushed) begin
      ack(a_idx);
      a_acks++;
    end else begin
      ack(b_idx);
    end
    idle(10);
    for (int m = 0; m < 3; m++) begin
      post(a_idx, 1500 + m * 1000, (64'(a_idx + 1) << 36) + 64'(m) * 64'h1_0000);
      a_data += npkts_of(a_idx, 1500 + m * 1000);
      post(b_idx, 700 + m * 600, (64'(b_idx + 1) << 36) + 64'(m) * 64'h1_0000 + 64'h80);
    end
    for (int i = 0; i < 6; i++) begin
      if (i % 2 == 0) begin
        ack(a_idx);
        a_acks++;
      end else begin
        ack(b_idx);
      end
    end

    // Every packet of the flushed QP staged before the flush
    start = cycle;
    while ((q_committed[a_idx] != a_data) || (outstanding_ars != 0) || ar_valid) begin
      if (cycle - start > 5000) break;
      @(posedge clk);
    end
    idle(20);
    if ((q_committed[a_idx] != a_data) || (outstanding_ars != 0)) begin
      $error("QP %0d has %0d of %0d packets staged, %0d reads out, before its flush",
             q_qpn[a_idx], q_committed[a_idx], a_data, outstanding_ars);
      errors++;
    end
    if (!tx_tvalid || (q_wire[a_idx] != wire0)) begin
      $error("stream not held by the pause before the flush");
      errors++;
    end
    flush(a_idx);
    idle(40);
    tx_pause = 1'b0;

    start = cycle;
    while ((q_flushing[a_idx] || (q_next_new[b_idx] != q_snd_end[b_idx]) || ack_queued(b_idx)) &&
           (cycle - start < 20000)) begin
      @(posedge clk);
    end
    idle(50);
    dropped = seen_not_ready - seen0;
    $display("stop behind a pause: %0d frames of QP %0d dropped, %0d left, the other QP's frames sent",
             dropped, q_qpn[a_idx], q_wire[a_idx] - wire0);
    if (q_flushing[a_idx] || (q_next_new[b_idx] != q_snd_end[b_idx]) || ack_queued(b_idx)) begin
      $error("flush of QP %0d or frames of QP %0d not done after the pause", q_qpn[a_idx],
             q_qpn[b_idx]);
      errors++;
    end
    if (q_wire[a_idx] - wire0 != longint'(head_flushed)) begin
      $error("%0d frames of flushed QP %0d left, expected %0d", q_wire[a_idx] - wire0,
             q_qpn[a_idx], head_flushed);
      errors++;
    end
    if (dropped != longint'(a_data + a_acks - int'(head_flushed))) begin
      $error("%0d frames of QP %0d counted as dropped, expected %0d", dropped, q_qpn[a_idx],
             a_data + a_acks - int'(head_flushed));
      errors++;
    end
    close_qp(b_idx);
  endtask

  // A flush while a frame holds the stream under a MAC pause. When the frame is the flushed
  // QP's own (a data frame offered or started, or an ACK frame offered), flush_done must wait
  // for its last beat, so it cannot come during the pause. When the frame is another QP's and
  // the flushed QP has only ACK frames behind it, flush_done must come during the pause.
  typedef enum int {
    HOLD_OFFERED,
    HOLD_STARTED,
    HOLD_ACK,
    HOLD_OTHER
  } hold_e;

  localparam int HOLD_CYCLES = 300;  // pause kept after the flush
  localparam int HOLD_DONE_CYCLES = 40;  // flush to flush_done when nothing of the QP is held

  task automatic phase_flush_held(input hold_e mode);
    int     a_idx;
    int     b_idx;
    int     a_acks;
    longint start;
    longint seen0;
    longint wire0;
    longint flush_cycle;
    longint dropped;
    int     held_frames;
    a_idx      = 4;
    b_idx      = 5;
    lat_min    = 8;
    lat_max    = 60;
    ar_pct     = 100;
    r_pct      = 100;
    tready_pct = 100;
    close_qp(a_idx);
    close_qp(b_idx);
    open_qp(a_idx, $urandom() & PSN_MASK, 10);
    open_qp(b_idx, $urandom() & PSN_MASK, 9);
    idle(50);
    seen0  = seen_not_ready;
    wire0  = q_wire[a_idx];
    a_acks = 0;

    // Frame at the stream head: one 1,024-byte packet of nine beats, or an ACK
    if (mode == HOLD_STARTED) begin
      post(a_idx, 1024, (64'(a_idx + 1) << 36) + 64'h100);
      start = cycle;
      while ((q_wire[a_idx] == wire0) && (cycle - start < 5000)) @(posedge clk);
      tx_pause = 1'b1;
      idle(4);
      if (stream_idx != a_idx) begin
        $error("frame of QP %0d not started and unfinished at the pause", q_qpn[a_idx]);
        errors++;
      end
    end else begin
      tx_pause = 1'b1;
      idle(4);
      if (mode == HOLD_OFFERED) post(a_idx, 1024, (64'(a_idx + 1) << 36) + 64'h100);
      else if (mode == HOLD_ACK) begin
        ack(a_idx);
        a_acks++;
      end else ack(b_idx);
      start = cycle;
      while (!tx_tvalid && (cycle - start < 5000)) @(posedge clk);
      idle(10);
      if (!tx_tvalid || (({tx_tdata[8*34+:8], tx_tdata[8*35+:8]} - 16'hC000) !=
                         q_qpn[(mode == HOLD_OTHER) ? b_idx : a_idx])) begin
        $error("first beat of QP %0d not offered at the pause",
               q_qpn[(mode == HOLD_OTHER) ? b_idx : a_idx]);
        errors++;
      end
    end

    // ACK frames of both QPs behind it, in the framer and the ACK queue
    for (int i = 0; i < 6; i++) begin
      if (i % 2 == 0) begin
        ack(a_idx);
        a_acks++;
      end else ack(b_idx);
    end
    idle(20);

    flush(a_idx);
    flush_cycle = cycle;
    start = cycle;
    while (q_flushing[a_idx] && (cycle - start < HOLD_CYCLES)) @(posedge clk);
    if (mode == HOLD_OTHER) begin
      if (q_flushing[a_idx] || (q_done_cycle[a_idx] - flush_cycle > HOLD_DONE_CYCLES)) begin
        $error("flush_done of QP %0d waited for the pause behind another QP's frame", q_qpn[a_idx]);
        errors++;
      end
    end else if (!q_flushing[a_idx]) begin
      $error("flush_done of QP %0d during the pause, while its frame holds the stream",
             q_qpn[a_idx]);
      errors++;
    end
    if (!tx_tvalid && (mode != HOLD_STARTED)) begin
      $error("stream head left during the pause");
      errors++;
    end
    tx_pause = 1'b0;

    start = cycle;
    while ((q_flushing[a_idx] || ack_queued(b_idx)) && (cycle - start < 20000)) @(posedge clk);
    idle(50);
    held_frames = (mode == HOLD_OTHER) ? 0 : 1;
    dropped = seen_not_ready - seen0;
    $display(
        "flush with %s at the stream head: flush_done %0d cycles after the flush, last beat of QP %0d at %0d",
        mode.name(), q_done_cycle[a_idx] - flush_cycle, q_qpn[a_idx],
        q_last_end[a_idx] - flush_cycle);
    if (q_flushing[a_idx] || ack_queued(b_idx)) begin
      $error("flush of QP %0d or ACK frames of QP %0d not done after the pause", q_qpn[a_idx],
             q_qpn[b_idx]);
      errors++;
    end
    if (q_wire[a_idx] - wire0 != held_frames) begin
      $error("%0d frames of flushed QP %0d left, expected %0d", q_wire[a_idx] - wire0,
             q_qpn[a_idx], held_frames);
      errors++;
    end
    if ((mode != HOLD_OTHER) && (q_done_cycle[a_idx] <= q_last_end[a_idx])) begin
      $error("flush_done of QP %0d at cycle %0d, its frame's last beat taken at %0d", q_qpn[a_idx],
             q_done_cycle[a_idx], q_last_end[a_idx]);
      errors++;
    end
    if (dropped != longint'(a_acks - int'(mode == HOLD_ACK))) begin
      $error("%0d frames of QP %0d counted as dropped, expected %0d", dropped, q_qpn[a_idx],
             a_acks - int'(mode == HOLD_ACK));
      errors++;
    end
    close_qp(b_idx);
  endtask

  // A MAC pause that meets a QP's last frame: held must stay set until the frame's last beat is
  // taken, wherever the pause finds it. One round is a message of two packets (the second of
  // last_len bytes), or with retx set a resend of a one-packet message of last_len bytes, which
  // held leaves out. The pause starts delay cycles after the round's last read beat returns, for
  // every delay until one finds the frame already gone.
  localparam int PROBE_PAUSE = 60;

  task automatic held_round(input int idx, input bit retx, input int unsigned last_len,
                            input int delay, input logic [63:0] addr, output bit gone);
    longint start;
    int unsigned psn;
    probe_retx     = retx;
    probe_returned = 0;
    probe_open     = -1;
    probe_closed   = -1;
    probe_stage    = POS_STAGED;
    if (retx) begin
      post(idx, last_len, addr);
      psn   = q_una[idx];
      start = cycle;
      while ((q_next_new[idx] != q_snd_end[idx]) && (cycle - start < 5000)) @(posedge clk);
      idle(10);
      probe_psn   = psn;
      probe_reads = 1;
      probe_armed = 1'b1;
      update(idx, psn, psn, 64'd1);
    end else begin
      probe_psn   = padd(q_snd_end[idx], 1);
      probe_reads = 2;
      probe_armed = 1'b1;
      post(idx, 4096 + last_len, addr);
    end
    start = cycle;
    while ((probe_open < 0) && (cycle - start < 5000)) @(posedge clk);
    if (probe_open < 0) begin
      $error("reads of QP %0d did not return", q_qpn[idx]);
      errors++;
    end
    while (cycle < probe_open - 2 + delay) @(posedge clk);
    gone = (probe_closed >= 0);
    tx_pause = 1'b1;
    idle(PROBE_PAUSE);
    tx_pause = 1'b0;
    start = cycle;
    while ((probe_closed < 0) && (cycle - start < 5000)) @(posedge clk);
    if (probe_closed < 0) begin
      $error("frame of QP %0d PSN %06h not taken after the pause", q_qpn[idx], probe_psn);
      errors++;
    end
    idle(HELD_QUIET + 5);
    probe_armed = 1'b0;
    if (q_pending[idx] != 0) begin
      $error("%0d resends of QP %0d not sent", q_pending[idx], q_qpn[idx]);
      errors++;
    end
    update(idx, q_snd_end[idx], q_snd_end[idx], '0);
    idle(5);
  endtask

  task automatic phase_held_pause(input int idx);
    int unsigned lens[3] = '{1, 1000, 4096};
    int          rounds;
    lat_min    = 24;
    lat_max    = 24;
    ar_pct     = 100;
    r_pct      = 100;
    tready_pct = 100;
    close_qp(idx);
    open_qp(idx, $urandom() & PSN_MASK, 12);
    probe_idx = idx;
    foreach (probe_pos[kind, pos]) probe_pos[kind][pos] = 0;
    held_probe = 1'b1;
    idle(4);
    rounds = 0;
    for (int mode = 0; mode < 2; mode++) begin
      foreach (lens[i]) begin
        for (int delay = 0; delay < 200; delay++) begin
          bit gone;
          held_round(idx, mode == 1, lens[i], delay,
                     (64'(idx + 1) << 36) + 64'(rounds) * 64'h1_0000, gone);
          rounds++;
          if (gone) break;
        end
      end
    end
    held_probe = 1'b0;
    $display("held through a pause: %0d rounds, %0d cycles checked held (%0d found clear), %0d checked clear",
             rounds, probe_checked, probe_misses, probe_quiet_checked);
    for (int kind = 0; kind < 2; kind++) begin
      $display("  %s frame's last beat under the pause: %0d cycles staged, %0d in the framer, %0d in the output buffer, %0d on the stream",
               (kind == 1) ? "resend" : "new-data", probe_pos[kind][POS_STAGED],
               probe_pos[kind][POS_FRAMER], probe_pos[kind][POS_BUFFER],
               probe_pos[kind][POS_STREAM]);
      for (int pos = POS_FRAMER; pos < POS_COUNT; pos++) begin
        held_pos_e position = held_pos_e'(pos);
        if (probe_pos[kind][pos] == 0) begin
          $error("no pause found a %s frame's last beat at position %s",
                 (kind == 1) ? "resend" : "new-data", position.name());
          errors++;
        end
      end
    end
    if ((probe_checked == 0) || (probe_quiet_checked == 0)) begin
      $error("held probe checked nothing");
      errors++;
    end
    close_qp(idx);
  endtask

  // Two UPDATEs of one QP taken one or two cycles apart. The second keeps the resends the
  // first left pending at their PSNs only with the first's una, forwarded from T2 or from its
  // write a cycle earlier.
  task automatic phase_una_forward(input int idx, input int other, input int gap);
    int unsigned psn0;
    longint      start;
    longint      first;
    longint      second;
    logic [63:0] mask;
    lat_min = 8;
    lat_max = 60;
    close_qp(idx);
    close_qp(other);
    psn0 = $urandom() & PSN_MASK;
    open_qp(idx, psn0, 8);
    open_qp(other, $urandom() & PSN_MASK, 8);
    post(idx, 16 * 256, 64'h0000_0088_0000_0000 + 64'(gap) * 64'h1_0000);
    start = cycle;
    while ((q_next_new[idx] != q_snd_end[idx]) && (cycle - start < 20000)) @(posedge clk);
    idle(30);

    // Resends of psn0 + 4 to psn0 + 6 with una at psn0 + 2, then una at psn0 + 3 with a resend
    // of psn0 + 8
    mask = '0;
    mask[4:2] = 3'b111;
    first = post_instr(update_instr(idx, padd(psn0, 2), padd(psn0, 2), mask));
    if (gap == 2) void'(post_instr(update_instr(other, q_una[other], q_una[other], '0)));
    mask = '0;
    mask[5] = 1'b1;
    second = post_instr(update_instr(idx, padd(psn0, 3), padd(psn0, 3), mask));
    wait_item(second);
    if (accept_cycle[second] - accept_cycle[first] != longint'(gap)) begin
      $error("UPDATEs of QP %0d taken %0d cycles apart, not %0d", q_qpn[idx],
             accept_cycle[second] - accept_cycle[first], gap);
      errors++;
    end
    start = cycle;
    while ((q_pending[idx] != 0) && (cycle - start < 5000)) @(posedge clk);
    if (q_pending[idx] != 0) begin
      $error("UPDATEs %0d cycles apart: %0d resends of QP %0d not sent", gap, q_pending[idx],
             q_qpn[idx]);
      errors++;
    end
    idle(30);
    close_qp(idx);
    close_qp(other);
  endtask

  // GI_UPDATE to resend AR while new data of several QPs fills every read ID
  task automatic phase_retx_latency();
    longint lat_sum;
    longint lat_max_seen;
    int     samples;
    lat_min    = 310;
    lat_max    = 330;
    ar_pct     = 100;
    r_pct      = 100;
    tready_pct = 100;
    for (int idx = 8; idx <= 9; idx++) begin
      open_qp(idx, $urandom() & PSN_MASK, 12);
      for (int m = 0; m < 8; m++) post(idx, 65536, (64'(idx) << 36) + 64'(m) * 64'h1_0000);
    end
    idle(2000);
    lat_sum      = 0;
    lat_max_seen = 0;
    samples      = 0;
    for (int s = 0; s < 8; s++) begin
      int            idx;
      int unsigned   psn;
      longint        t0;
      nv_gen_instr_t x;
      idx = 8 + (s % 2);
      if (pdist(q_next_new[idx], q_una[idx]) > 32) begin
        update(idx, pdist(q_next_new[idx], 16), pdist(q_next_new[idx], 16), '0);
        idle(20);
      end
      if (pdist(q_next_new[idx], q_una[idx]) < 2) begin
        idle(50);
        continue;
      end
      psn = padd(q_una[idx], $urandom_range(0, pdist(q_next_new[idx], q_una[idx]) - 1));
      if (resend_exp.exists(rkey(idx, psn))) continue;
      resend_exp[rkey(idx, psn)] = 1;
      q_pending[idx]++;
      x       = blank(GI_UPDATE, idx);
      x.psn_a = psn_t'(psn);
      x.psn_b = psn_t'(q_limit[idx]);
      x.psn_c = psn_t'(q_una[idx]);
      x.mask  = 64'd1;
      if (dut.u_read.pool_ok) begin
        $display("note: new-data reads not at their limit at sample %0d", s);
      end
      begin
        longint ticket;
        ticket = post_instr(x);
        wait_item(ticket);
        t0 = accept_cycle[ticket];
      end
      while ((last_retx_ar < t0) && (cycle - t0 < 200)) @(posedge clk);
      lat_sum += last_retx_ar - t0;
      if (last_retx_ar - t0 > lat_max_seen) lat_max_seen = last_retx_ar - t0;
      samples++;
      // A resend slot is held for a read latency and a transmit slot, so samples are spaced wider.
      idle(600);
    end
    $display("resend response: GI_UPDATE to AR, %0d samples, max %0d cycles, mean %0.1f cycles",
             samples, lat_max_seen, real'(lat_sum) / real'(samples));
    if ((samples == 0) || (lat_max_seen > LAT_TARGET)) begin
      $error("resend response over %0d cycles", LAT_TARGET);
      errors++;
    end
    drain(8, 9, 60000);
  endtask


  // CONFIRMATION AGAINST A PROBE READ
  // A confirmation of every message of a QP meets a probe of its last PSN, either after the
  // probe's read has been issued (0 to 40 cycles later) or while the probe is still pending or
  // in the table pipeline. No read of the confirmed buffer may be issued after the answer.
  logic   [63:0] watch_lo = '0;
  logic   [63:0] watch_hi = '0;
  bit            watch_on = 1'b0;
  longint        watch_serial = -1;
  bit            watch_flags       [64][$];
  int            watch_out = 0;  // reads of the buffer outstanding
  int            watch_issued = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (ar_valid && ar_ready) begin
        bit hit;
        hit = watch_on && ((64'(ar.addr) + 64'(ar.len + 1) * 128) > watch_lo) &&
            (64'(ar.addr) < watch_hi);
        watch_flags[int'(ar.id)].push_back(hit);
        if (hit) begin
          watch_out++;
          watch_issued++;
          if (answer_cycle.exists(watch_serial) && (answer_cycle[watch_serial] < cycle)) begin
            $error("read of a confirmed buffer at %h issued after its answer", ar.addr);
            errors++;
          end
        end
      end
      if (r_valid && r_ready && r.last && (watch_flags[int'(r.id)].size() != 0)) begin
        if (watch_flags[int'(r.id)].pop_front()) watch_out--;
      end
    end
  end

  task automatic phase_confirm_race(input int idx, input int rounds);
    int races;
    int early;
    int probes_sent;
    int probes_dropped;
    lat_min        = 300;
    lat_max        = 500;
    races          = 0;
    early          = 0;
    probes_sent    = 0;
    probes_dropped = 0;
    for (int round = 0; round < rounds; round++) begin
      int unsigned   len;
      int unsigned   psn;
      logic   [63:0] addr;
      longint        start;
      longint        serial;
      bit            after_issue;
      len  = $urandom_range(1, 4096);
      addr = 64'h7_0000_0000 + 64'(round) * 64'h2000 + 64'($urandom_range(0, 4095));
      open_qp(idx, $urandom() & PSN_MASK, 12);
      post(idx, len, addr);
      start = cycle;
      while ((q_next_new[idx] != q_snd_end[idx]) && (cycle - start < 5000)) @(posedge clk);
      idle(20);

      // Every PSN acknowledged, the count unchanged
      update(idx, q_snd_end[idx], q_snd_end[idx], '0);
      idle(10);

      // Probe of the last PSN, then the confirmation
      watch_lo     = addr;
      watch_hi     = addr + 64'(len);
      watch_out    = 0;
      watch_issued = 0;
      watch_serial = -1;
      watch_on     = 1'b1;
      probe_last(idx, 64'd1, psn);
      after_issue = (round % 3 != 0);
      if (after_issue) begin
        start = cycle;
        while ((watch_issued == 0) && (cycle - start < 2000)) @(posedge clk);
        idle($urandom_range(0, 40));
      end else begin
        idle($urandom_range(0, 8));
      end
      watch_serial = confirms_sent;
      confirm(idx, q_una[idx], q_una[idx], '0, pick_tag(idx, 1'b0), serial);
      if (watch_out != 0) races++;
      if (watch_issued == 0) early++;
      wait_answer(serial, 5000);

      // A probe not read by now was dropped at issue.
      idle(1200);
      if (resend_exp.exists(rkey(idx, psn))) begin
        resend_exp.delete(rkey(idx, psn));
        q_pending[idx]--;
        q_probe_out[idx] = 1'b0;
        model_drop++;
        probes_dropped++;
      end else begin
        probes_sent++;
      end
      watch_on = 1'b0;
      close_qp(idx);
    end
    lat_min = 8;
    lat_max = 60;
    $display("confirmation race: %0d rounds, %0d with a probe read outstanding at GI_CONFIRM, %0d with none issued yet, %0d probes sent, %0d dropped",
             rounds, races, early, probes_sent, probes_dropped);
    if ((races == 0) || (early == 0)) begin
      $error("confirmation race not reached both ways");
      errors++;
    end
  endtask

  // CONFIRMATION PHASE STEPS
  // Probe of the QP's last PSN, with the resend it is expected to draw
  task automatic probe_last(input int idx, input logic [63:0] mask, output int unsigned psn);
    nv_gen_instr_t x;
    psn              = pdist(q_snd_end[idx], 1);
    q_probe_out[idx] = 1'b1;
    q_probe_psn[idx] = psn;
    resend_exp[rkey(idx, psn)] = 1;
    q_pending[idx]++;
    x       = blank(GI_PROBE, idx);
    x.psn_a = psn_t'(psn);
    x.mask  = mask;
    send(x);
  endtask

  // GI_CONFIRM of every message posted on the QP
  task automatic confirm_all(input int idx, input int tag, output longint serial);
    confirm(idx, q_snd_end[idx], q_snd_end[idx], '0, tag, serial);
  endtask

  function automatic void start_read_log();
    read_log.delete();
    read_log_on = 1'b1;
  endfunction

  // First read of [lo, hi), returned or not
  function automatic read_t first_read(input logic [63:0] lo, input logic [63:0] hi);
    void'(find_reads(lo, hi));
    return reads_found[0];
  endfunction

  typedef enum {
    READ_ISSUED,      // a read of the buffer
    PROBE_READ_BACK,  // a second read, the probe's, returned
    READS_BACK        // every read returned
  } read_state_e;

  function automatic bit reads_reached(input logic [63:0] lo, input logic [63:0] hi,
                                       input read_state_e state);
    case (state)
      READ_ISSUED:     return find_reads(lo, hi) != 0;
      PROBE_READ_BACK: return (find_reads(lo, hi) >= 2) && (reads_found[1].returned >= 0);
      default: begin
        if (find_reads(lo, hi) == 0) return 1'b0;
        foreach (reads_found[i]) begin
          if (reads_found[i].returned < 0) return 1'b0;
        end
        return 1'b1;
      end
    endcase
  endfunction

  // The reads of [lo, hi) reach the state, or the limit passes
  task automatic wait_reads(input logic [63:0] lo, input logic [63:0] hi,
                            input read_state_e state, input int limit_cycles);
    longint start;
    start = cycle;
    while (!reads_reached(lo, hi, state) && (cycle - start < limit_cycles)) @(posedge clk);
  endtask

  // Post a message and wait until the first read of its buffer is issued
  task automatic post_until_read(input int idx, input int unsigned len, input logic [63:0] addr,
                                 input int limit_cycles);
    post(idx, len, addr);
    wait_reads(addr, addr + 64'(len), READ_ISSUED, limit_cycles);
  endtask

  task automatic wait_sent(input int idx);
    longint start;
    start = cycle;
    while (((q_next_new[idx] != q_snd_end[idx]) || (q_pending[idx] != 0)) &&
           (cycle - start < 5000)) begin
      @(posedge clk);
    end
    if ((q_next_new[idx] != q_snd_end[idx]) || (q_pending[idx] != 0)) begin
      $error("QP %0d left frames unsent within 5000 cycles", q_qpn[idx]);
      errors++;
    end
  endtask

  // Back to the default read latency, then the phase's summary and its corner required
  function automatic void end_confirm_phase(input string summary, input int corners,
                                            input string missed);
    lat_min = 8;
    lat_max = 60;
    $display("%s", summary);
    if (corners == 0) begin
      $error("%s", missed);
      errors++;
    end
  endfunction

  // FIRST READ OVERTAKEN BY A PROBE
  // The new-data read of a one-packet message is held by host memory. A probe of its PSN is
  // read and returned meanwhile, and a GI_CONFIRM past the PSN follows. The answer must wait
  // for the last beat of the new-data read. The probe's frame leaves first, so the model takes
  // it for the new data and the later frame for the resend, which leaves the totals unchanged.
  task automatic phase_confirm_overtake(input int idx, input int rounds);
    int corners;
    corners = 0;
    lat_min = 20;
    lat_max = 60;
    for (int round = 0; round < rounds; round++) begin
      int unsigned   len;
      int unsigned   psn;
      logic   [63:0] addr;
      logic   [63:0] end_addr;
      longint        serial;
      len      = $urandom_range(1, 4096);
      addr     = 64'h8_0000_0000 + 64'(round) * 64'h2000 + 64'($urandom_range(0, 4096 - len));
      end_addr = addr + 64'(len);
      open_qp(idx, $urandom() & PSN_MASK, 12);
      hold_first_read(addr, end_addr);
      start_read_log();
      post_until_read(idx, len, addr, 2000);
      idle($urandom_range(10, 40));

      // Probe of the message's PSN while the new-data read is out
      probe_last(idx, '0, psn);
      wait_reads(addr, end_addr, PROBE_READ_BACK, 2000);
      idle($urandom_range(0, 20));

      // Confirmation past the PSN
      confirm_all(idx, pick_tag(idx, 1'b0), serial);
      wait_answer(serial, 5000);
      wait_sent(idx);

      // The probe read issued and returned, and the mark taken, while the new-data read was out
      if (find_reads(addr, end_addr) != 2) begin
        $error("overtake round %0d: %0d reads of the buffer, expected 2", round,
               reads_found.size());
        errors++;
      end else if (answer_cycle.exists(serial)) begin
        read_t first;
        read_t second;
        first  = reads_found[0];
        second = reads_found[1];
        if ((second.returned >= 0) && (second.returned < first.returned) &&
            (confirm_mark[serial] < first.returned)) begin
          corners++;
          if (answer_cycle[serial] <= first.returned) begin
            $error("overtake round %0d: answered at %0d, new-data read's last beat at %0d", round,
                   answer_cycle[serial], first.returned);
            errors++;
          end
        end else begin
          $error("overtake round %0d: reads issued at %0d and %0d returned at %0d and %0d, mark at %0d",
                 round, first.issued, second.issued, first.returned, second.returned,
                 confirm_mark[serial]);
          errors++;
        end
      end
      read_log_on = 1'b0;
      close_qp(idx);
    end
    end_confirm_phase(
        $sformatf("first read overtaken by a probe: %0d rounds, %0d with the probe read back and the GI_CONFIRM marked while the new-data read was out",
                  rounds, corners),
        corners, "probe never overtook a held new-data read");
  endtask

  // ANSWERS OUT OF ORDER
  // QP a's confirmation waits for a's held new-data read. QP b's follows it under another tag,
  // with every read of b back, and must be answered first, while a's read is still out.
  task automatic phase_confirm_order(input int a, input int b, input int rounds);
    int corners;
    corners = 0;
    lat_min = 20;
    lat_max = 60;
    for (int round = 0; round < rounds; round++) begin
      int unsigned        len_a;
      int unsigned        len_b;
      logic        [63:0] addr_a;
      logic        [63:0] addr_b;
      longint             serial_a;
      longint             serial_b;
      len_a  = $urandom_range(1, 8192);
      len_b  = $urandom_range(1, 8192);
      addr_a = 64'h8_1000_0000 + 64'(round) * 64'h4000 + 64'($urandom_range(0, 4095));
      addr_b = 64'h8_2000_0000 + 64'(round) * 64'h4000 + 64'($urandom_range(0, 4095));
      open_qp(a, $urandom() & PSN_MASK, 12);
      open_qp(b, $urandom() & PSN_MASK, 12);
      hold_first_read(addr_a, addr_a + 64'(len_a));
      start_read_log();
      post_until_read(a, len_a, addr_a, 2000);

      // b's frames wait behind a's held data in the framer, but its reads are back.
      post(b, len_b, addr_b);
      wait_reads(addr_b, addr_b + 64'(len_b), READS_BACK, 3000);

      confirm_all(a, pick_tag(a, 1'b0), serial_a);
      confirm_all(b, pick_tag(b, 1'b0), serial_b);
      wait_answer(serial_b, 5000);
      wait_answer(serial_a, 5000);
      wait_sent(a);
      wait_sent(b);

      if (answer_cycle.exists(serial_a) && answer_cycle.exists(serial_b)) begin
        read_t held_read;
        held_read = first_read(addr_a, addr_a + 64'(len_a));
        if ((answer_cycle[serial_b] < held_read.returned) &&
            (confirm_mark[serial_a] < held_read.returned)) begin
          corners++;
        end else begin
          $error("order round %0d: QP %0d answered at %0d, QP %0d at %0d, held read back at %0d",
                 round, q_qpn[b], answer_cycle[serial_b], q_qpn[a], answer_cycle[serial_a],
                 held_read.returned);
          errors++;
        end
      end
      read_log_on = 1'b0;
      close_qp(a);
      close_qp(b);
    end
    end_confirm_phase(
        $sformatf("answers out of order: %0d rounds, %0d with the later tag answered while the earlier one's read was out",
                  rounds, corners),
        corners, "no later tag answered ahead of an earlier one");
  endtask

  // CONFIRMATIONS JOINED UNDER ONE TAG
  // Three GI_CONFIRMs of one QP go under one tag while its held new-data reads are out, the
  // first past message 1, the others past message 2. Each mark joins the waiting entry, so one
  // answer carries all three, after both reads have returned.
  task automatic phase_confirm_join(input int idx, input int rounds);
    int corners;
    corners = 0;
    lat_min = 20;
    lat_max = 60;
    for (int round = 0; round < rounds; round++) begin
      int unsigned        len_1;
      int unsigned        len_2;
      logic        [63:0] addr_1;
      logic        [63:0] addr_2;
      longint             serial [3];
      int                 tag;
      len_1  = $urandom_range(1, 4096);
      len_2  = $urandom_range(1, 4096);
      addr_1 = 64'h8_3000_0000 + 64'(round) * 64'h2000 + 64'($urandom_range(0, 4095));
      addr_2 = 64'h8_4000_0000 + 64'(round) * 64'h2000 + 64'($urandom_range(0, 4095));
      open_qp(idx, $urandom() & PSN_MASK, 12);
      hold_first_read(addr_1, addr_1 + 64'(len_1));
      hold_first_read(addr_2, addr_2 + 64'(len_2));
      start_read_log();
      post_until_read(idx, len_1, addr_1, 2000);
      tag = pick_tag(idx, 1'b0);
      confirm_all(idx, tag, serial[0]);
      post_until_read(idx, len_2, addr_2, 2000);
      confirm_all(idx, tag, serial[1]);
      confirm_all(idx, tag, serial[2]);
      for (int n = 0; n < 3; n++) wait_answer(serial[n], 5000);
      wait_sent(idx);

      if (answer_cycle.exists(serial[2])) begin
        read_t held_read;
        held_read = first_read(addr_1, addr_1 + 64'(len_1));
        if (confirm_mark[serial[2]] < held_read.returned) begin
          corners++;
          for (int n = 0; n < 3; n++) begin
            if (answer_count.exists(serial[n]) && (answer_count[serial[n]] != 3)) begin
              $error("join round %0d: GI_CONFIRM %0d of tag %0d answered with count %0d, expected 3",
                     round, n, tag, answer_count[serial[n]]);
              errors++;
            end
          end
        end else begin
          $error("join round %0d: last mark at %0d, after the held read's last beat at %0d", round,
                 confirm_mark[serial[2]], held_read.returned);
          errors++;
        end
      end
      read_log_on = 1'b0;
      close_qp(idx);
    end
    end_confirm_phase(
        $sformatf("confirmations joined: %0d rounds, %0d with three marks joined under one tag",
                  rounds, corners),
        corners, "no confirmations joined under one tag");
  endtask

  // CONFIRMATIONS OF SEVERAL QPS AT ONCE
  // Four QPs send one-packet messages side by side. The first read of a buffer is held in one
  // message of two, and a probe of its PSN then overtakes it in one round of two. The
  // GI_CONFIRM past the message goes with the probe read back, with the new data back, or
  // while the new-data read may still be out, under the QP's waiting tag or a free one, and at
  // times a second follows it at once.
  longint mix_overtakes = 0;
  longint mix_confirms = 0;

  task automatic confirm_actor(input int idx, input int rounds, input logic [63:0] base);
    for (int round = 0; round < rounds; round++) begin
      int unsigned   len;
      logic   [63:0] addr;
      logic   [63:0] end_addr;
      longint        serial;
      bit            slow;
      len      = $urandom_range(1, 4096);
      addr     = base + 64'(round) * 64'h2000 + 64'($urandom_range(0, 4096 - len));
      end_addr = addr + 64'(len);
      slow     = ($urandom_range(0, 1) == 0);
      if (slow) hold_first_read(addr, end_addr);
      post_until_read(idx, len, addr, 5000);
      if (slow && !q_probe_out[idx] && ($urandom_range(0, 1) == 0)) begin
        int unsigned psn;
        idle($urandom_range(0, 30));
        probe_last(idx, '0, psn);
        wait_reads(addr, end_addr, PROBE_READ_BACK, 5000);
        mix_overtakes++;
      end else if ($urandom_range(0, 1) == 0) begin
        wait_reads(addr, end_addr, READS_BACK, 5000);
      end
      idle($urandom_range(0, 20));
      confirm_all(idx, pick_tag(idx, $urandom_range(0, 1)), serial);
      mix_confirms++;
      if ($urandom_range(0, 2) == 0) begin
        confirm_all(idx, pick_tag(idx, 1'b1), serial);
        mix_confirms++;
      end
      idle($urandom_range(0, 60));
    end
  endtask

  task automatic phase_confirm_mix(input int first, input int rounds);
    longint joined0;
    longint early0;
    longint start;
    lat_min = 20;
    lat_max = 60;
    slow_min = 300;
    slow_max = 1500;
    joined0 = answers_joined;
    early0 = answers_early;
    for (int idx = first; idx < first + 4; idx++) begin
      close_qp(idx);
      open_qp(idx, $urandom() & PSN_MASK, 12);
    end
    start_read_log();
    fork
      confirm_actor(first, rounds, 64'h9_0000_0000);
      confirm_actor(first + 1, rounds, 64'h9_1000_0000);
      confirm_actor(first + 2, rounds, 64'h9_2000_0000);
      confirm_actor(first + 3, rounds, 64'h9_3000_0000);
    join
    for (int idx = first; idx < first + 4; idx++) wait_sent(idx);
    start = cycle;
    while ((confirms_answered != confirms_sent) && (cycle - start < 5000)) @(posedge clk);
    read_log_on = 1'b0;
    for (int idx = first; idx < first + 4; idx++) close_qp(idx);
    slow_lo.delete();
    slow_hi.delete();
    slow_min = 900;
    slow_max = 1500;
    lat_min = 8;
    lat_max = 60;
    $display("confirmations of four QPs: %0d GI_CONFIRMs, %0d probes overtaking a held read, %0d answers of several, %0d ahead of an older GI_CONFIRM",
             mix_confirms, mix_overtakes, answers_joined - joined0, answers_early - early0);
    if ((mix_overtakes == 0) || (answers_joined == joined0) || (answers_early == early0)) begin
      $error("confirmations of four QPs: no overtake, join or answer out of order");
      errors++;
    end
  endtask

  // Wire rate at 1 us read latency with ACKs returned as frames leave
  task automatic phase_throughput(input int idx, input int unsigned mtu_log, input int msgs);
    longint bytes0;
    longint frames0;
    longint start;
    real    gbps;
    lat_min    = 318;
    lat_max    = 322;
    ar_pct     = 100;
    r_pct      = 100;
    tready_pct = 100;
    open_qp(idx, $urandom() & PSN_MASK, mtu_log);
    for (int m = 0; m < msgs; m++) post(idx, 65536, (64'(idx) << 36) + 64'(m) * 64'h1_0000);
    idle(1500);
    bytes0  = tx_bytes;
    frames0 = tx_frames;
    start   = cycle;
    while (cycle - start < 3000) begin
      if (pdist(q_next_new[idx], q_una[idx]) > 16) begin
        update(idx, q_next_new[idx], q_next_new[idx], '0);
        for (int m = 0; m < 4; m++) begin
          retire_msgs(idx);
          if (q_msgs[idx].size() < SQ_SLOTS)
            post(idx, 65536, (64'(idx) << 36) + 64'(q_sq_next[idx]) * 64'h1_0000);
        end
      end
      idle(8);
    end
    gbps = (real'(tx_bytes - bytes0) + WIRE_OVERHEAD * real'(tx_frames - frames0)) * 8.0 /
        (real'(cycle - start) * CLOCK_NS);
    $display("throughput at MTU %0d, 1 us read latency: %0d frames, %0.1f Gb/s on the wire",
             1 << mtu_log, tx_frames - frames0, gbps);
    if (gbps < LINE_RATE_GBPS) begin
      $error("transmit rate %0.1f Gb/s under %0.1f Gb/s", gbps, LINE_RATE_GBPS);
      errors++;
    end
    drain(idx, idx, 200000);
  endtask


  // Close a QP of an earlier phase, so the next phase opens it afresh.
  task automatic close_qp(input int idx);
    longint start;
    if (!q_open[idx]) return;
    flush(idx);
    start = cycle;
    while (q_flushing[idx] && (cycle - start < 20000)) @(posedge clk);
    if (q_flushing[idx]) begin
      $error("flush of QP %0d not done", q_qpn[idx]);
      errors++;
    end
  endtask

  // Filler: a GI_UPDATE that changes nothing, for one of the idle QPs, whenever the queue runs low
  bit filler_on = 1'b0;
  int filler_first;
  int filler_last;

  always @(posedge clk) begin
    if (filler_on && (items.size() < 2)) begin
      int            idx;
      nv_gen_instr_t x;
      idx     = $urandom_range(filler_first, filler_last);
      x       = blank(GI_UPDATE, idx);
      x.psn_a = psn_t'(q_una[idx]);
      x.psn_b = psn_t'(q_limit[idx]);
      x.psn_c = psn_t'(q_una[idx]);
      void'(post_instr(x));
    end
  end

  // One QP sends while other QPs' table instructions arrive every cycle.
  task automatic phase_instr_stream(input int idx, input int unsigned mtu_log);
    longint bytes0;
    longint frames0;
    longint start;
    longint offered;
    longint taken;
    real    gbps;
    real    rate;
    lat_min    = 318;
    lat_max    = 322;
    ar_pct     = 100;
    r_pct      = 100;
    tready_pct = 100;
    for (int i = 13; i <= 15; i++) close_qp(i);
    for (int i = 14; i <= 15; i++) open_qp(i, $urandom() & PSN_MASK, 10);
    open_qp(idx, $urandom() & PSN_MASK, mtu_log);
    filler_first = 14;
    filler_last  = 15;
    filler_on    = 1'b1;
    for (int m = 0; m < 8; m++) post(idx, 65536, (64'(idx) << 36) + 64'(m) * 64'h1_0000);
    idle(1500);
    bytes0  = tx_bytes;
    frames0 = tx_frames;
    start   = cycle;
    offered = 0;
    taken   = 0;
    while (cycle - start < 4000) begin
      if (pdist(q_next_new[idx], q_una[idx]) > 16) begin
        update(idx, q_next_new[idx], q_next_new[idx], '0);
        for (int m = 0; m < 4; m++) begin
          retire_msgs(idx);
          if (q_msgs[idx].size() < SQ_SLOTS)
            post(idx, 65536, (64'(idx) << 36) + 64'(q_sq_next[idx]) * 64'h1_0000);
        end
      end
      @(posedge clk);
      if (instr_valid && (instr.op != GI_ACK)) begin
        offered++;
        if (instr_ready) taken++;
      end
    end
    gbps = (real'(tx_bytes - bytes0) + WIRE_OVERHEAD * real'(tx_frames - frames0)) * 8.0 /
        (real'(cycle - start) * CLOCK_NS);
    rate = real'(taken) / real'(cycle - start);
    $display("instruction stream at MTU %0d: %0d frames, %0.1f Gb/s on the wire, %0.2f of %0.2f table instructions a cycle taken",
             1 << mtu_log, tx_frames - frames0, gbps, rate, real'(offered) / real'(cycle - start));
    if (gbps < LINE_RATE_GBPS) begin
      $error("transmit rate %0.1f Gb/s under %0.1f Gb/s with an instruction every cycle", gbps,
             LINE_RATE_GBPS);
      errors++;
    end
    if (rate < TABLE_RATE_MIN) begin
      $error("%0.2f table instructions taken a cycle, under %0.2f", rate, TABLE_RATE_MIN);
      errors++;
    end
    filler_on = 1'b0;
    drain(idx, idx, 200000);
  endtask

  // Every QP goes back 64 PSNs at once; resends must use the whole read pool and keep the
  // wire busy at line rate, one host latency aside.
  task automatic phase_go_back(input int first, input int last, input int latency);
    longint start;
    longint finish;
    longint bytes0;
    longint frames0;
    longint bound;
    int     peak;
    int     total;
    real    gbps;
    lat_min    = latency - 2;
    lat_max    = latency + 2;
    ar_pct     = 100;
    r_pct      = 100;
    tready_pct = 100;
    for (int idx = first; idx <= last; idx++) begin
      close_qp(idx);
      open_qp(idx, $urandom() & PSN_MASK, 12);
      for (int m = 0; m < 4; m++) post(idx, 65536, (64'(idx) << 36) + 64'(m) * 64'h1_0000);
    end
    start = cycle;
    for (int idx = first; idx <= last; idx++) begin
      while ((q_next_new[idx] != q_snd_end[idx]) && (cycle - start < 200000)) @(posedge clk);
    end
    while (outstanding_ars != 0) @(posedge clk);
    idle(100);
    total   = 0;
    bytes0  = tx_bytes;
    frames0 = tx_frames;
    start   = cycle;
    for (int idx = first; idx <= last; idx++) begin
      update(idx, q_una[idx], q_una[idx], '1);
      total += 64;
    end
    peak = 0;
    while ((cycle - start < 2000000)) begin
      bit busy;
      busy = 1'b0;
      for (int idx = first; idx <= last; idx++) busy |= (q_pending[idx] != 0);
      if (!busy) break;
      if (outstanding_ars > peak) peak = outstanding_ars;
      @(posedge clk);
    end
    finish = cycle;
    // Wire time of the resends at line rate, plus two read latencies
    bound = longint'(real'(total) * (4096.0 + real'(nv_pkt_gen_pkg::DATA_HDR_END) + WIRE_OVERHEAD) * 8.0 /
                     (LINE_RATE_GBPS * CLOCK_NS)) + 2 * latency;
    gbps = (real'(tx_bytes - bytes0) + WIRE_OVERHEAD * real'(tx_frames - frames0)) * 8.0 /
        (real'(finish - start) * CLOCK_NS);
    $display("go-back of %0d QPs x 64 PSNs at %0d cycles read latency: %0d cycles (bound %0d), %0.1f Gb/s, %0d reads outstanding at most",
             last - first + 1, latency, finish - start, bound, gbps, peak);
    if (finish - start > bound) begin
      $error("go-back took %0d cycles, over %0d", finish - start, bound);
      errors++;
    end
    if (peak < int'(CFG.max_reads)) begin
      $error("resends held at most %0d reads, under the pool of %0d", peak, CFG.max_reads);
      errors++;
    end
    drain(first, last, 400000);
  endtask

  initial begin
    int unsigned seed;
    for (int idx = 0; idx < MAXQ; idx++) begin
      q_used[idx]            = 1'b1;
      q_qpn[idx]             = qpn_list[idx];
      qidx_of[qpn_list[idx]] = idx;
      q_open[idx]            = 1'b0;
      q_flushing[idx]        = 1'b0;
      q_skip_n[idx]          = 0;
      q_pending[idx]         = 0;
      dma_err_count[idx]     = 0;
      q_committed[idx]       = 0;
      q_sent[idx]            = 0;
      q_err_pkts[idx]        = 0;
      q_flush_ticket[idx]    = -1;
      q_tag[idx]             = -1;
      q_buf_page[idx]        = 0;
      q_wire[idx]            = 0;
      q_last_end[idx]        = -1;
      q_done_cycle[idx]      = -1;
    end
    csr           = '0;
    csr.local_mac = 48'h02_11_22_33_44_55;
    csr.gw_mac    = 48'h02_AA_BB_CC_DD_EE;
    csr.local_ip  = 32'h0A00_0001;
    csr.udp_port  = 16'h4E56;
    txn_rd_qpn    = '0;
    held_qpn      = '0;
    reset_dut();

    hold_back = 1'b1;
    slow_min  = 300;
    slow_max  = 600;
    phase_random();
    hold_back = 1'b0;
    drain(0, NRAND - 1, 200000);
    slow_lo.delete();
    slow_hi.delete();
    slow_min = 900;
    slow_max = 1500;
    $display("random phase: %0d new data, %0d resends, %0d ACK frames", model_data, model_retx,
             model_ack);
    $display("  %0d chunks of %0.2f packets, %0d split across pages, %0d without payload",
             st_chunks, real'(st_chunk_pkts) / real'(st_chunks), st_split, st_zero);
    $display("  %0d resends issued by their GI_UPDATE or GI_PROBE, %0d flushes done", st_fast,
             st_flush);
    $display("  %0d same-QP instructions back to back, %0d cycles with the ACK queue full",
             st_same_qp, st_ack_full);
    $display("  %0d GI_CONFIRMs in %0d answers, %0d answers of several, %0d ahead of an older GI_CONFIRM",
             confirms_sent, answers, answers_joined, answers_early);
    ar_pct     = 100;
    r_pct      = 100;
    tready_pct = 100;
    phase_dma_error();
    phase_drop();
    phase_checksum();
    phase_stop(1'b0);
    phase_stop(1'b1);
    phase_flush_held(HOLD_OFFERED);
    phase_flush_held(HOLD_STARTED);
    phase_flush_held(HOLD_ACK);
    phase_flush_held(HOLD_OTHER);
    phase_held_pause(4);
    phase_una_forward(14, 15, 1);
    phase_una_forward(14, 15, 2);
    phase_retx_latency();
    phase_confirm_race(12, 24);
    phase_confirm_overtake(12, 8);
    phase_confirm_order(12, 13, 6);
    phase_confirm_join(12, 6);
    phase_confirm_mix(12, 16);
    phase_throughput(10, 12, 8);
    phase_throughput(11, 8, 4);
    phase_instr_stream(13, 12);
    phase_go_back(8, 15, 320);
    phase_go_back(8, 15, 1600);
    idle(200);

    if (ack_exp.size() != 0) begin
      $error("%0d ACK frames never sent", ack_exp.size());
      errors++;
    end
    if (resend_exp.size() != 0) begin
      $error("%0d resends never sent", resend_exp.size());
      errors++;
    end
    $display("GI_CONFIRMs: %0d sent, %0d answered in %0d answers, %0d answers of several, %0d ahead of an older GI_CONFIRM, %0d marks met their tag's answer",
             confirms_sent, confirms_answered, answers, answers_joined, answers_early,
             marks_on_answer);
    $display("tx_next reads: %0d answered held, %0d answered not held and checked, %0d not checked",
             held_seen, held_checked, held_skipped);
    if ((held_seen == 0) || (held_checked == 0)) begin
      $error("tx_next reads never answered both ways");
      errors++;
    end
    if (outstanding_ars != 0) begin
      $error("%0d reads outstanding at the end", outstanding_ars);
      errors++;
    end
    if (confirms_answered != confirms_sent) begin
      $error("%0d of %0d GI_CONFIRMs answered", confirms_answered, confirms_sent);
      errors++;
    end
    if (seen_not_ready != model_not_ready) begin
      $error("%0d frames counted as dropped for a stopped QP, model %0d", seen_not_ready,
             model_not_ready);
      errors++;
    end
    if ((seen_data != model_data) || (seen_retx != model_retx) || (seen_ack != model_ack) ||
        (seen_drop != model_drop)) begin
      $error("counters data %0d retx %0d ack %0d dropped %0d, model %0d %0d %0d %0d", seen_data,
             seen_retx, seen_ack, seen_drop, model_data, model_retx, model_ack, model_drop);
      errors++;
    end
    $display("totals: %0d new data, %0d resends, %0d ACK frames, %0d dropped resends, %0d frames of stopped QPs dropped, %0d GI_CONFIRMs answered, %0d cycles",
             model_data, model_retx, model_ack, model_drop, model_not_ready, confirms_answered,
             cycle);
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
