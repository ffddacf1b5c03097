// Unit testbench of the host interface
`timescale 1ns / 1ps

module tb_host;
  import nv_pkg::*;

  // CONFIGURATION
  localparam int NQP = 64;
  localparam int NCQ = 8;
  localparam int SLOTS = 16;
  localparam int NUM_UNITS = 5;
  localparam longint unsigned WATCHDOG_CYCLES = 400_000;
  localparam nv_cfg_t TB_CFG = '{
      num_qp: NQP,
      num_cq: NCQ,
      ev_entries: 16384,
      ev_reserved: 64,
      ev_cap_default: 1024,
      wqe_slots: SLOTS,
      window: 256,
      max_reads: 32,
      retx_slots: 2,
      rx_fifo_beats: 128
  };

  // Register map of the interface document
  localparam bit [15:0] A_ID = 16'h000;
  localparam bit [15:0] A_STATUS = 16'h004;
  localparam bit [15:0] A_TIMER_DIV = 16'h028;
  localparam bit [15:0] A_QP_SQ_BASE_LO = 16'h100;
  localparam bit [15:0] A_QP_SQ_BASE_HI = 16'h104;
  localparam bit [15:0] A_QP_RQ_BASE_LO = 16'h108;
  localparam bit [15:0] A_QP_RQ_BASE_HI = 16'h10C;
  localparam bit [15:0] A_QP_RING_LOG = 16'h110;
  localparam bit [15:0] A_QP_PEER_QPN = 16'h114;
  localparam bit [15:0] A_QP_PEER_IP = 16'h118;
  localparam bit [15:0] A_QP_MTU_LOG = 16'h11C;
  localparam bit [15:0] A_QP_SQ_PSN = 16'h120;
  localparam bit [15:0] A_QP_RQ_PSN = 16'h124;
  localparam bit [15:0] A_QP_CQ = 16'h128;
  localparam bit [15:0] A_QP_CMD = 16'h12C;
  localparam bit [15:0] A_QP_CMD_STATUS = 16'h130;
  localparam bit [15:0] A_QP_STAT_SEL = 16'h134;
  localparam bit [15:0] A_QP_STAT = 16'h138;
  localparam bit [15:0] A_CQ_BASE_LO = 16'h180;
  localparam bit [15:0] A_CQ_BASE_HI = 16'h184;
  localparam bit [15:0] A_CQ_LOG = 16'h188;
  localparam bit [15:0] A_CQ_CMD = 16'h18C;
  localparam bit [15:0] A_CQ_STAT_SEL = 16'h190;
  localparam bit [15:0] A_CQ_STAT = 16'h194;
  localparam bit [15:0] A_CQ_ERR_INDEX = 16'h198;
  localparam bit [15:0] A_SQ_DOORBELL = 16'h200;
  localparam bit [15:0] A_RQ_DOORBELL = 16'h204;
  localparam bit [15:0] A_CQ_DOORBELL = 16'h208;
  localparam bit [15:0] A_COUNTERS = 16'h400;

  localparam bit [1:0] OKAY = 2'b00;
  localparam bit [1:0] SLVERR = 2'b10;
  localparam int ST_OK_I = 0;
  localparam int ST_LENERR_I = 1;
  localparam int ST_RETRY_I = 2;
  localparam int ST_DMA_I = 3;
  localparam int ST_FLUSHED_I = 4;
  localparam int Q_RESET = 0;
  localparam int Q_READY = 1;
  localparam int Q_DRAINING = 2;
  localparam int Q_ERROR = 3;

  // Host memory layout of the test
  localparam longint unsigned CQ_REGION = 64'h1_0000_0000;
  localparam longint unsigned SQ_REGION = 64'h2_0000_0000;
  localparam longint unsigned RQ_REGION = 64'h3_0000_0000;
  localparam longint unsigned BAD_REGION = 64'h5_0000_0000;
  localparam longint unsigned GEN_REGION = 64'h7_0000_0000;
  localparam longint unsigned PL_REGION = 64'h7_1000_0000;
  localparam longint unsigned RING_STRIDE = 64'h40_0000;

  // CLOCK AND RESET
  logic            clk = 1'b0;
  logic            rst_n = 1'b1;
  longint unsigned cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // DUT PORTS
  nv_csr_cfg_t                  csr;
  logic         [NUM_UNITS-1:0] unit_init_done;
  logic                         init_done;
  nv_cnt_vec_t                  unit_cnt;
  logic                         tx_not_ready;
  logic                         s_axil_awvalid;
  logic                         s_axil_awready;
  logic         [         15:0] s_axil_awaddr;
  logic                         s_axil_wvalid;
  logic                         s_axil_wready;
  logic         [         31:0] s_axil_wdata;
  logic         [          3:0] s_axil_wstrb;
  logic                         s_axil_bvalid;
  logic                         s_axil_bready;
  logic         [          1:0] s_axil_bresp;
  logic                         s_axil_arvalid;
  logic                         s_axil_arready;
  logic         [         15:0] s_axil_araddr;
  logic                         s_axil_rvalid;
  logic                         s_axil_rready;
  logic         [         31:0] s_axil_rdata;
  logic         [          1:0] s_axil_rresp;
  logic                         qps_rd_valid;
  qpn_t                         qps_rd_qpn;
  logic                         qps_rd_ready;
  logic                         host_ev_valid;
  logic                         host_ev_ready;
  nv_event_t                    host_ev;
  logic                         sq_fill_valid;
  nv_sq_fill_t                  sq_fill;
  logic                         rq_fill_valid;
  nv_rq_fill_t                  rq_fill;
  logic                         tmpl_wr_valid;
  nv_tmpl_wr_t                  tmpl_wr;
  logic                         rcv_init_valid;
  nv_rcv_init_t                 rcv_init;
  logic                         cq_req_valid;
  logic                         cq_req_ready;
  nv_cq_req_t                   cq_req;
  logic                         rcq_req_valid;
  logic                         rcq_req_ready;
  nv_rcq_req_t                  rcq_req;
  logic                         flush_done_valid;
  qpn_t                         flush_done_qpn;
  logic                         gen_dma_err_valid;
  nv_dma_err_t                  gen_dma_err;
  logic                         fence_req;
  logic                         pl_fence_done;
  logic                         gen_fence_done;
  logic                         gen_ar_valid;
  logic                         gen_ar_ready;
  nv_axi_a_t                    gen_ar;
  logic                         gen_r_valid;
  logic                         gen_r_ready;
  nv_axi_r_t                    gen_r;
  logic                         pl_aw_valid;
  logic                         pl_aw_ready;
  nv_axi_a_t                    pl_aw;
  logic                         pl_w_valid;
  logic                         pl_w_ready;
  nv_axi_w_t                    pl_w;
  logic                         pl_b_valid;
  logic                         pl_b_ready;
  nv_axi_b_t                    pl_b;
  logic                         m_axi_awvalid;
  logic                         m_axi_awready;
  logic         [ AXI_ID_W-1:0] m_axi_awid;
  logic         [   ADDR_W-1:0] m_axi_awaddr;
  logic         [          7:0] m_axi_awlen;
  logic         [          2:0] m_axi_awsize;
  logic         [          1:0] m_axi_awburst;
  logic                         m_axi_wvalid;
  logic                         m_axi_wready;
  logic         [   DATA_W-1:0] m_axi_wdata;
  logic         [   KEEP_W-1:0] m_axi_wstrb;
  logic                         m_axi_wlast;
  logic                         m_axi_bvalid;
  logic                         m_axi_bready;
  logic         [ AXI_ID_W-1:0] m_axi_bid;
  logic         [          1:0] m_axi_bresp;
  logic                         m_axi_arvalid;
  logic                         m_axi_arready;
  logic         [ AXI_ID_W-1:0] m_axi_arid;
  logic         [   ADDR_W-1:0] m_axi_araddr;
  logic         [          7:0] m_axi_arlen;
  logic         [          2:0] m_axi_arsize;
  logic         [          1:0] m_axi_arburst;
  logic                         m_axi_rvalid;
  logic                         m_axi_rready;
  logic         [ AXI_ID_W-1:0] m_axi_rid;
  logic         [   DATA_W-1:0] m_axi_rdata;
  logic         [          1:0] m_axi_rresp;
  logic                         m_axi_rlast;

  nv_host_if #(
      .CFG      (TB_CFG),
      .NUM_UNITS(NUM_UNITS)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .csr              (csr),
      .unit_init_done   (unit_init_done),
      .init_done        (init_done),
      .unit_cnt         (unit_cnt),
      .cnt_tx_not_ready (tx_not_ready),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .qps_rd_valid     (qps_rd_valid),
      .qps_rd_qpn       (qps_rd_qpn),
      .qps_rd_ready     (qps_rd_ready),
      .host_ev_valid    (host_ev_valid),
      .host_ev_ready    (host_ev_ready),
      .host_ev          (host_ev),
      .sq_fill_valid    (sq_fill_valid),
      .sq_fill          (sq_fill),
      .rq_fill_valid    (rq_fill_valid),
      .rq_fill          (rq_fill),
      .tmpl_wr_valid    (tmpl_wr_valid),
      .tmpl_wr          (tmpl_wr),
      .rcv_init_valid   (rcv_init_valid),
      .rcv_init         (rcv_init),
      .cq_req_valid     (cq_req_valid),
      .cq_req_ready     (cq_req_ready),
      .cq_req           (cq_req),
      .rcq_req_valid    (rcq_req_valid),
      .rcq_req_ready    (rcq_req_ready),
      .rcq_req          (rcq_req),
      .flush_done_valid (flush_done_valid),
      .flush_done_qpn   (flush_done_qpn),
      .gen_dma_err_valid(gen_dma_err_valid),
      .gen_dma_err      (gen_dma_err),
      .fence_req        (fence_req),
      .pl_fence_done    (pl_fence_done),
      .gen_fence_done   (gen_fence_done),
      .gen_ar_valid     (gen_ar_valid),
      .gen_ar_ready     (gen_ar_ready),
      .gen_ar           (gen_ar),
      .gen_r_valid      (gen_r_valid),
      .gen_r_ready      (gen_r_ready),
      .gen_r            (gen_r),
      .pl_aw_valid      (pl_aw_valid),
      .pl_aw_ready      (pl_aw_ready),
      .pl_aw            (pl_aw),
      .pl_w_valid       (pl_w_valid),
      .pl_w_ready       (pl_w_ready),
      .pl_w             (pl_w),
      .pl_b_valid       (pl_b_valid),
      .pl_b_ready       (pl_b_ready),
      .pl_b             (pl_b),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_arvalid    (m_axi_arvalid),
      .m_axi_arready    (m_axi_arready),
      .m_axi_arid       (m_axi_arid),
      .m_axi_araddr     (m_axi_araddr),
      .m_axi_arlen      (m_axi_arlen),
      .m_axi_arsize     (m_axi_arsize),
      .m_axi_arburst    (m_axi_arburst),
      .m_axi_rvalid     (m_axi_rvalid),
      .m_axi_rready     (m_axi_rready),
      .m_axi_rid        (m_axi_rid),
      .m_axi_rdata      (m_axi_rdata),
      .m_axi_rresp      (m_axi_rresp),
      .m_axi_rlast      (m_axi_rlast)
  );

  tb_host_mem #(
      .ID_W(AXI_ID_W)
  ) mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast)
  );

  // ==========================================================================
  // REFERENCE MODEL
  // ==========================================================================
  typedef struct {
    int              idx;
    longint unsigned wr_id;
    longint unsigned addr;
    int unsigned     len;
  } wqe_t;

  typedef struct {
    int              idx;
    longint unsigned wr_id;
    int unsigned     bytes;
    int              status;
    bit              drained;  // written by a drain, which reads wr_id back from the ring
  } cpl_t;

  // Software view of each QP
  int qp_state[NQP];
  int qp_cause[NQP];
  longint unsigned sq_base[NQP];
  longint unsigned rq_base[NQP];
  int sq_log[NQP];
  int rq_log[NQP];
  int scq[NQP];
  int rcq[NQP];
  int mtu_log[NQP];
  int sq_pi[NQP];
  int rq_pi[NQP];
  int sq_polled[NQP];
  int rq_polled[NQP];
  wqe_t sq_posted[NQP][$];  // posted and not yet given a completion
  bit sq_bad[NQP];  // every read of the SQ ring fails
  int send_fail_idx[NQP];  // the drain's wr_id read of this send index fails, or -1
  int send_rewrite_idx[NQP];  // the completion write of this send index fails once, or -1
  bit sq_noted[NQP];  // a send completion of this open carries DMA_ERROR
  wqe_t rq_posted[NQP][$];
  cpl_t exp_send[NQP][$];  // completions owed, in ring order
  cpl_t exp_recv[NQP][$];
  longint unsigned exp_tmpl_ip[NQP];
  int exp_tmpl_qpn[NQP];
  int exp_sq_psn[NQP];
  int exp_rq_psn[NQP];

  // Completion rings
  longint unsigned cq_base[NCQ];
  int cq_log[NCQ];
  int cq_ci[NCQ];  // entries polled, free running
  bit cq_live[NCQ];

  // Counters
  longint unsigned exp_cnt[NUM_CNT];
  int cqe_by_status[8];
  bit pulse_enable;

  function automatic int mask16(int value);
    return value & 16'hFFFF;
  endfunction

  function automatic void model_reset();
    for (int q = 0; q < NQP; q++) begin
      qp_state[q]  = Q_RESET;
      qp_cause[q]  = 0;
      sq_pi[q]     = 0;
      rq_pi[q]     = 0;
      sq_polled[q] = 0;
      rq_polled[q] = 0;
      sq_bad[q] = 1'b0;
      send_fail_idx[q] = -1;
      send_rewrite_idx[q] = -1;
      sq_noted[q] = 1'b0;
      sq_posted[q].delete();
      rq_posted[q].delete();
      exp_send[q].delete();
      exp_recv[q].delete();
    end
    for (int c = 0; c < NCQ; c++) begin
      cq_ci[c]   = 0;
      cq_live[c] = 1'b0;
    end
    for (int i = 0; i < NUM_CNT; i++) exp_cnt[i] = 0;
  endfunction

  function automatic void expect_send(int q, wqe_t w, int status, bit drained = 1'b0);
    cpl_t c;
    c.idx     = w.idx;
    c.wr_id   = w.wr_id;
    c.bytes   = w.len;
    c.status  = status;
    c.drained = drained;
    exp_send[q].push_back(c);
  endfunction

  function automatic void expect_recv(int q, wqe_t w, int unsigned bytes, int status,
                                      bit drained = 1'b0);
    cpl_t c;
    c.idx     = w.idx;
    c.wr_id   = w.wr_id;
    c.bytes   = bytes;
    c.status  = status;
    c.drained = drained;
    exp_recv[q].push_back(c);
  endfunction

  // Remaining work of a drained QP: the cause for the oldest send, FLUSHED for the rest. The
  // cause is left out when a send completion of the QP already carried the error.
  function automatic void expect_drain(int q);
    bit first = !sq_noted[q];
    while (sq_posted[q].size() != 0) begin
      automatic wqe_t w = sq_posted[q].pop_front();
      expect_send(q, w, (first && qp_cause[q] != 0) ? qp_cause[q] : ST_FLUSHED_I, 1'b1);
      first = 1'b0;
    end
    while (rq_posted[q].size() != 0) begin
      automatic wqe_t w = rq_posted[q].pop_front();
      expect_recv(q, w, 0, ST_FLUSHED_I, 1'b1);
    end
  endfunction

  // ==========================================================================
  // AXI4-LITE DRIVER
  // ==========================================================================
  int axil_delay_pct = 30;

  task automatic axil_write(input bit [15:0] addr, input bit [31:0] data, output bit [1:0] resp,
                            input bit back_to_back = 1'b0);
    int aw_wait;
    int w_wait;
    aw_wait = back_to_back ? 0 : (($urandom_range(99) < axil_delay_pct) ? $urandom_range(3) : 0);
    w_wait  = back_to_back ? 0 : (($urandom_range(99) < axil_delay_pct) ? $urandom_range(3) : 0);
    fork
      begin
        repeat (aw_wait) @(posedge clk);
        s_axil_awvalid <= 1'b1;
        s_axil_awaddr  <= addr;
        @(posedge clk);
        while (!s_axil_awready) @(posedge clk);
        s_axil_awvalid <= 1'b0;
      end
      begin
        repeat (w_wait) @(posedge clk);
        s_axil_wvalid <= 1'b1;
        s_axil_wdata  <= data;
        s_axil_wstrb  <= 4'($urandom);
        @(posedge clk);
        while (!s_axil_wready) @(posedge clk);
        s_axil_wvalid <= 1'b0;
      end
    join
    s_axil_bready <= back_to_back ? 1'b1 : ($urandom_range(99) >= axil_delay_pct);
    @(posedge clk);
    while (!(s_axil_bvalid && s_axil_bready)) begin
      s_axil_bready <= back_to_back ? 1'b1 : ($urandom_range(99) >= axil_delay_pct);
      @(posedge clk);
    end
    resp = s_axil_bresp;
    s_axil_bready <= 1'b0;
  endtask

  task automatic axil_read(input bit [15:0] addr, output bit [31:0] data, output bit [1:0] resp);
    if ($urandom_range(99) < axil_delay_pct) repeat ($urandom_range(3)) @(posedge clk);
    s_axil_arvalid <= 1'b1;
    s_axil_araddr  <= addr;
    @(posedge clk);
    while (!s_axil_arready) @(posedge clk);
    s_axil_arvalid <= 1'b0;
    s_axil_rready  <= ($urandom_range(99) >= axil_delay_pct);
    @(posedge clk);
    while (!(s_axil_rvalid && s_axil_rready)) begin
      s_axil_rready <= ($urandom_range(99) >= axil_delay_pct);
      @(posedge clk);
    end
    data = s_axil_rdata;
    resp = s_axil_rresp;
    s_axil_rready <= 1'b0;
  endtask

  task automatic wr(input bit [15:0] addr, input bit [31:0] data);
    bit [1:0] resp;
    axil_write(addr, data, resp);
    if (resp != OKAY) $error("write %h: response %0d", addr, resp);
  endtask

  task automatic rd(input bit [15:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    axil_read(addr, data, resp);
    if (resp != OKAY) $error("read %h: response %0d", addr, resp);
  endtask

  task automatic rd_check(input bit [15:0] addr, input bit [31:0] expected, input string what);
    bit [31:0] data;
    rd(addr, data);
    if (data !== expected) $error("%s: read %h gave %h, expected %h", what, addr, data, expected);
  endtask

  // ==========================================================================
  // HOST OPERATIONS
  // ==========================================================================
  task automatic cq_setup(input int cq, input int log2);
    cq_base[cq] = CQ_REGION + longint'(cq) * RING_STRIDE;
    cq_log[cq]  = log2;
    cq_ci[cq]   = 0;
    cq_live[cq] = 1'b1;
    for (int i = 0; i < (32 << log2); i += 8) mem.poke(cq_base[cq] + i, 0, 8);
    wr(A_CQ_BASE_LO, cq_base[cq][31:0]);
    wr(A_CQ_BASE_HI, cq_base[cq][63:32]);
    wr(A_CQ_LOG, log2);
    wr(A_CQ_CMD, cq);
  endtask

  task automatic write_setup(input int q, input int sqlog, input int rqlog, input int send_cq,
                             input int recv_cq, input int mtu, input longint unsigned sqb,
                             input longint unsigned rqb);
    sq_base[q]      = sqb;
    rq_base[q]      = rqb;
    sq_log[q]       = sqlog;
    rq_log[q]       = rqlog;
    scq[q]          = send_cq;
    rcq[q]          = recv_cq;
    mtu_log[q]      = mtu;
    exp_tmpl_qpn[q] = $urandom_range(24'hFFFFFF);
    exp_tmpl_ip[q]  = $urandom;
    exp_sq_psn[q]   = $urandom_range(24'hFFFFFF);
    exp_rq_psn[q]   = $urandom_range(24'hFFFFFF);
    wr(A_QP_SQ_BASE_LO, sqb[31:0]);
    wr(A_QP_SQ_BASE_HI, sqb[63:32]);
    wr(A_QP_RQ_BASE_LO, rqb[31:0]);
    wr(A_QP_RQ_BASE_HI, rqb[63:32]);
    wr(A_QP_RING_LOG, (rqlog << 8) | sqlog);
    wr(A_QP_PEER_QPN, exp_tmpl_qpn[q]);
    wr(A_QP_PEER_IP, exp_tmpl_ip[q]);
    wr(A_QP_MTU_LOG, mtu);
    wr(A_QP_SQ_PSN, exp_sq_psn[q]);
    wr(A_QP_RQ_PSN, exp_rq_psn[q]);
    wr(A_QP_CQ, (recv_cq << 16) | send_cq);
  endtask

  // Issue QP_CMD and check QP_CMD_STATUS against the expected outcome
  task automatic qp_cmd(input int q, input int command, input bit expect_ok);
    bit [31:0] status;
    wr(A_QP_CMD, (command << 28) | q);
    rd(A_QP_CMD_STATUS, status);
    if (status != (expect_ok ? 32'h1 : 32'h2)) begin
      $error("QP_CMD %0d on QP %0d: status %h, expected %s", command, q, status,
             expect_ok ? "accepted" : "refused");
    end
    if (!expect_ok) exp_cnt[CNT_HI_CMD_REFUSED]++;
  endtask

  task automatic qp_open(input int q, input int sqlog = 6, input int rqlog = 6,
                         input int send_cq = 0, input int recv_cq = 1, input int mtu = 12);
    write_setup(q, sqlog, rqlog, send_cq, recv_cq, mtu, SQ_REGION + longint'(q) * RING_STRIDE,
                RQ_REGION + longint'(q) * RING_STRIDE);
    sq_pi[q]     = 0;
    rq_pi[q]     = 0;
    sq_polled[q] = 0;
    rq_polled[q] = 0;
    qp_cause[q]  = 0;
    qp_state[q]  = Q_READY;
    sq_noted[q]  = 1'b0;
    qp_cmd(q, 1, 1'b1);
  endtask

  task automatic qp_stat(input int q, output int state, output int cause);
    bit [31:0] value;
    wr(A_QP_STAT_SEL, q);
    rd(A_QP_STAT, value);
    state = value[1:0];
    cause = value[6:4];
    if (value & ~32'h73) $error("QP_STAT %h sets undefined bits", value);
  endtask

  task automatic expect_state(input int q, input int state, input int cause);
    int s;
    int c;
    qp_stat(q, s, c);
    if (s != state || c != cause) begin
      $error("QP %0d: state %0d cause %0d, expected %0d cause %0d", q, s, c, state, cause);
    end
  endtask

  task automatic wait_state(input int q, input int state, input int cause);
    int s;
    int c;
    int tries = 0;
    do begin
      repeat (20) @(posedge clk);
      qp_stat(q, s, c);
      poll_all();
      tries++;
    end while (s != state && tries < 400);
    if (s != state || c != cause) begin
      $error("QP %0d: state %0d cause %0d, expected %0d cause %0d", q, s, c, state, cause);
    end
    qp_state[q] = state;
  endtask

  // Software-side entry and doorbell; the doorbell may be expected to be ignored
  function automatic wqe_t make_wqe(int idx, longint unsigned base, int log2, bit long_ok);
    wqe_t w;
    longint unsigned at;
    w.idx = idx;
    w.wr_id = {$urandom, $urandom};
    w.addr = {$urandom, $urandom};
    w.len = (long_ok && $urandom_range(9) == 0) ? (32'h0100_0000 + $urandom_range(1000)) :
        $urandom_range(70000);
    at = base + 64 * (longint'(idx) % (1 << log2));
    mem.poke(at, w.wr_id, 8);
    mem.poke(at + 8, w.addr, 8);
    mem.poke(at + 16, w.len, 4);
    mem.poke(at + 20, {$urandom, $urandom}, 8);
    return w;
  endfunction

  task automatic post_send(input int q, input int count = 1, input bit back_to_back = 1'b0);
    bit [1:0] resp;
    for (int i = 0; i < count; i++) begin
      automatic wqe_t w = make_wqe(sq_pi[q], sq_base[q], sq_log[q], 1'b1);
      sq_posted[q].push_back(w);
      sq_pi[q] = mask16(sq_pi[q] + 1);
    end
    axil_write(A_SQ_DOORBELL, (q << 16) | sq_pi[q], resp, back_to_back);
    if (resp != OKAY) $error("SQ_DOORBELL response %0d", resp);
  endtask

  task automatic post_recv(input int q, input int count = 1);
    for (int i = 0; i < count; i++) begin
      automatic wqe_t w = make_wqe(rq_pi[q], rq_base[q], rq_log[q], 1'b0);
      rq_posted[q].push_back(w);
      rq_pi[q] = mask16(rq_pi[q] + 1);
    end
    wr(A_RQ_DOORBELL, (q << 16) | rq_pi[q]);
  endtask

  task automatic bad_doorbell(input bit [15:0] addr, input int q, input int pi);
    wr(addr, (q << 16) | (pi & 16'hFFFF));
    exp_cnt[CNT_HI_DB_IGNORED]++;
  endtask

  function automatic int send_room(int q);
    return (1 << sq_log[q]) - mask16(sq_pi[q] - sq_polled[q]);
  endfunction

  function automatic int recv_room(int q);
    return (1 << rq_log[q]) - mask16(rq_pi[q] - rq_polled[q]);
  endfunction

  // Poll one CQ and check every new entry against the owed completions
  task automatic poll_cq(input int cq);
    int polled = 0;
    forever begin
      automatic longint unsigned at = cq_base[cq] + 32 * (cq_ci[cq] % (1 << cq_log[cq]));
      automatic bit phase = ((cq_ci[cq] >> cq_log[cq]) & 1) == 0;
      automatic logic [7:0] last = mem.peek8(at + 31);
      if (last[0] != phase) break;
      check_cqe(cq, at);
      cq_ci[cq]++;
      polled++;
    end
    if (polled != 0) wr(A_CQ_DOORBELL, (cq << 16) | mask16(cq_ci[cq]));
  endtask

  task automatic check_cqe(input int cq, input longint unsigned at);
    longint unsigned wr_id = mem.peek(at, 8);
    int unsigned bytes = mem.peek(at + 8, 4);
    int idx = mem.peek(at + 12, 2);
    int q = mem.peek(at + 14, 2);
    int status = mem.peek(at + 16, 1);
    int flags = mem.peek(at + 17, 1);
    bit recv = flags[0];
    cpl_t c;
    if (flags & 8'hFE) $error("CQE at %h: flags %h", at, flags);
    for (int i = 18; i < 31; i++) begin
      if (mem.peek8(at + i) != 0) $error("CQE at %h: byte %0d not zero", at, i);
    end
    if (mem.peek8(at + 31) & 8'hFE) $error("CQE at %h: byte 31 %h", at, mem.peek8(at + 31));
    if (q >= NQP) begin
      $error("CQE at %h: QPN %0d", at, q);
      return;
    end
    if ((recv ? rcq[q] : scq[q]) != cq) $error("CQE of QP %0d in CQ %0d", q, cq);
    if (recv ? exp_recv[q].size() == 0 : exp_send[q].size() == 0) begin
      $error("CQE at %h: unexpected %s completion for QP %0d index %0d status %0d", at,
             recv ? "receive" : "send", q, idx, status);
      return;
    end
    c = recv ? exp_recv[q].pop_front() : exp_send[q].pop_front();
    // Only a drain reads wr_id back. A failed read leaves wr_id and the send length at zero
    // and the status as the drain gave it.
    if (!recv && c.drained && (sq_bad[q] || c.idx == send_fail_idx[q])) begin
      c.wr_id  = 0;
      c.bytes  = 0;
      if (c.idx == send_fail_idx[q]) send_fail_idx[q] = -1;
    end
    // A failed completion write is written again with DMA_ERROR
    if (!recv && c.idx == send_rewrite_idx[q]) begin
      c.status = ST_DMA_I;
      send_rewrite_idx[q] = -1;
    end
    cqe_by_status[status%8]++;
    if (c.idx != idx || c.wr_id != wr_id || c.bytes != bytes || c.status != status) begin
      $error("QP %0d %s CQE: idx %0d wr_id %h bytes %0d status %0d, expected %0d %h %0d %0d", q,
             recv ? "receive" : "send", idx, wr_id, bytes, status, c.idx, c.wr_id, c.bytes,
             c.status);
    end
    if (recv) rq_polled[q] = mask16(rq_polled[q] + 1);
    else sq_polled[q] = mask16(sq_polled[q] + 1);
  endtask

  task automatic poll_all();
    for (int c = 0; c < NCQ; c++) begin
      if (cq_live[c]) poll_cq(c);
    end
  endtask

  function automatic int owed();
    int total = 0;
    for (int q = 0; q < NQP; q++) total += exp_send[q].size() + exp_recv[q].size();
    return total;
  endfunction

  // Poll until every owed completion has arrived
  task automatic poll_until_done(input int limit = 20000);
    int waited = 0;
    while (owed() != 0 && waited < limit) begin
      repeat (10) @(posedge clk);
      waited += 10;
      poll_all();
    end
    if (owed() != 0) begin
      for (int q = 0; q < NQP; q++) begin
        if (exp_send[q].size() || exp_recv[q].size()) begin
          $error("QP %0d still owed %0d send and %0d receive completions", q, exp_send[q].size(),
                 exp_recv[q].size());
        end
      end
    end
  endtask

  // ==========================================================================
  // PIPELINE, PLACEMENT AND GENERATOR MODELS
  // ==========================================================================
  // Event sink and pipeline model
  int              ev_ready_pct = 70;
  int              send_done_pct = 20;
  bit              ctx_ready           [NQP];
  bit              ctx_seen_open       [NQP];
  int              next_sq             [NQP];
  wqe_t            delivered           [NQP] [    $];  // SEND_WQE taken, not yet completed
  nv_cq_req_t      cq_q                [  $];
  longint unsigned mark_due            [NQP];
  longint unsigned flush_due           [NQP];
  longint unsigned open_due            [NQP];
  int              fatal_req           [  $];
  int              max_in_cache;
  int              open_delay_max = 30;
  int              flush_delay_min = 1;

  // SQ cache model of the generator
  longint unsigned sqc_addr            [NQP] [SLOTS];
  int unsigned     sqc_len             [NQP] [SLOTS];

  function automatic wqe_t posted_send(int q, int idx, output bit found);
    found = 1'b0;
    for (int i = 0; i < sq_posted[q].size(); i++) begin
      if (sq_posted[q][i].idx == idx) begin
        found = 1'b1;
        return sq_posted[q][i];
      end
    end
    return sq_posted[q][0];
  endfunction

  // CR_SEND_DONE for the oldest k sends taken by the pipeline
  function automatic void send_done(int q, int k);
    automatic nv_cq_req_t r = '0;
    r.kind = CR_SEND_DONE;
    r.qpn  = q;
    for (int i = 0; i < k; i++) begin
      automatic wqe_t w = delivered[q].pop_front();
      automatic wqe_t p = sq_posted[q].pop_front();
      if (p.idx != w.idx) $error("model: send %0d completed ahead of %0d", w.idx, p.idx);
      if (w.len > 32'h0100_0000) r.lenerr_mask[w.idx%SLOTS] = 1'b1;
      if (w.idx == send_rewrite_idx[q]) sq_noted[q] = 1'b1;
      expect_send(q, w, (w.len > 32'h0100_0000) ? ST_LENERR_I : ST_OK_I);
      r.upto_idx = idx_t'(w.idx + 1);
    end
    cq_q.push_back(r);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_ev_ready <= 1'b0;
      cq_q.delete();
      for (int q = 0; q < NQP; q++) begin
        ctx_ready[q]     = 1'b0;
        ctx_seen_open[q] = 1'b0;
        next_sq[q]       = 0;
        delivered[q].delete();
        mark_due[q]  = 0;
        flush_due[q] = 0;
        open_due[q]  = 0;
      end
    end else begin
      // The SQ cache write may land in the cycle its event is taken
      if (sq_fill_valid) begin
        sqc_addr[sq_fill.qpn][sq_fill.slot] = sq_fill.addr;
        sqc_len[sq_fill.qpn][sq_fill.slot]  = sq_fill.length;
      end

      // Events
      if (host_ev_valid && host_ev_ready) begin
        automatic int q = host_ev.qpn;
        if (host_ev.kind == EV_QP_CMD && host_ev.body.qp_cmd.op == QPC_OPEN) begin
          if (qp_state[q] != Q_READY) $error("QP_CMD open for QP %0d not opened", q);
          if (host_ev.body.qp_cmd.snd_psn != psn_t'(exp_sq_psn[q]) ||
              host_ev.body.qp_cmd.mtu_log != mtu_log_t'(mtu_log[q])) begin
            $error("QP_CMD open for QP %0d: psn %h mtu %0d", q, host_ev.body.qp_cmd.snd_psn,
                   host_ev.body.qp_cmd.mtu_log);
          end
          ctx_ready[q]     = 1'b1;
          ctx_seen_open[q] = 1'b1;
          next_sq[q]       = 0;
          delivered[q].delete();
          open_due[q] = cycle + $urandom_range(open_delay_max, 1);
        end else if (host_ev.kind == EV_QP_CMD && host_ev.body.qp_cmd.op == QPC_FLUSH) begin
          ctx_ready[q] = 1'b0;
          mark_due[q]  = cycle + $urandom_range(flush_delay_min + 40, flush_delay_min);
          flush_due[q] = cycle + $urandom_range(40, 1);
        end else if (host_ev.kind == EV_SEND_WQE) begin
          if (ctx_ready[q]) begin
            bit found;
            automatic wqe_t w = posted_send(q, host_ev.body.send_wqe.sq_idx, found);
            automatic int slot = host_ev.body.send_wqe.sq_idx % SLOTS;
            if (host_ev.body.send_wqe.sq_idx != idx_t'(next_sq[q])) begin
              $error("SEND_WQE QP %0d index %0d, expected %0d", q, host_ev.body.send_wqe.sq_idx,
                     next_sq[q]);
            end else if (!found) begin
              $error("SEND_WQE QP %0d index %0d not posted", q, next_sq[q]);
            end else begin
              if (host_ev.body.send_wqe.length != w.len) begin
                $error("SEND_WQE QP %0d index %0d length %0d, expected %0d", q, w.idx,
                       host_ev.body.send_wqe.length, w.len);
              end
              if (sqc_addr[q][slot] != w.addr || sqc_len[q][slot] != w.len) begin
                $error("SQ cache QP %0d slot %0d holds %h/%0d before SEND_WQE of %h/%0d", q, slot,
                       sqc_addr[q][slot], sqc_len[q][slot], w.addr, w.len);
              end
              delivered[q].push_back(w);
              if (delivered[q].size() > max_in_cache) max_in_cache = delivered[q].size();
              if (delivered[q].size() > SLOTS)
                $error("QP %0d: %0d sends in the cache", q, delivered[q].size());
            end
            next_sq[q] = mask16(next_sq[q] + 1);
          end
        end else begin
          $error("unexpected event kind %0d", host_ev.kind);
        end
      end
      host_ev_ready <= ($urandom_range(99) < ev_ready_pct);

      // Requests back to the host interface, in the order they are made
      for (int q = 0; q < NQP; q++) begin
        if (open_due[q] != 0 && open_due[q] <= cycle) begin
          automatic nv_cq_req_t r = '0;
          r.kind = CR_OPEN_DONE;
          r.qpn  = q;
          cq_q.push_back(r);
          open_due[q] = 0;
        end
        if (mark_due[q] != 0 && mark_due[q] <= cycle) begin
          automatic nv_cq_req_t r = '0;
          r.kind = CR_FLUSH_MARK;
          r.qpn  = q;
          cq_q.push_back(r);
          mark_due[q] = 0;
          delivered[q].delete();
          expect_drain(q);
        end
      end
      if (fatal_req.size() != 0) begin
        automatic int q = fatal_req.pop_front();
        automatic nv_cq_req_t r = '0;
        r.kind   = CR_FATAL;
        r.qpn    = q;
        r.status = ST_RETRY_EXCEEDED;
        cq_q.push_back(r);
      end
      if ($urandom_range(99) < send_done_pct) begin
        automatic int busy  [$];
        automatic int q = 0;
        for (int i = 0; i < NQP; i++)
        if (ctx_ready[i] && delivered[i].size() != 0) busy.push_back(i);
        if (busy.size() != 0) q = busy[$urandom_range(busy.size()-1)];
        if (ctx_ready[q] && delivered[q].size() != 0) begin
          send_done(q, $urandom_range(delivered[q].size(), 1));
        end
      end
    end
  end

  // Completion request driver
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_req_valid <= 1'b0;
      cq_req       <= '0;
    end else begin
      if ((!cq_req_valid || cq_req_ready) && cq_q.size() != 0 && $urandom_range(3) != 0) begin
        cq_req_valid <= 1'b1;
        cq_req       <= cq_q.pop_front();
      end else if (cq_req_valid && cq_req_ready) begin
        cq_req_valid <= 1'b0;
      end
    end
  end

  // Generator model: flush_done pulses, fence, template and cache writes
  int gen_err_q[$];  // payload read errors, one pulse a cycle
  int gen_fence_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_done_valid <= 1'b0;
      flush_done_qpn   <= '0;
      gen_fence_done   <= 1'b1;
      gen_fence_wait = 0;
      gen_dma_err_valid <= 1'b0;
      gen_dma_err       <= '0;
      gen_err_q.delete();
    end else begin
      flush_done_valid <= 1'b0;
      for (int q = 0; q < NQP; q++) begin
        if (flush_due[q] != 0 && flush_due[q] <= cycle) begin
          flush_done_valid <= 1'b1;
          flush_done_qpn   <= q;
          flush_due[q] = 0;
          break;
        end
      end
      if (fence_req) begin
        // A drain fences only after both flush acknowledgements for its QP
        for (int q = 0; q < NQP; q++) begin
          if (flush_due[q] != 0 || mark_due[q] != 0) $error("fence before QP %0d was flushed", q);
        end
        foreach (cq_q[i]) if (cq_q[i].kind == CR_FLUSH_MARK) $error("fence before CR_FLUSH_MARK");
        if (cq_req_valid && cq_req.kind == CR_FLUSH_MARK) $error("fence before CR_FLUSH_MARK");
        gen_fence_done <= 1'b0;
        gen_fence_wait = $urandom_range(25, 1);
      end else if (gen_fence_wait != 0) begin
        gen_fence_wait--;
        if (gen_fence_wait == 0) gen_fence_done <= 1'b1;
      end
      gen_dma_err_valid <= (gen_err_q.size() != 0);
      if (gen_err_q.size() != 0) gen_dma_err.qpn <= gen_err_q.pop_front();
      if (tmpl_wr_valid) begin
        automatic int q = tmpl_wr.qpn;
        if (tmpl_wr.peer_qpn != 24'(exp_tmpl_qpn[q]) || tmpl_wr.peer_ip != 32'(exp_tmpl_ip[q]) ||
            tmpl_wr.mtu_log != mtu_log_t'(mtu_log[q])) begin
          $error("tmpl_wr QP %0d: %h %h %0d", q, tmpl_wr.peer_qpn, tmpl_wr.peer_ip,
                 tmpl_wr.mtu_log);
        end
      end
    end
  end

  // Placement model: receive state, RQ cache, receive completions and fence
  int          rcq_pct = 20;
  int          rcq_valid_pct = 75;
  bit          pl_open                [NQP];
  int          next_rq                [NQP];
  wqe_t        fetched_rq             [NQP] [$];
  nv_rcq_req_t rcq_q                  [  $];
  bit          rcq_dma_error          [NQP];  // the next receive completion fails
  int          pl_fence_wait;
  int          pl_fence_delay;

  // Receive completion of the oldest cached entry. A write error closes placement's side.
  function automatic void recv_done(int q);
    nv_rcq_req_t r;
    automatic wqe_t w = fetched_rq[q].pop_front();
    automatic wqe_t p = rq_posted[q].pop_front();
    automatic int status = rcq_dma_error[q] ? ST_DMA_I :
        ($urandom_range(9) == 0) ? ST_LENERR_I : ST_OK_I;
    if (p.idx != w.idx) $error("model: receive %0d completed ahead of %0d", w.idx, p.idx);
    r.qpn    = q;
    r.rq_idx = w.idx;
    r.bytes  = $urandom_range(w.len);
    r.status = nv_status_e'(status);
    expect_recv(q, w, r.bytes, status);
    rcq_q.push_back(r);
    if (rcq_dma_error[q]) begin
      qp_cause[q] = ST_DMA_I;
      pl_open[q] = 1'b0;
      rcq_dma_error[q] = 1'b0;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcq_req_valid <= 1'b0;
      rcq_req       <= '0;
      pl_fence_done <= 1'b1;
      pl_fence_wait  = 0;
      pl_fence_delay = 0;
      rcq_q.delete();
      for (int q = 0; q < NQP; q++) begin
        pl_open[q] = 1'b0;
        next_rq[q] = 0;
        fetched_rq[q].delete();
      end
    end else begin
      if (rcv_init_valid) begin
        automatic int q = rcv_init.qpn;
        if (rcv_init.open) begin
          if (rcv_init.rcv_psn != psn_t'(exp_rq_psn[q]))
            $error("rcv_init QP %0d psn %h", q, rcv_init.rcv_psn);
          pl_open[q] = 1'b1;
          next_rq[q] = 0;
          fetched_rq[q].delete();
        end else begin
          pl_open[q] = 1'b0;
          fetched_rq[q].delete();
        end
      end
      if (rq_fill_valid && pl_open[rq_fill.qpn]) begin
        automatic int q = rq_fill.qpn;
        automatic bit found = 1'b0;
        if (rq_fill.rq_idx != idx_t'(next_rq[q]) || rq_fill.slot != slot_t'(rq_fill.rq_idx)) begin
          $error("rq_fill QP %0d index %0d slot %0d, expected index %0d", q, rq_fill.rq_idx,
                 rq_fill.slot, next_rq[q]);
        end
        for (int i = 0; i < rq_posted[q].size(); i++) begin
          if (rq_posted[q][i].idx == next_rq[q]) begin
            found = 1'b1;
            if (rq_posted[q][i].addr != rq_fill.addr || rq_posted[q][i].len != rq_fill.length)
              $error(
                  "rq_fill QP %0d index %0d: %h/%0d", q, next_rq[q], rq_fill.addr, rq_fill.length
              );
            fetched_rq[q].push_back(rq_posted[q][i]);
          end
        end
        if (!found) $error("rq_fill QP %0d index %0d not posted", q, next_rq[q]);
        if (fetched_rq[q].size() > SLOTS)
          $error("QP %0d: %0d receive entries cached", q, fetched_rq[q].size());
        next_rq[q] = mask16(next_rq[q] + 1);
      end

      if ($urandom_range(99) < rcq_pct) begin
        automatic int busy  [$];
        automatic int q = 0;
        for (int i = 0; i < NQP; i++)
        if (pl_open[i] && fetched_rq[i].size() != 0) busy.push_back(i);
        if (busy.size() != 0) q = busy[$urandom_range(busy.size()-1)];
        if (pl_open[q] && fetched_rq[q].size() != 0) recv_done(q);
      end

      if ((!rcq_req_valid || rcq_req_ready) && rcq_q.size() != 0 && $urandom_range(
              99
          ) < rcq_valid_pct) begin
        rcq_req_valid <= 1'b1;
        rcq_req       <= rcq_q.pop_front();
      end else if (rcq_req_valid && rcq_req_ready) begin
        rcq_req_valid <= 1'b0;
      end

      // The fence waits for every request made before it to be taken
      if (fence_req) begin
        pl_fence_done <= 1'b0;
        pl_fence_wait  = rcq_q.size() + (rcq_req_valid && !rcq_req_ready);
        pl_fence_delay = $urandom_range(20, 1);
      end else if (!pl_fence_done) begin
        if (rcq_req_valid && rcq_req_ready && pl_fence_wait != 0) pl_fence_wait--;
        if (pl_fence_wait == 0) begin
          if (pl_fence_delay == 0) pl_fence_done <= 1'b1;
          else pl_fence_delay--;
        end
      end
    end
  end

  // Payload traffic of the generator and placement through the arbiter
  int              gen_outstanding;
  longint unsigned gen_expect_addr [$];
  int              gen_expect_id   [$];
  int              gen_expect_beats[$];
  int              gen_beat;
  bit              payload_enable;
  int              pl_beats_left;
  int              pl_wait_b;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_ar_valid <= 1'b0;
      gen_ar       <= '0;
      gen_r_ready  <= 1'b1;
      gen_outstanding = 0;
      gen_beat = 0;
      gen_expect_addr.delete();
      gen_expect_id.delete();
      gen_expect_beats.delete();
      pl_aw_valid <= 1'b0;
      pl_w_valid  <= 1'b0;
      pl_b_ready  <= 1'b1;
      pl_aw       <= '0;
      pl_w        <= '0;
      pl_beats_left = 0;
      pl_wait_b = 0;
    end else begin
      if (gen_ar_valid && gen_ar_ready) gen_ar_valid <= 1'b0;
      if ((!gen_ar_valid || gen_ar_ready) && payload_enable && gen_outstanding < 4 &&
          $urandom_range(
              19
          ) == 0) begin
        automatic nv_axi_a_t a = '0;
        automatic int beats = $urandom_range(4, 1);
        a.id   = $urandom_range(3);
        a.addr = GEN_REGION + 4096 * $urandom_range(15) + 128 * $urandom_range(32 - beats);
        a.len  = beats - 1;
        gen_ar_valid <= 1'b1;
        gen_ar       <= a;
        gen_expect_addr.push_back(a.addr);
        gen_expect_id.push_back(a.id);
        gen_expect_beats.push_back(beats);
        gen_outstanding++;
      end
      if (gen_r_valid) begin
        // Reads return in issue order here because the memory answers in order
        if (gen_expect_addr.size() == 0) begin
          $error("generator read data with nothing outstanding");
        end else begin
          if (gen_r.id != axi_id_t'(gen_expect_id[0]))
            $error("generator read ID %0d, expected %0d", gen_r.id, gen_expect_id[0]);
          if (gen_r.data != mem.line(gen_expect_addr[0] + 128 * gen_beat))
            $error(
                "generator read data wrong at %h beat %0d id %0d: %h, expected %h",
                gen_expect_addr[0] + 128 * gen_beat,
                gen_beat,
                gen_r.id,
                gen_r.data[63:0],
                mem.line(
                    gen_expect_addr[0] + 128 * gen_beat
                ) >> 0
            );
          if (gen_r.last != (gen_beat == gen_expect_beats[0] - 1)) $error("generator rlast");
          if (gen_r.last) begin
            void'(gen_expect_addr.pop_front());
            void'(gen_expect_id.pop_front());
            void'(gen_expect_beats.pop_front());
            gen_outstanding--;
            gen_beat = 0;
          end else begin
            gen_beat++;
          end
        end
      end

      if (pl_aw_valid && pl_aw_ready) pl_aw_valid <= 1'b0;
      if (pl_w_valid && pl_w_ready) begin
        pl_beats_left--;
        if (pl_beats_left == 0) pl_w_valid <= 1'b0;
        else pl_w.last <= (pl_beats_left == 1);
      end
      if (pl_b_valid) begin
        if (pl_b.id != AXI_ID_PLACEMENT || pl_b.resp != AXI_OKAY)
          $error("placement B %0d/%0d", pl_b.id, pl_b.resp);
        pl_wait_b--;
      end
      if (!pl_aw_valid && !pl_w_valid && pl_beats_left == 0 && payload_enable &&
          pl_wait_b < 2 && $urandom_range(
              29
          ) == 0) begin
        automatic nv_axi_a_t a = '0;
        nv_axi_w_t w;
        automatic int beats = $urandom_range(2, 1);
        a.id   = AXI_ID_PLACEMENT;
        a.addr = PL_REGION + 128 * $urandom_range(30);
        a.len  = beats - 1;
        w.data = {32{$urandom}};
        w.strb = '1;
        w.last = (beats == 1);
        pl_aw_valid <= 1'b1;
        pl_aw       <= a;
        pl_w_valid  <= 1'b1;
        pl_w        <= w;
        pl_beats_left = beats;
        pl_wait_b++;
      end
    end
  end

  // Counter pulses of the other units
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unit_cnt     <= '0;
      tx_not_ready <= 1'b0;
    end else begin
      automatic nv_cnt_vec_t pulses = '0;
      automatic bit dropped = 1'b0;
      if (pulse_enable) begin
        for (int i = 0; i < NUM_CNT; i++) begin
          if ($urandom_range(15) == 0) begin
            pulses[i] = 1'b1;
            exp_cnt[i]++;
          end
        end
        // Frames dropped by the generator come on their own port
        if ($urandom_range(15) == 0) begin
          dropped = 1'b1;
          exp_cnt[CNT_TX_NOT_READY]++;
        end
      end
      unit_cnt     <= pulses;
      tx_not_ready <= dropped;
    end
  end

  // Parser lookups: answer one cycle later, ready only after the open has finished
  int parser_probe_qpn;
  bit parser_probe_pending;
  bit parser_seen_ready       [NQP];
  bit parser_may              [NQP];  // CR_OPEN_DONE taken and no flush since
  int parser_probe_focus = -1;
  int parser_sweep_qs[$];  // when not empty, one lookup a cycle, in turn over these QPs
  int parser_early[NQP];  // lookups answered after a reset and before init_done rose

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qps_rd_valid <= 1'b0;
      qps_rd_qpn   <= '0;
      parser_probe_pending = 1'b0;
      for (int q = 0; q < NQP; q++) parser_may[q] = 1'b0;
    end else begin
      if (parser_probe_pending) begin
        automatic int q = parser_probe_qpn;
        if (q < NQP) begin
          if (qps_rd_ready !== 1'b0 && !parser_may[q]) begin
            $error("parser sees QP %0d ready (%b) outside open-done and flush", q, qps_rd_ready);
          end
          if (qps_rd_ready === 1'b1) parser_seen_ready[q] = 1'b1;
          if (!init_done) parser_early[q]++;
        end else if (qps_rd_ready !== 1'b0) begin
          $error("parser sees QPN %0d ready (%b)", q, qps_rd_ready);
        end
      end
      parser_probe_pending = qps_rd_valid;
      parser_probe_qpn     = qps_rd_qpn;
      if (cq_req_valid && cq_req_ready && cq_req.kind == CR_OPEN_DONE && ctx_ready[cq_req.qpn]) begin
        parser_may[cq_req.qpn] = 1'b1;
      end
      if (host_ev_valid && host_ev_ready && host_ev.kind == EV_QP_CMD) begin
        parser_may[host_ev.qpn] = 1'b0;
      end
      if (parser_sweep_qs.size() != 0) begin
        qps_rd_valid <= 1'b1;
        qps_rd_qpn <= qpn_t'(parser_sweep_qs[cycle%parser_sweep_qs.size()]);
      end else begin
        qps_rd_valid <= ($urandom_range(3) == 0);
        qps_rd_qpn <= (parser_probe_focus >= 0 && $urandom_range(
            1
        )) ? parser_probe_focus : $urandom_range(
            NQP + 3
        );
      end
    end
  end

  // ==========================================================================
  // TESTS
  // ==========================================================================
  typedef struct {
    bit [15:0] addr;
    bit [31:0] reset;
    bit [31:0] mask;
  } rw_reg_t;

  rw_reg_t rw_regs[$];

  function automatic void add_rw(bit [15:0] addr, bit [31:0] reset, bit [31:0] mask);
    rw_reg_t r;
    r.addr  = addr;
    r.reset = reset;
    r.mask  = mask;
    rw_regs.push_back(r);
  endfunction

  function automatic void build_reg_table();
    rw_regs.delete();
    add_rw(16'h010, 32'h0, 32'hFFFF_FFFF);
    add_rw(16'h014, 32'h0, 32'h0000_FFFF);
    add_rw(16'h018, 32'h0, 32'hFFFF_FFFF);
    add_rw(16'h01C, 32'h0, 32'h0000_FFFF);
    add_rw(16'h020, 32'h0, 32'hFFFF_FFFF);
    add_rw(16'h024, 32'h4E56, 32'h0000_FFFF);
    add_rw(16'h028, 32'd320, 32'h0000_FFFF);
    add_rw(16'h02C, 32'd128, 32'h0000_FFFF);
    add_rw(16'h030, 32'd7, 32'h0000_000F);
    add_rw(16'h034, 32'd4, 32'h0000_00FF);
    add_rw(16'h038, 32'd3, 32'h0000_007F);
    add_rw(16'h03C, 32'd1024, 32'h0000_FFFF);
    add_rw(A_QP_SQ_BASE_LO, 0, 32'hFFFF_FFFF);
    add_rw(A_QP_SQ_BASE_HI, 0, 32'hFFFF_FFFF);
    add_rw(A_QP_RQ_BASE_LO, 0, 32'hFFFF_FFFF);
    add_rw(A_QP_RQ_BASE_HI, 0, 32'hFFFF_FFFF);
    add_rw(A_QP_RING_LOG, 0, 32'h0000_0F0F);
    add_rw(A_QP_PEER_QPN, 0, 32'h00FF_FFFF);
    add_rw(A_QP_PEER_IP, 0, 32'hFFFF_FFFF);
    add_rw(A_QP_MTU_LOG, 0, 32'h0000_000F);
    add_rw(A_QP_SQ_PSN, 0, 32'h00FF_FFFF);
    add_rw(A_QP_RQ_PSN, 0, 32'h00FF_FFFF);
    add_rw(A_QP_CQ, 0, 32'h00FF_00FF);
    add_rw(A_CQ_BASE_LO, 0, 32'hFFFF_FFFF);
    add_rw(A_CQ_BASE_HI, 0, 32'hFFFF_FFFF);
    add_rw(A_CQ_LOG, 0, 32'h0000_000F);
  endfunction

  task automatic check_csr_struct(input bit [31:0] value[int]);
    if (csr.local_mac != {value[16'h014][15:0], value[16'h010]})
      $error("csr.local_mac %h", csr.local_mac);
    if (csr.gw_mac != {value[16'h01C][15:0], value[16'h018]}) $error("csr.gw_mac %h", csr.gw_mac);
    if (csr.local_ip != value[16'h020]) $error("csr.local_ip %h", csr.local_ip);
    if (csr.udp_port != value[16'h024][15:0]) $error("csr.udp_port %h", csr.udp_port);
    if (csr.timer_div != value[16'h028][15:0]) $error("csr.timer_div %h", csr.timer_div);
    if (csr.timeout_base != value[16'h02C][15:0]) $error("csr.timeout_base %h", csr.timeout_base);
    if (csr.retry_limit != value[16'h030][3:0]) $error("csr.retry_limit %h", csr.retry_limit);
    if (csr.ack_coalesce != value[16'h034][7:0]) $error("csr.ack_coalesce %h", csr.ack_coalesce);
    if (csr.dup_thresh != value[16'h038][6:0]) $error("csr.dup_thresh %h", csr.dup_thresh);
    if (csr.qp_cap != value[16'h03C][15:0]) $error("csr.qp_cap %h", csr.qp_cap);
  endtask

  task automatic check_counters(input string when);
    bit [31:0] value;
    pulse_enable = 1'b0;
    repeat (3) @(posedge clk);
    for (int i = 0; i < NUM_CNT; i++) begin
      rd(A_COUNTERS + 4 * i, value);
      if (value != 32'(exp_cnt[i]))
        $error("%s: counter %0d is %0d, expected %0d", when, i, value, exp_cnt[i]);
    end
    pulse_enable = 1'b1;
  endtask

  // No ready of the register port or of the memory responses while rst_n is low
  int reset_edges_held;

  always @(posedge clk) begin
    if (rst_n === 1'b0) begin
      if ({s_axil_arready, s_axil_awready, s_axil_wready, m_axi_rready, m_axi_bready} !== '0) begin
        $error("ready in reset: arready %b awready %b wready %b rready %b bready %b",
               s_axil_arready, s_axil_awready, s_axil_wready, m_axi_rready, m_axi_bready);
      end
      if (s_axil_arvalid && s_axil_awvalid && s_axil_wvalid) reset_edges_held++;
    end
  end

  // Reset with a read of ID and a write of TIMER_DIV offered from its first cycle
  task automatic do_reset(input int cycles);
    s_axil_arvalid = 1'b1;
    s_axil_araddr = A_ID;
    s_axil_awvalid = 1'b1;
    s_axil_awaddr = A_TIMER_DIV;
    s_axil_wvalid = 1'b1;
    s_axil_wdata = 32'h0000_1234;
    s_axil_bready = 1'b0;
    s_axil_rready = 1'b0;
    reset_edges_held = 0;
    @(negedge clk);
    rst_n = 1'b0;
    unit_init_done = '0;
    repeat (cycles) @(negedge clk);
    model_reset();
  endtask

  // The accesses held through reset are taken at the second clock edge after it and answered
  task automatic release_with_access();
    int edges = 0;
    bit read_taken = 1'b0;
    bit write_taken = 1'b0;
    if (reset_edges_held < 3) $error("accesses held for %0d reset edges", reset_edges_held);
    rst_n = 1'b1;
    while (!(read_taken && write_taken) && edges < 8) begin
      @(posedge clk);
      edges++;
      if (s_axil_arvalid && s_axil_arready) begin
        if (edges != 2) $error("ID read taken at edge %0d after reset, expected 2", edges);
        read_taken = 1'b1;
        s_axil_arvalid <= 1'b0;
      end
      if (s_axil_awvalid && s_axil_awready && s_axil_wvalid && s_axil_wready) begin
        if (edges != 2) $error("TIMER_DIV write taken at edge %0d after reset, expected 2", edges);
        write_taken = 1'b1;
        s_axil_awvalid <= 1'b0;
        s_axil_wvalid  <= 1'b0;
      end
    end
    if (!read_taken || !write_taken) begin
      $error("accesses held through reset not taken within %0d edges", edges);
      s_axil_arvalid <= 1'b0;
      s_axil_awvalid <= 1'b0;
      s_axil_wvalid  <= 1'b0;
    end
    s_axil_rready <= 1'b1;
    s_axil_bready <= 1'b1;
    fork
      begin
        @(posedge clk);
        while (!s_axil_rvalid) @(posedge clk);
        if (s_axil_rdata != 32'h4E56_0100 || s_axil_rresp != OKAY) begin
          $error("ID read held through reset: %h resp %0d", s_axil_rdata, s_axil_rresp);
        end
        s_axil_rready <= 1'b0;
      end
      begin
        @(posedge clk);
        while (!s_axil_bvalid) @(posedge clk);
        if (s_axil_bresp != OKAY) begin
          $error("TIMER_DIV write held through reset: resp %0d", s_axil_bresp);
        end
        s_axil_bready <= 1'b0;
      end
    join
    rd_check(A_TIMER_DIV, 32'h1234, "TIMER_DIV written through reset");
    wr(A_TIMER_DIV, 32'h140);
  endtask

  task automatic test_before_init();
    bit [31:0] value;
    rd_check(A_STATUS, 0, "STATUS before init");
    qp_open_refused_early(3);
    bad_doorbell(A_SQ_DOORBELL, 3, 1);
    bad_doorbell(A_CQ_DOORBELL, 0, 1);
    rd_check(A_QP_STAT, 0, "QP_STAT before init");
    // Release the other units one by one; STATUS must wait for all of them
    for (int u = 0; u < NUM_UNITS; u++) begin
      repeat ($urandom_range(40, 5)) @(posedge clk);
      rd(A_STATUS, value);
      if (value[0]) $error("STATUS.init_done with unit %0d still initialising", u);
      unit_init_done[u] <= 1'b1;
    end
    repeat (100) @(posedge clk);
    rd_check(A_STATUS, 1, "STATUS after init");
  endtask

  task automatic qp_open_refused_early(input int q);
    write_setup(q, 4, 4, 0, 1, 12, SQ_REGION, RQ_REGION);
    qp_cmd(q, 1, 1'b0);
  endtask

  task automatic test_registers();
    bit [31:0] value;
    bit [31:0] written[int];
    bit [ 1:0] resp;
    build_reg_table();
    // Reset values
    rd_check(A_ID, 32'h4E56_0100, "ID");
    foreach (rw_regs[i]) begin
      if (rw_regs[i].addr < 16'h100) rd_check(rw_regs[i].addr, rw_regs[i].reset, "reset value");
    end
    rd_check(A_QP_CMD_STATUS, 32'h2, "QP_CMD_STATUS after the refused early open");
    // Write-only registers read as zero
    rd_check(A_QP_CMD, 0, "QP_CMD read");
    rd_check(A_QP_STAT_SEL, 0, "QP_STAT_SEL read");
    rd_check(A_CQ_CMD, 0, "CQ_CMD read");
    rd_check(A_SQ_DOORBELL, 0, "SQ_DOORBELL read");
    rd_check(A_CQ_DOORBELL, 0, "CQ_DOORBELL read");
    // Read-back of random values masked to the defined bits
    for (int pass = 0; pass < 2; pass++) begin
      foreach (rw_regs[i]) begin
        automatic bit [31:0] data = $urandom;
        wr(rw_regs[i].addr, data);
        written[rw_regs[i].addr] = data & rw_regs[i].mask;
      end
      foreach (rw_regs[i]) rd_check(rw_regs[i].addr, written[rw_regs[i].addr], "read-back");
      check_csr_struct(written);
    end
    // Unmapped and read-only accesses
    for (int k = 0; k < 14; k++) begin
      automatic
      bit [15:0]
      addrs[14] = '{
          16'h008,
          16'h00C,
          16'h040,
          16'h0FC,
          16'h13C,
          16'h19C,
          16'h20C,
          16'h300,
          16'h3FC,
          16'h478,
          16'h800,
          16'hFFFC,
          16'h002,
          16'h011
      };
      axil_read(addrs[k], value, resp);
      if (resp != SLVERR) $error("read of unmapped %h: resp %0d", addrs[k], resp);
      axil_write(addrs[k], $urandom, resp);
      if (resp != SLVERR) $error("write of unmapped %h: resp %0d", addrs[k], resp);
    end
    for (int k = 0; k < 8; k++) begin
      automatic
      bit [15:0]
      addrs[8] = '{
          A_ID,
          A_STATUS,
          A_QP_CMD_STATUS,
          A_QP_STAT,
          A_CQ_STAT,
          A_COUNTERS,
          A_COUNTERS + 16'h58,
          A_COUNTERS + 16'h6C
      };
      axil_write(addrs[k], 32'hFFFF_FFFF, resp);
      if (resp != SLVERR) $error("write of read-only %h: resp %0d", addrs[k], resp);
    end
    rd_check(A_ID, 32'h4E56_0100, "ID after a write");
    rd_check(A_QP_CMD_STATUS, 32'h2, "QP_CMD_STATUS after a write");
    // Back to the reset configuration
    foreach (rw_regs[i]) wr(rw_regs[i].addr, rw_regs[i].reset);
    check_counters("registers");
  endtask

  task automatic test_open();
    bit [31:0] value;
    // Refused setups: ring log 0, MTU out of range, CQ out of range, misaligned base,
    // QPN out of range, unknown command, reset of a QP in reset
    write_setup(2, 0, 4, 0, 1, 12, SQ_REGION, RQ_REGION);
    qp_cmd(2, 1, 1'b0);
    write_setup(2, 4, 4, 0, 1, 7, SQ_REGION, RQ_REGION);
    qp_cmd(2, 1, 1'b0);
    write_setup(2, 4, 4, 0, 1, 13, SQ_REGION, RQ_REGION);
    qp_cmd(2, 1, 1'b0);
    write_setup(2, 4, 4, NCQ, 1, 12, SQ_REGION, RQ_REGION);
    qp_cmd(2, 1, 1'b0);
    write_setup(2, 4, 4, 0, 1, 12, SQ_REGION + 64 * 8, RQ_REGION);
    qp_cmd(2, 1, 1'b0);
    write_setup(2, 4, 4, 0, 1, 12, SQ_REGION, RQ_REGION);
    qp_cmd(NQP, 1, 1'b0);
    qp_cmd(2, 3, 1'b0);
    qp_cmd(2, 2, 1'b0);
    expect_state(2, Q_RESET, 0);
    // Accepted open, then refused second open
    qp_open(2, 4, 4, 0, 1, 12);
    expect_state(2, Q_READY, 0);
    qp_cmd(2, 1, 1'b0);
    check_counters("open");
  endtask

  task automatic test_doorbells();
    int q = 2;
    // Not open, or out of range
    bad_doorbell(A_SQ_DOORBELL, 5, 1);
    bad_doorbell(A_RQ_DOORBELL, 5, 1);
    bad_doorbell(A_SQ_DOORBELL, NQP, 1);
    bad_doorbell(A_CQ_DOORBELL, NCQ, 1);
    // Producer equal to the consumer, past the ring, then a good one and a backwards one
    bad_doorbell(A_SQ_DOORBELL, q, 0);
    bad_doorbell(A_SQ_DOORBELL, q, (1 << sq_log[q]) + 1);
    bad_doorbell(A_RQ_DOORBELL, q, 16'hFFFF);
    send_done_pct = 0;
    post_send(q, 3);
    bad_doorbell(A_SQ_DOORBELL, q, 2);
    post_recv(q, 2);
    bad_doorbell(A_RQ_DOORBELL, q, 1);
    // The same producer again is not backwards
    wr(A_SQ_DOORBELL, (q << 16) | sq_pi[q]);
    repeat (200) @(posedge clk);
    send_done_pct = 20;
    poll_until_done();
    check_counters("doorbells");
  endtask

  // Fill every slot before completing, with rings that wrap and cross pages
  task automatic test_fetch_and_completions();
    int qps [4] = '{4, 5, 6, 7};
    int logs[4] = '{2, 3, 7, 9};
    foreach (qps[i]) qp_open(qps[i], logs[i], logs[i], i % 2, 2 + i % 2, 8 + i);
    send_done_pct = 0;
    rcq_pct = 0;
    foreach (qps[i]) begin
      automatic int q = qps[i];
      post_send(q, (send_room(q) < 20) ? send_room(q) : 20);
      post_recv(q, (recv_room(q) < 20) ? recv_room(q) : 20);
    end
    repeat (600) @(posedge clk);
    foreach (qps[i]) begin
      automatic int q = qps[i];
      automatic int cap = (1 << logs[i]) < SLOTS ? (1 << logs[i]) : SLOTS;
      if (delivered[q].size() != cap)
        $error("QP %0d: %0d sends fetched, expected %0d", q, delivered[q].size(), cap);
      if (fetched_rq[q].size() != cap)
        $error("QP %0d: %0d receives fetched, expected %0d", q, fetched_rq[q].size(), cap);
    end
    send_done_pct = 20;
    rcq_pct = 20;
    for (int round = 0; round < 30; round++) begin
      foreach (qps[i]) begin
        automatic int q = qps[i];
        automatic int n = $urandom_range(6);
        if (send_room(q) < n) n = send_room(q);
        if (n != 0) post_send(q, n);
        n = $urandom_range(6);
        if (recv_room(q) < n) n = recv_room(q);
        if (n != 0) post_recv(q, n);
      end
      repeat ($urandom_range(100)) @(posedge clk);
      poll_all();
    end
    poll_until_done();
    foreach (qps[i]) begin
      if (!parser_seen_ready[qps[i]]) $error("parser never saw QP %0d ready", qps[i]);
    end
    check_counters("fetch and completions");
  endtask

  task automatic test_overrun();
    bit [31:0] value;
    int q = 8;
    cq_setup(7, 1);
    qp_open(q, 4, 4, 7, 7, 12);
    rcq_pct = 0;
    post_send(q, 4);
    // Two completions fit, two are dropped
    for (int t = 0; t < 4000 && exp_send[q].size() != 4; t++) @(posedge clk);
    if (exp_send[q].size() != 4) $error("overrun: %0d completions owed", exp_send[q].size());
    void'(exp_send[q].pop_back());
    void'(exp_send[q].pop_back());
    exp_cnt[CNT_HI_CQ_OVERRUN] += 2;
    wr(A_CQ_STAT_SEL, 7);
    for (int t = 0; t < 100; t++) begin
      repeat (20) @(posedge clk);
      rd(A_CQ_STAT, value);
      if (value[0]) break;
    end
    repeat (200) @(posedge clk);
    rd(A_CQ_STAT, value);
    if (value[0] != 1'b1 || value[31:16] != 16'd2) $error("CQ_STAT %h after overrun", value);
    poll_cq(7);
    if (exp_send[q].size() != 0) $error("overrun: completions missing");
    rcq_pct = 20;
    check_counters("overrun");
    // A new CQ_CMD clears the ring
    cq_setup(7, 1);
    rd(A_CQ_STAT, value);
    if (value != 0) $error("CQ_STAT %h after CQ_CMD", value);
    qp_reset_and_wait(q);
  endtask

  task automatic qp_reset_and_wait(input int q);
    qp_cause[q] = 0;
    qp_cmd(q, 2, 1'b1);
    qp_state[q] = Q_DRAINING;
    wait_state(q, Q_RESET, 0);
    poll_until_done();
  endtask

  // Reset with sends completed, fetched and unfetched and receives in every stage
  task automatic test_drain_reset();
    int q = 9;
    qp_open(q, 5, 5, 0, 1, 12);
    send_done_pct = 20;
    rcq_pct = 20;
    post_send(q, 10);
    post_recv(q, 8);
    repeat (150) @(posedge clk);
    send_done_pct = 0;
    rcq_pct = 0;
    post_send(q, 12);
    post_recv(q, 12);
    repeat (60) @(posedge clk);
    // Receive completions still queued in placement when the drain fences
    rcq_valid_pct = 3;
    rcq_pct = 100;
    for (int t = 0; t < 400 && rcq_q.size() < 3; t++) @(posedge clk);
    if (rcq_q.size() < 3) $error("drain test: no receive completions queued");
    rcq_pct = 0;
    qp_reset_and_wait(q);
    rcq_valid_pct = 75;
    send_done_pct = 20;
    rcq_pct = 20;
    // Commands on a QP in reset or draining are refused; a reopen starts from zero
    qp_cmd(q, 2, 1'b0);
    qp_open(q, 3, 3, 0, 1, 10);
    post_send(q, 5);
    post_recv(q, 5);
    poll_until_done();
    qp_reset_and_wait(q);
    check_counters("drain on reset");
  endtask

  task automatic error_drain(input int q, input int how);
    qp_open(q, 4, 4, 2, 3, 12);
    send_done_pct = 20;
    rcq_pct = 20;
    post_send(q, 6);
    post_recv(q, 6);
    repeat (100) @(posedge clk);
    send_done_pct = 0;
    rcq_pct = 0;
    post_send(q, 4);
    post_recv(q, 3);
    repeat (50) @(posedge clk);
    unique case (how)
      0: begin
        qp_cause[q] = ST_RETRY_I;
        fatal_req.push_back(q);
      end
      1: begin
        rcq_pct = 100;
        rcq_dma_error[q] = 1'b1;
        wait (!rcq_dma_error[q]);
        rcq_pct = 0;
      end
      default: begin
        qp_cause[q] = ST_DMA_I;
        gen_err_q.push_back(q);
      end
    endcase
    qp_state[q] = Q_DRAINING;
    wait_state(q, Q_ERROR, qp_cause[q]);
    send_done_pct = 20;
    rcq_pct = 20;
    poll_until_done();
    // Commands in error: open refused, reset accepted
    qp_cmd(q, 1, 1'b0);
    bad_doorbell(A_SQ_DOORBELL, q, sq_pi[q] + 1);
    qp_reset_and_wait(q);
  endtask

  // A work entry whose ring line answers with an error. Only the first read of the line fails,
  // so the wr_id read for the completion finds the entry.
  task automatic fetch_error_qp(input int q, input longint unsigned ring);
    write_setup(q, 3, 3, 0, 1, 12, ring, RQ_REGION + longint'(q) * RING_STRIDE);
    sq_pi[q] = 0;
    rq_pi[q] = 0;
    sq_polled[q] = 0;
    rq_polled[q] = 0;
    qp_cause[q] = ST_DMA_I;
    qp_state[q] = Q_READY;
    qp_cmd(q, 1, 1'b1);
    mem.add_bad(ring, ring + 128, 1'b1);
    post_recv(q, 2);
    repeat (100) @(posedge clk);
    exp_cnt[CNT_HI_AXI_ERROR] = exp_cnt[CNT_HI_AXI_ERROR] + 1;
  endtask

  task automatic test_fetch_error();
    int q = 13;
    int r = 23;
    int other = 24;
    rcq_pct = 0;
    // A one-beat failing burst with a second burst right behind it
    fetch_error_qp(q, BAD_REGION);
    mem.latency_min = 150;
    mem.latency_max = 160;
    post_send(q, 2, 1'b1);
    post_send(q, 2, 1'b1);
    mem.latency_min = 4;
    mem.latency_max = 40;
    qp_state[q] = Q_DRAINING;
    wait_state(q, Q_ERROR, ST_DMA_I);
    poll_until_done();
    // A failing burst with a good second line, on a QP whose drain waits behind a long one,
    // and a third burst that returns after the failure is recorded
    qp_open(other, 4, 4, 0, 1, 12);
    fetch_error_qp(r, BAD_REGION + 4096);
    flush_delay_min = 600;
    qp_cmd(other, 2, 1'b1);
    qp_state[other] = Q_DRAINING;
    flush_delay_min = 1;
    mem.latency_min = 150;
    mem.latency_max = 160;
    post_send(r, 4, 1'b1);
    post_send(r, 2, 1'b1);
    mem.latency_min = 240;
    mem.latency_max = 250;
    post_send(r, 2, 1'b1);
    mem.latency_min = 4;
    mem.latency_max = 40;
    qp_state[r] = Q_DRAINING;
    wait_state(other, Q_RESET, 0);
    wait_state(r, Q_ERROR, ST_DMA_I);
    poll_until_done();
    if (mem.bad_lo.size() != 0) $error("the fetch never read a failing line");
    rcq_pct = 20;
    check_counters("fetch error");
    qp_reset_and_wait(q);
    qp_reset_and_wait(r);
  endtask

  // The doorbell write starts in the cycle after the QP_CMD write response
  task automatic test_doorbell_after_open();
    int q = 14;
    bit [1:0] resp;
    write_setup(q, 4, 4, 0, 1, 12, SQ_REGION + longint'(q) * RING_STRIDE,
                RQ_REGION + longint'(q) * RING_STRIDE);
    sq_pi[q] = 0;
    rq_pi[q] = 0;
    sq_polled[q] = 0;
    rq_polled[q] = 0;
    qp_cause[q] = 0;
    begin
      automatic wqe_t w = make_wqe(0, sq_base[q], sq_log[q], 1'b0);
      sq_posted[q].push_back(w);
      sq_pi[q] = 1;
    end
    qp_state[q] = Q_READY;
    axil_write(A_QP_CMD, (1 << 28) | q, resp, 1'b1);
    axil_write(A_SQ_DOORBELL, (q << 16) | 1, resp, 1'b1);
    if (resp != OKAY) $error("doorbell after open: resp %0d", resp);
    rd_check(A_QP_CMD_STATUS, 32'h1, "open before the back-to-back doorbell");
    poll_until_done();
    check_counters("doorbell after open");
    qp_reset_and_wait(q);
  endtask

  // A reset that reaches the QP before its CR_OPEN_DONE
  task automatic test_reset_after_open();
    int q = 15;
    parser_probe_focus = q;
    for (int round = 0; round < 4; round++) begin
      open_delay_max = 200;
      qp_open(q, 4, 4, 0, 1, 12);
      post_send(q, 3);
      qp_reset_and_wait(q);
      open_delay_max = 30;
      parser_seen_ready[q] = 1'b0;
      qp_open(q, 4, 4, 0, 1, 12);
      repeat (100) @(posedge clk);
      if (!parser_seen_ready[q]) $error("parser never saw QP %0d ready", q);
      qp_reset_and_wait(q);
    end
    parser_probe_focus = -1;
    check_counters("reset after open");
  endtask

  // Several QPs with random posts, completions and resets
  task automatic test_random(input int rounds);
    int qps[6] = '{16, 17, 18, 19, 20, 21};
    foreach (qps[i])
      qp_open(qps[i], $urandom_range(8, 2), $urandom_range(8, 2), $urandom_range(1),
              2 + $urandom_range(1), $urandom_range(12, 8));
    for (int round = 0; round < rounds; round++) begin
      automatic int i = $urandom_range(5);
      automatic int q = qps[i];
      automatic int pick = $urandom_range(19);
      if (pick == 0) begin
        qp_reset_and_wait(q);
        qp_open(q, $urandom_range(8, 2), $urandom_range(8, 2), $urandom_range(1),
                2 + $urandom_range(1), $urandom_range(12, 8));
      end else if (pick < 10) begin
        automatic int n = $urandom_range(8, 1);
        if (send_room(q) < n) n = send_room(q);
        if (n != 0) post_send(q, n);
      end else begin
        automatic int n = $urandom_range(8, 1);
        if (recv_room(q) < n) n = recv_room(q);
        if (n != 0) post_recv(q, n);
      end
      if ($urandom_range(3) == 0) poll_all();
    end
    poll_until_done();
    foreach (qps[i]) qp_reset_and_wait(qps[i]);
    check_counters("random");
  endtask

  // Reset in mid-traffic, then an access in the first cycle after it
  task automatic test_reset_in_traffic();
    int q = 22;
    qp_open(q, 6, 6, 0, 1, 12);
    post_send(q, 12);
    post_recv(q, 12);
    repeat ($urandom_range(60, 10)) @(posedge clk);
    do_reset($urandom_range(12, 3));
    release_with_access();
    test_before_init();
    cq_setup(0, 10);
    cq_setup(1, 10);
    expect_state(q, Q_RESET, 0);
    qp_open(q, 6, 6, 0, 1, 12);
    post_send(q, 5);
    post_recv(q, 5);
    poll_until_done();
    qp_reset_and_wait(q);
    check_counters("after reset in traffic");
  endtask

  // A reset while QPs are open, then parser lookups of those QPs in every cycle until init_done.
  // Each QP was seen ready before the reset; after it every QP is in reset, so each lookup
  // must be answered not ready, the first one after reset included. The lowest and the
  // highest QPN are among them, so in either direction of the sweep one of them is among the
  // last it clears. All other units report done from the start, so init_done rises with the
  // host interface's own sweeps.
  task automatic test_reset_sweep();
    int qs[3] = '{0, NQP / 2, NQP - 1};
    int init_cycles;
    foreach (qs[i]) begin
      automatic int q = qs[i];
      qp_open(q, 4, 4, 0, 1, 12);
      parser_probe_focus = q;
      parser_seen_ready[q] = 1'b0;
      for (int c = 0; c < 200 && !parser_seen_ready[q]; c++) @(posedge clk);
      if (!parser_seen_ready[q]) $error("parser never saw QP %0d ready before the reset", q);
    end
    parser_probe_focus = -1;
    post_send(qs[1], 4);
    post_recv(qs[2], 4);
    repeat ($urandom_range(30, 5)) @(posedge clk);
    do_reset($urandom_range(12, 3));
    unit_init_done = '1;
    foreach (qs[i]) parser_early[qs[i]] = 0;
    foreach (qs[i]) parser_sweep_qs.push_back(qs[i]);
    init_cycles = 0;
    fork
      release_with_access();
      begin
        @(posedge clk);
        while (!init_done && init_cycles < 4 * NQP) begin
          @(posedge clk);
          init_cycles++;
        end
      end
    join
    if (!init_done) $error("init_done not back %0d cycles after the reset", init_cycles);
    repeat (2) @(posedge clk);
    parser_sweep_qs.delete();
    $display("reset sweep: init_done %0d cycles after the reset, early lookups %0d %0d %0d",
             init_cycles, parser_early[qs[0]], parser_early[qs[1]], parser_early[qs[2]]);
    foreach (qs[i]) begin
      if (parser_early[qs[i]] == 0) begin
        $error("no lookup of QP %0d answered between the reset and init_done", qs[i]);
      end
    end
    rd_check(A_STATUS, 1, "STATUS after the reset sweep");
    cq_setup(0, 10);
    cq_setup(1, 10);
    foreach (qs[i]) expect_state(qs[i], Q_RESET, 0);
    qp_open(qs[2], 4, 4, 0, 1, 12);
    post_send(qs[2], 3);
    post_recv(qs[2], 3);
    poll_until_done();
    qp_reset_and_wait(qs[2]);
    check_counters("after the reset sweep");
  endtask

  task automatic wait_fetched(input int q, input int sends, input int recvs);
    for (int t = 0; t < 2000; t++) begin
      if (delivered[q].size() == sends && fetched_rq[q].size() == recvs) return;
      @(posedge clk);
    end
    $error("QP %0d: %0d sends and %0d receives fetched, expected %0d and %0d", q,
           delivered[q].size(), fetched_rq[q].size(), sends, recvs);
  endtask

  // A drain reads wr_id back from the ring, and a failed read leaves the entry's status as the
  // drain gave it, so the QP has no second error completion. A failed completion write drains
  // the QP, and its entry is written again with DMA_ERROR, so the drain writes FLUSHED for the
  // other entries.
  task automatic test_cmpl_error();
    int q = 25;
    int r = 26;
    longint unsigned bursts = mem.bad_bursts;
    qp_open(q, 4, 4, 0, 1, 12);
    send_done_pct = 0;
    rcq_pct = 0;
    post_send(q, 6);
    post_recv(q, 3);
    wait_fetched(q, 6, 3);
    // The line of send entries 2 and 3 fails once; the completions of 0 and 1 read nothing
    mem.add_bad(sq_base[q] + 128, sq_base[q] + 256, 1'b1);
    send_fail_idx[q] = 2;
    send_done(q, 2);
    repeat (200) @(posedge clk);
    poll_all();
    if (mem.bad_bursts != bursts) $error("a send completion outside a drain read the ring");
    qp_cause[q] = ST_RETRY_I;
    fatal_req.push_back(q);
    qp_state[q] = Q_DRAINING;
    wait_state(q, Q_ERROR, ST_RETRY_I);
    send_done_pct = 20;
    rcq_pct = 20;
    poll_until_done();
    if (send_fail_idx[q] != -1) $error("no completion with the failed wr_id read");
    qp_reset_and_wait(q);

    // The line of CQ 2 that the next entry goes to fails one write
    qp_open(r, 4, 4, 2, 3, 12);
    send_done_pct = 0;
    rcq_pct = 0;
    post_send(r, 5);
    post_recv(r, 2);
    wait_fetched(r, 5, 2);
    begin
      automatic longint unsigned slot = cq_base[2] + 32 * (cq_ci[2] % (1 << cq_log[2]));
      mem.add_bad(slot & ~64'h7F, (slot & ~64'h7F) + 128, 1'b1);
    end
    send_rewrite_idx[r] = 0;
    qp_cause[r] = ST_DMA_I;
    qp_state[r] = Q_DRAINING;
    send_done(r, 2);
    wait_state(r, Q_ERROR, ST_DMA_I);
    send_done_pct = 20;
    rcq_pct = 20;
    poll_until_done();
    if (send_rewrite_idx[r] != -1) $error("no completion written again");
    exp_cnt[CNT_HI_AXI_ERROR] += mem.bad_bursts - bursts;
    check_counters("completion writer errors");
    qp_reset_and_wait(r);
  endtask

  // Complete sends of q until the next entry of its send CQ is the last of a 128-byte line, so
  // the next two entries go out in two writes
  task automatic align_to_line_end(input int q);
    int cq = scq[q];
    int k = (3 - cq_ci[cq] % 4 + 4) % 4;
    if (k != 0) begin
      send_done(q, k);
      poll_until_done();
    end
    if (cq_ci[cq] % 4 != 3) $error("CQ %0d at slot %0d, not at a line end", cq, cq_ci[cq]);
  endtask

  function automatic longint unsigned next_line(input int cq);
    return (cq_base[cq] + 32 * (cq_ci[cq] % (1 << cq_log[cq]))) & ~64'h7F;
  endfunction

  // CQ_ERR_INDEX reads zero while the error flag is clear
  task automatic expect_cq_error(input int cq, input bit error, input int index = 0);
    bit [31:0] value;
    wr(A_CQ_STAT_SEL, cq);
    rd(A_CQ_STAT, value);
    if (value[1] != error) $error("CQ %0d: CQ_STAT %h, expected error %0d", cq, value, error);
    rd(A_CQ_ERR_INDEX, value);
    if (value != (error ? mask16(index) : 0)) begin
      $error("CQ %0d: CQ_ERR_INDEX %h, expected %0h", cq, value, error ? mask16(index) : 0);
    end
  endtask

  // Two failed writes hold sends 0 and 1 of one QP. Only the first error finds the QP ready, so
  // send 0 reads DMA_ERROR and send 1 keeps OK. A send whose write fails while its QP drains
  // for another cause keeps its status, and the drain's own error completion stands. Then a
  // rewrite that fails as well: the slot stays unwritten and the ring goes into error at it.
  // Every later entry of the ring is either written, its write started before the error, or
  // counted in HI_CQ_ERROR, and CQ_CMD clears the error.
  task automatic test_cmpl_error_twice();
    int q = 27;
    int r = 28;
    int d = 29;
    int cq = 6;
    longint unsigned bursts = mem.bad_bursts;
    cq_setup(cq, 10);
    send_done_pct = 0;
    rcq_pct = 0;
    qp_open(q, 4, 4, cq, 3, 12);
    post_send(q, 8);
    post_recv(q, 2);
    wait_fetched(q, 8, 2);
    align_to_line_end(q);
    mem.add_bad(next_line(cq), next_line(cq) + 128, 1'b1);
    mem.add_bad(next_line(cq) + 128, next_line(cq) + 256, 1'b1);
    send_rewrite_idx[q] = sq_posted[q][0].idx;
    qp_cause[q] = ST_DMA_I;
    qp_state[q] = Q_DRAINING;
    send_done(q, 2);
    wait_state(q, Q_ERROR, ST_DMA_I);
    poll_until_done();
    if (send_rewrite_idx[q] != -1) $error("no completion written again with DMA_ERROR");
    expect_cq_error(cq, 1'b0);
    qp_reset_and_wait(q);

    // A send completion behind CR_FATAL
    qp_open(d, 4, 4, cq, 3, 12);
    post_send(d, 4);
    wait_fetched(d, 4, 0);
    mem.add_bad(next_line(cq), next_line(cq) + 128, 1'b1);
    qp_cause[d] = ST_RETRY_I;
    qp_state[d] = Q_DRAINING;
    fatal_req.push_back(d);
    repeat (2) @(posedge clk);
    send_done(d, 1);
    wait_state(d, Q_ERROR, ST_RETRY_I);
    poll_until_done();
    if (mem.bad_bursts == bursts + 2) $error("the completion write behind CR_FATAL did not fail");
    qp_reset_and_wait(d);

    // The rewrite fails too
    qp_open(r, 4, 4, cq, 3, 12);
    post_send(r, 6);
    post_recv(r, 1);
    wait_fetched(r, 6, 1);
    align_to_line_end(r);
    mem.add_bad(next_line(cq), next_line(cq) + 128);
    qp_cause[r] = ST_DMA_I;
    qp_state[r] = Q_DRAINING;
    sq_noted[r] = 1'b1;
    send_done(r, 2);
    wait_state(r, Q_ERROR, ST_DMA_I);
    // The receive's drain entry goes to its own CQ
    while (exp_recv[r].size() != 0) begin
      repeat (10) @(posedge clk);
      poll_cq(rcq[r]);
    end
    repeat (200) @(posedge clk);
    expect_cq_error(cq, 1'b1, cq_ci[cq]);
    mem.clear_bad();
    // Software stops at the failed slot. Of the later send entries the model owes, those found
    // in their slots were written and the others are counted.
    begin
      automatic int written = 0;
      automatic int later = exp_send[r].size() - 1;
      for (int k = 1; k <= later; k++) begin
        automatic longint unsigned at = cq_base[cq] + 32 * ((cq_ci[cq] + k) % (1 << cq_log[cq]));
        automatic bit phase = (((cq_ci[cq] + k) >> cq_log[cq]) & 1) == 0;
        automatic logic [7:0] last = mem.peek8(at + 31);
        if (last[0] == phase) written++;
      end
      begin
        automatic longint unsigned at = cq_base[cq] + 32 * (cq_ci[cq] % (1 << cq_log[cq]));
        if (mem.peek8(at + 31) != 0) $error("failed slot %h was written", at);
      end
      if (later == 0) $error("no send entry after the failed slot");
      $display("ring error: %0d of %0d later entries written, the others counted", written, later);
      exp_cnt[CNT_HI_CQ_ERROR] += later - written;
      exp_send[r].delete();
    end
    exp_cnt[CNT_HI_AXI_ERROR] += mem.bad_bursts - bursts;
    check_counters("failed rewrites");
    qp_reset_and_wait(r);
    send_done_pct = 20;
    rcq_pct = 20;
    cq_setup(cq, 10);
    expect_cq_error(cq, 1'b0);
  endtask

  // Placement asks for DMA_ERROR on every receive completion of a QP after a failed write. Only
  // the first, which takes the QP out of ready, is written with it, and the next is FLUSHED.
  task automatic test_recv_error_twice();
    int q = 41;
    int errors_before = cqe_by_status[ST_DMA_I];
    int flushed_before = cqe_by_status[ST_FLUSHED_I];
    send_done_pct = 0;
    rcq_pct = 0;
    qp_open(q, 4, 4, 0, 1, 12);
    post_recv(q, 4);
    wait_fetched(q, 0, 4);
    for (int k = 0; k < 2; k++) begin
      automatic wqe_t w = fetched_rq[q].pop_front();
      automatic wqe_t p = rq_posted[q].pop_front();
      automatic nv_rcq_req_t r = '0;
      if (p.idx != w.idx) $error("model: receive %0d completed ahead of %0d", w.idx, p.idx);
      r.qpn    = q;
      r.rq_idx = w.idx;
      r.bytes  = $urandom_range(w.len);
      r.status = ST_DMA_ERROR;
      expect_recv(q, w, (k == 0) ? r.bytes : 0, (k == 0) ? ST_DMA_I : ST_FLUSHED_I);
      rcq_q.push_back(r);
    end
    qp_cause[q] = ST_DMA_I;
    qp_state[q] = Q_DRAINING;
    wait_state(q, Q_ERROR, ST_DMA_I);
    send_done_pct = 20;
    rcq_pct = 20;
    poll_until_done();
    if (cqe_by_status[ST_DMA_I] - errors_before != 1) begin
      $error("QP %0d: %0d DMA_ERROR receive completions, expected 1", q,
             cqe_by_status[ST_DMA_I] - errors_before);
    end
    if (cqe_by_status[ST_FLUSHED_I] - flushed_before != 3) begin
      $error("QP %0d: %0d FLUSHED receive completions, expected 3", q,
             cqe_by_status[ST_FLUSHED_I] - flushed_before);
    end
    qp_reset_and_wait(q);
  endtask

  // Drain steps offered to the QP pipeline and not taken, by step
  int drain_stalled[4];

  always @(posedge clk) begin
    if (rst_n && dut.drain_op_valid && !dut.drain_op_ready) drain_stalled[dut.drain_op]++;
  end

  // Error pulses for a QP in reset change nothing but take the QP pipeline ahead of every other
  // request, so the drains of other QPs find it busy at each of their steps
  // Module-level, because a forked loop that reads a task's automatic variable may see a copy
  bit drain_busy_stop;

  task automatic test_drain_busy();
    int qps[8] = '{30, 31, 32, 33, 34, 35, 36, 37};
    int idle_qp = 40;
    drain_busy_stop = 1'b0;
    send_done_pct = 0;
    rcq_pct = 0;
    foreach (qps[i]) begin
      qp_open(qps[i], 4, 4, 0, 1, 12);
      post_send(qps[i], 3);
      post_recv(qps[i], 2);
    end
    foreach (qps[i]) wait_fetched(qps[i], 3, 2);
    fork
      while (!drain_busy_stop) begin
        @(posedge clk);
        if ($urandom_range(1) == 0) gen_err_q.push_back(idle_qp);
      end
    join_none
    foreach (qps[i]) begin
      qp_cause[qps[i]] = 0;
      qp_cmd(qps[i], 2, 1'b1);
      qp_state[qps[i]] = Q_DRAINING;
    end
    foreach (qps[i]) wait_state(qps[i], Q_RESET, 0);
    drain_busy_stop = 1'b1;
    repeat (100) @(posedge clk);
    send_done_pct = 20;
    rcq_pct = 20;
    poll_until_done();
    expect_state(idle_qp, Q_RESET, 0);
    check_counters("drains behind error pulses");
  endtask

  // Every QP fails at once: payload read pulses back to back for a few hundred cycles, and
  // meanwhile receive write errors, completion-writer errors and fetch errors.
  task automatic test_error_burst();
    longint unsigned bursts = mem.bad_bursts;
    longint unsigned errors_before = mem.errors;
    int pulses[$];
    int left;
    bit done[NQP];
    send_done_pct = 0;
    rcq_pct = 0;
    for (int q = 0; q < NQP; q++) begin
      qp_open(q, 4, 4, 0, 1, 12);
      post_send(q, 3);
      post_recv(q, 2);
    end
    for (int q = 0; q < NQP; q++) wait_fetched(q, 3, 2);
    for (int q = 0; q < NQP; q++) begin
      qp_cause[q] = ST_DMA_I;
      qp_state[q] = Q_DRAINING;
      done[q] = 1'b0;
      unique case (q % 4)
        0: begin
          repeat (10) pulses.push_back(q);
        end
        1: begin
          rcq_dma_error[q] = 1'b1;
          recv_done(q);
          repeat (6) pulses.push_back(q);
        end
        2: begin
          sq_bad[q] = 1'b1;
          mem.add_bad(sq_base[q], sq_base[q] + (64 << sq_log[q]));
          repeat (3) pulses.push_back(q);
        end
        default: begin
          sq_bad[q] = 1'b1;
          mem.add_bad(sq_base[q], sq_base[q] + (64 << sq_log[q]));
        end
      endcase
    end
    // The pulses start with the first failed read, so that they run while the completion
    // writer reports its errors
    for (int q = 3; q < NQP; q += 4) post_send(q, 2, 1'b1);
    wait (mem.errors > errors_before);
    pulses.shuffle();
    foreach (pulses[i]) gen_err_q.push_back(pulses[i]);

    // Every QP ends in error with DMA_ERROR
    left = NQP;
    for (int t = 0; t < 200 && left != 0; t++) begin
      repeat (200) @(posedge clk);
      poll_all();
      for (int q = 0; q < NQP; q++) begin
        int s;
        int c;
        if (done[q]) continue;
        qp_stat(q, s, c);
        if (s == Q_ERROR) begin
          if (c != ST_DMA_I) $error("QP %0d in error with cause %0d", q, c);
          done[q] = 1'b1;
          qp_state[q] = Q_ERROR;
          left--;
        end
      end
    end
    if (left != 0) $error("%0d QPs never reached error after the burst", left);
    mem.clear_bad();
    send_done_pct = 20;
    rcq_pct = 20;
    poll_until_done();
    exp_cnt[CNT_HI_AXI_ERROR] += mem.bad_bursts - bursts;
    check_counters("error burst");
    for (int q = 0; q < NQP; q++) begin
      sq_bad[q] = 1'b0;
      qp_reset_and_wait(q);
    end
  endtask

  // A falling reset edge ahead of the first clock edge, so every flop starts known
  initial #0.25 rst_n = 1'b0;

  initial begin
    s_axil_awvalid = 1'b0;
    s_axil_awaddr = '0;
    s_axil_wvalid = 1'b0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_bready = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_araddr = '0;
    s_axil_rready = 1'b0;
    unit_init_done = '0;
    pulse_enable = 1'b0;
    payload_enable = 1'b0;
    max_in_cache = 0;
    model_reset();
    for (int b = 0; b < 16 * 32; b++) mem.poke(GEN_REGION + 128 * b, {$urandom, $urandom}, 8);
    do_reset($urandom_range(12, 3));
    release_with_access();
    pulse_enable   = 1'b1;
    payload_enable = 1'b1;
    test_before_init();
    test_registers();
    for (int c = 0; c < 4; c++) cq_setup(c, 10);
    test_open();
    test_doorbells();
    test_fetch_and_completions();
    test_overrun();
    test_drain_reset();
    error_drain(10, 0);
    error_drain(11, 1);
    error_drain(12, 2);
    test_fetch_error();
    test_doorbell_after_open();
    test_reset_after_open();
    test_cmpl_error();
    test_cmpl_error_twice();
    test_recv_error_twice();
    test_drain_busy();
    test_random(150);
    test_reset_in_traffic();
    test_reset_sweep();
    test_error_burst();
    if (max_in_cache != SLOTS) $error("the send cache never filled: %0d", max_in_cache);
    foreach (drain_stalled[k]) begin
      if (drain_stalled[k] == 0) $error("no drain found the QP pipeline busy at step %0d", k);
    end
    $display("drain steps held: start %0d, send %0d, receive %0d, end %0d",
             drain_stalled[nv_host_pkg::DR_START], drain_stalled[nv_host_pkg::DR_SQ],
             drain_stalled[nv_host_pkg::DR_RQ], drain_stalled[nv_host_pkg::DR_END]);
    for (int q = 0; q < NQP; q++) begin
      if (exp_send[q].size() || exp_recv[q].size()) $error("QP %0d owed completions at the end", q);
    end
    $display("cycles %0d, memory reads %0d writes %0d", cycle, mem.reads, mem.writes);
    $display(
        "completions checked: OK %0d, LENGTH_ERROR %0d, RETRY_EXCEEDED %0d, DMA_ERROR %0d, FLUSHED %0d",
        cqe_by_status[0], cqe_by_status[1], cqe_by_status[2], cqe_by_status[3], cqe_by_status[4]);
    $display("PASS");
    $finish;
  end

endmodule
