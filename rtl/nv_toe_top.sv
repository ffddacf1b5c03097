// Transport offload engine: eight units around the event buffer
module nv_toe_top
  import nv_pkg::*;
#(
    parameter nv_cfg_t CFG = NV_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // RX stream from the MAC
    input  logic              rx_tvalid,
    output logic              rx_tready,
    input  logic [DATA_W-1:0] rx_tdata,
    input  logic [KEEP_W-1:0] rx_tkeep,
    input  logic              rx_tlast,
    input  logic              rx_tuser,

    // TX stream to the MAC
    output logic              tx_tvalid,
    input  logic              tx_tready,
    output logic [DATA_W-1:0] tx_tdata,
    output logic [KEEP_W-1:0] tx_tkeep,
    output logic              tx_tlast,

    // AXI4-Lite register port
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [15:0] s_axil_awaddr,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    output logic [ 1:0] s_axil_bresp,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    input  logic [15:0] s_axil_araddr,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,

    // AXI4 host memory master
    output logic                m_axi_awvalid,
    input  logic                m_axi_awready,
    output logic [AXI_ID_W-1:0] m_axi_awid,
    output logic [  ADDR_W-1:0] m_axi_awaddr,
    output logic [         7:0] m_axi_awlen,
    output logic [         2:0] m_axi_awsize,
    output logic [         1:0] m_axi_awburst,
    output logic                m_axi_wvalid,
    input  logic                m_axi_wready,
    output logic [  DATA_W-1:0] m_axi_wdata,
    output logic [  KEEP_W-1:0] m_axi_wstrb,
    output logic                m_axi_wlast,
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,
    input  logic [AXI_ID_W-1:0] m_axi_bid,
    input  logic [         1:0] m_axi_bresp,
    output logic                m_axi_arvalid,
    input  logic                m_axi_arready,
    output logic [AXI_ID_W-1:0] m_axi_arid,
    output logic [  ADDR_W-1:0] m_axi_araddr,
    output logic [         7:0] m_axi_arlen,
    output logic [         2:0] m_axi_arsize,
    output logic [         1:0] m_axi_arburst,
    input  logic                m_axi_rvalid,
    output logic                m_axi_rready,
    input  logic [AXI_ID_W-1:0] m_axi_rid,
    input  logic [  DATA_W-1:0] m_axi_rdata,
    input  logic [         1:0] m_axi_rresp,
    input  logic                m_axi_rlast
);

  // CONFIGURATION AND STATUS
  nv_csr_cfg_t csr;
  logic        init_done;
  logic        evb_init_done;
  logic        pipe_init_done;
  logic        tmr_init_done;
  logic        gen_init_done;
  logic        pl_init_done;
  nv_cnt_vec_t parser_cnt;
  nv_cnt_vec_t pl_cnt;
  nv_cnt_vec_t evb_cnt;
  nv_cnt_vec_t pipe_cnt;
  nv_cnt_vec_t gen_cnt;
  logic        gen_not_ready_drop;  // for TX_NOT_READY
  nv_cnt_vec_t unit_cnt;

  assign unit_cnt = parser_cnt | pl_cnt | evb_cnt | pipe_cnt | gen_cnt;

  // QP STATE LOOKUP
  logic           qps_rd_valid;
  qpn_t           qps_rd_qpn;
  logic           qps_rd_ready;

  // EVENT CREDITS
  logic           cred_req_valid;
  nv_credit_req_t cred_req;
  logic           cred_rsp_valid;
  logic           cred_rsp_ok;

  // EVENT SOURCES
  logic           ack_ev_valid;
  logic           ack_ev_ready;
  nv_event_t      ack_ev;
  logic           rx_ev_valid;
  logic           rx_ev_ready;
  nv_rx_event_t   rx_ev;
  logic           tmr_ev_valid;
  logic           tmr_ev_ready;
  nv_event_t      tmr_ev;
  logic           host_ev_valid;
  logic           host_ev_ready;
  nv_event_t      host_ev;

  // PARSER TO PLACEMENT
  logic           pkt_valid;
  logic           pkt_ready;
  nv_rx_pkt_t     pkt;
  logic           beat_valid;
  logic           beat_ready;
  nv_rx_beat_t    beat;

  // DISPATCH LOOP
  logic           notice_valid;
  qpn_t           notice_qpn;
  logic           deq_valid;
  qpn_t           deq_qpn;
  logic           disp_valid;
  nv_deq_event_t  disp_ev;
  logic           ret_valid;
  qpn_t           ret_qpn;
  logic           ret_last;
  logic           disp_ok;

  // PIPELINE OUTPUTS
  logic           gen_instr_valid;
  logic           gen_instr_ready;
  nv_gen_instr_t  gen_instr;
  logic           tmr_cmd_valid;
  logic           tmr_cmd_ready;
  nv_tmr_cmd_t    tmr_cmd;
  logic           cq_req_valid;
  logic           cq_req_ready;
  nv_cq_req_t     cq_req;
  logic           txn_rd_valid;
  qpn_t           txn_rd_qpn;
  psn_t           txn_rd_psn;
  qpn_t           gen_held_qpn;
  logic           gen_held;

  // HOST INTERFACE WRITES INTO UNITS
  logic           sq_fill_valid;
  nv_sq_fill_t    sq_fill;
  logic           rq_fill_valid;
  nv_rq_fill_t    rq_fill;
  logic           tmpl_wr_valid;
  nv_tmpl_wr_t    tmpl_wr;
  logic           rcv_init_valid;
  nv_rcv_init_t   rcv_init;

  // RECEIVE COMPLETIONS, ERRORS, FENCE
  logic           rcq_req_valid;
  logic           rcq_req_ready;
  nv_rcq_req_t    rcq_req;
  logic           flush_done_valid;
  qpn_t           flush_done_qpn;
  logic           confirm_done_valid;
  nv_confirm_t    confirm_done;
  logic           gen_dma_err_valid;
  nv_dma_err_t    gen_dma_err;
  logic           fence_req;
  logic           pl_fence_done;
  logic           gen_fence_done;

  // UNIT AXI CHANNELS
  logic           gen_ar_valid;
  logic           gen_ar_ready;
  nv_axi_a_t      gen_ar;
  logic           gen_r_valid;
  logic           gen_r_ready;
  nv_axi_r_t      gen_r;
  logic           pl_aw_valid;
  logic           pl_aw_ready;
  nv_axi_a_t      pl_aw;
  logic           pl_w_valid;
  logic           pl_w_ready;
  nv_axi_w_t      pl_w;
  logic           pl_b_valid;
  logic           pl_b_ready;
  nv_axi_b_t      pl_b;

  // RECEIVE PARSER
  nv_rx_parser #(
      .CFG(CFG)
  ) u_rx_parser (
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
      .cnt_inc       (parser_cnt)
  );

  // RECEIVE PLACEMENT
  nv_rx_placement #(
      .CFG(CFG)
  ) u_rx_placement (
      .clk           (clk),
      .rst_n         (rst_n),
      .csr           (csr),
      .init_done     (pl_init_done),
      .pkt_valid     (pkt_valid),
      .pkt_ready     (pkt_ready),
      .pkt           (pkt),
      .beat_valid    (beat_valid),
      .beat_ready    (beat_ready),
      .beat          (beat),
      .rcv_init_valid(rcv_init_valid),
      .rcv_init      (rcv_init),
      .rq_fill_valid (rq_fill_valid),
      .rq_fill       (rq_fill),
      .rx_ev_valid   (rx_ev_valid),
      .rx_ev_ready   (rx_ev_ready),
      .rx_ev         (rx_ev),
      .rcq_req_valid (rcq_req_valid),
      .rcq_req_ready (rcq_req_ready),
      .rcq_req       (rcq_req),
      .aw_valid      (pl_aw_valid),
      .aw_ready      (pl_aw_ready),
      .aw            (pl_aw),
      .w_valid       (pl_w_valid),
      .w_ready       (pl_w_ready),
      .w             (pl_w),
      .b_valid       (pl_b_valid),
      .b_ready       (pl_b_ready),
      .b             (pl_b),
      .fence_req     (fence_req),
      .fence_done    (pl_fence_done),
      .cnt_inc       (pl_cnt)
  );

  // EVENT BUFFER
  nv_event_buffer #(
      .CFG(CFG)
  ) u_event_buffer (
      .clk           (clk),
      .rst_n         (rst_n),
      .csr           (csr),
      .init_done     (evb_init_done),
      .cred_req_valid(cred_req_valid),
      .cred_req      (cred_req),
      .cred_rsp_valid(cred_rsp_valid),
      .cred_rsp_ok   (cred_rsp_ok),
      .ack_ev_valid  (ack_ev_valid),
      .ack_ev_ready  (ack_ev_ready),
      .ack_ev        (ack_ev),
      .rx_ev_valid   (rx_ev_valid),
      .rx_ev_ready   (rx_ev_ready),
      .rx_ev         (rx_ev),
      .tmr_ev_valid  (tmr_ev_valid),
      .tmr_ev_ready  (tmr_ev_ready),
      .tmr_ev        (tmr_ev),
      .host_ev_valid (host_ev_valid),
      .host_ev_ready (host_ev_ready),
      .host_ev       (host_ev),
      .notice_valid  (notice_valid),
      .notice_qpn    (notice_qpn),
      .deq_valid     (deq_valid),
      .deq_qpn       (deq_qpn),
      .out_valid     (disp_valid),
      .out_ev        (disp_ev),
      .cnt_inc       (evb_cnt)
  );

  // SCHEDULER
  nv_scheduler #(
      .CFG(CFG)
  ) u_scheduler (
      .clk         (clk),
      .rst_n       (rst_n),
      .notice_valid(notice_valid),
      .notice_qpn  (notice_qpn),
      .ret_valid   (ret_valid),
      .ret_qpn     (ret_qpn),
      .ret_last    (ret_last),
      .disp_ok     (disp_ok),
      .deq_valid   (deq_valid),
      .deq_qpn     (deq_qpn)
  );

  // PROTOCOL PIPELINE
  nv_pipeline #(
      .CFG(CFG)
  ) u_pipeline (
      .clk               (clk),
      .rst_n             (rst_n),
      .csr               (csr),
      .init_done         (pipe_init_done),
      .ev_valid          (disp_valid),
      .ev                (disp_ev),
      .ret_valid         (ret_valid),
      .ret_qpn           (ret_qpn),
      .ret_last          (ret_last),
      .disp_ok           (disp_ok),
      .txn_rd_valid      (txn_rd_valid),
      .txn_rd_qpn        (txn_rd_qpn),
      .txn_rd_psn        (txn_rd_psn),
      .held_qpn          (gen_held_qpn),
      .held              (gen_held),
      .gen_instr_valid   (gen_instr_valid),
      .gen_instr_ready   (gen_instr_ready),
      .gen_instr         (gen_instr),
      .tmr_cmd_valid     (tmr_cmd_valid),
      .tmr_cmd_ready     (tmr_cmd_ready),
      .tmr_cmd           (tmr_cmd),
      .cq_req_valid      (cq_req_valid),
      .cq_req_ready      (cq_req_ready),
      .cq_req            (cq_req),
      .confirm_done_valid(confirm_done_valid),
      .confirm_done      (confirm_done),
      .cnt_inc           (pipe_cnt)
  );

  // TIMER
  nv_timer #(
      .CFG(CFG)
  ) u_timer (
      .clk      (clk),
      .rst_n    (rst_n),
      .csr      (csr),
      .init_done(tmr_init_done),
      .cmd_valid(tmr_cmd_valid),
      .cmd_ready(tmr_cmd_ready),
      .cmd      (tmr_cmd),
      .ev_valid (tmr_ev_valid),
      .ev_ready (tmr_ev_ready),
      .ev       (tmr_ev)
  );

  // PACKET GENERATOR
  nv_pkt_gen #(
      .CFG(CFG)
  ) u_pkt_gen (
      .clk               (clk),
      .rst_n             (rst_n),
      .csr               (csr),
      .init_done         (gen_init_done),
      .instr_valid       (gen_instr_valid),
      .instr_ready       (gen_instr_ready),
      .instr             (gen_instr),
      .sq_fill_valid     (sq_fill_valid),
      .sq_fill           (sq_fill),
      .tmpl_wr_valid     (tmpl_wr_valid),
      .tmpl_wr           (tmpl_wr),
      .txn_rd_valid      (txn_rd_valid),
      .txn_rd_qpn        (txn_rd_qpn),
      .txn_rd_psn        (txn_rd_psn),
      .held_qpn          (gen_held_qpn),
      .held              (gen_held),
      .ar_valid          (gen_ar_valid),
      .ar_ready          (gen_ar_ready),
      .ar                (gen_ar),
      .r_valid           (gen_r_valid),
      .r_ready           (gen_r_ready),
      .r                 (gen_r),
      .tx_tvalid         (tx_tvalid),
      .tx_tready         (tx_tready),
      .tx_tdata          (tx_tdata),
      .tx_tkeep          (tx_tkeep),
      .tx_tlast          (tx_tlast),
      .flush_done_valid  (flush_done_valid),
      .flush_done_qpn    (flush_done_qpn),
      .confirm_done_valid(confirm_done_valid),
      .confirm_done      (confirm_done),
      .dma_err_valid     (gen_dma_err_valid),
      .dma_err           (gen_dma_err),
      .fence_req         (fence_req),
      .fence_done        (gen_fence_done),
      .cnt_inc           (gen_cnt),
      .cnt_not_ready_drop(gen_not_ready_drop)
  );

  // HOST INTERFACE
  nv_host_if #(
      .CFG(CFG)
  ) u_host_if (
      .clk(clk),
      .rst_n(rst_n),
      .csr(csr),
      .unit_init_done({evb_init_done, pipe_init_done, tmr_init_done, gen_init_done, pl_init_done}),
      .init_done(init_done),
      .unit_cnt(unit_cnt),
      .cnt_tx_not_ready(gen_not_ready_drop),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .qps_rd_valid(qps_rd_valid),
      .qps_rd_qpn(qps_rd_qpn),
      .qps_rd_ready(qps_rd_ready),
      .host_ev_valid(host_ev_valid),
      .host_ev_ready(host_ev_ready),
      .host_ev(host_ev),
      .sq_fill_valid(sq_fill_valid),
      .sq_fill(sq_fill),
      .rq_fill_valid(rq_fill_valid),
      .rq_fill(rq_fill),
      .tmpl_wr_valid(tmpl_wr_valid),
      .tmpl_wr(tmpl_wr),
      .rcv_init_valid(rcv_init_valid),
      .rcv_init(rcv_init),
      .cq_req_valid(cq_req_valid),
      .cq_req_ready(cq_req_ready),
      .cq_req(cq_req),
      .rcq_req_valid(rcq_req_valid),
      .rcq_req_ready(rcq_req_ready),
      .rcq_req(rcq_req),
      .flush_done_valid(flush_done_valid),
      .flush_done_qpn(flush_done_qpn),
      .gen_dma_err_valid(gen_dma_err_valid),
      .gen_dma_err(gen_dma_err),
      .fence_req(fence_req),
      .pl_fence_done(pl_fence_done),
      .gen_fence_done(gen_fence_done),
      .gen_ar_valid(gen_ar_valid),
      .gen_ar_ready(gen_ar_ready),
      .gen_ar(gen_ar),
      .gen_r_valid(gen_r_valid),
      .gen_r_ready(gen_r_ready),
      .gen_r(gen_r),
      .pl_aw_valid(pl_aw_valid),
      .pl_aw_ready(pl_aw_ready),
      .pl_aw(pl_aw),
      .pl_w_valid(pl_w_valid),
      .pl_w_ready(pl_w_ready),
      .pl_w(pl_w),
      .pl_b_valid(pl_b_valid),
      .pl_b_ready(pl_b_ready),
      .pl_b(pl_b),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast)
  );

endmodule
