// Host interface: registers, QP lifecycle, work-entry fetch, completions and AXI arbitration
module nv_host_if
  import nv_pkg::*;
  import nv_host_pkg::*;
#(
    parameter nv_cfg_t CFG = NV_CFG_DEFAULT,
    parameter int unsigned NUM_UNITS = 5,
    parameter type cq_req_t = nv_cq_req_t,
    parameter type rcq_req_t = nv_rcq_req_t,
    parameter type ev_t = nv_event_t,
    parameter type sq_fill_t = nv_sq_fill_t,
    parameter type rq_fill_t = nv_rq_fill_t,
    parameter type tmpl_wr_t = nv_tmpl_wr_t,
    parameter type rcv_init_t = nv_rcv_init_t,
    parameter type dma_err_t = nv_dma_err_t,
    parameter type job_t = nv_cpl_job_t,
    parameter type cq_setup_t = nv_cq_setup_t,
    parameter type a_t = nv_axi_a_t,
    parameter type w_t = nv_axi_w_t,
    parameter type b_t = nv_axi_b_t,
    parameter type r_t = nv_axi_r_t
) (
    input logic clk,
    input logic rst_n,

    // Configuration and status
    output nv_csr_cfg_t                 csr,
    input  logic        [NUM_UNITS-1:0] unit_init_done,
    output logic                        init_done,
    input  nv_cnt_vec_t                 unit_cnt,
    input  logic                        cnt_tx_not_ready,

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

    // QP state lookup for the parser
    input  logic qps_rd_valid,
    input  qpn_t qps_rd_qpn,
    output logic qps_rd_ready,

    // Events to the event buffer
    output logic host_ev_valid,
    input  logic host_ev_ready,
    output ev_t  host_ev,

    // Writes into other units
    output logic      sq_fill_valid,
    output sq_fill_t  sq_fill,
    output logic      rq_fill_valid,
    output rq_fill_t  rq_fill,
    output logic      tmpl_wr_valid,
    output tmpl_wr_t  tmpl_wr,
    output logic      rcv_init_valid,
    output rcv_init_t rcv_init,

    // Completion and lifecycle requests
    input  logic     cq_req_valid,
    output logic     cq_req_ready,
    input  cq_req_t  cq_req,
    input  logic     rcq_req_valid,
    output logic     rcq_req_ready,
    input  rcq_req_t rcq_req,
    input  logic     flush_done_valid,
    input  qpn_t     flush_done_qpn,
    input  logic     gen_dma_err_valid,
    input  dma_err_t gen_dma_err,
    output logic     fence_req,
    input  logic     pl_fence_done,
    input  logic     gen_fence_done,

    // Unit AXI channels
    input  logic gen_ar_valid,
    output logic gen_ar_ready,
    input  a_t   gen_ar,
    output logic gen_r_valid,
    input  logic gen_r_ready,
    output r_t   gen_r,
    input  logic pl_aw_valid,
    output logic pl_aw_ready,
    input  a_t   pl_aw,
    input  logic pl_w_valid,
    output logic pl_w_ready,
    input  w_t   pl_w,
    output logic pl_b_valid,
    input  logic pl_b_ready,
    output b_t   pl_b,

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

  localparam int unsigned CMD_EV_DEPTH = 2;
  localparam int unsigned EV_CREDIT_W = $clog2(CMD_EV_DEPTH + 1);
  localparam int unsigned RANGE_DEPTH = 4;
  localparam int unsigned RANGE_CREDIT_W = $clog2(RANGE_DEPTH + 1);

  // REGISTERS
  nv_qp_setup_t                    setup;
  logic                            cmd_valid;
  logic                            cmd_ready;
  nv_host_cmd_t                    cmd;
  logic                            rsp_valid;
  nv_host_rsp_t                    rsp;
  logic                            cq_setup_valid;
  cq_setup_t                       cq_setup;
  logic                            cq_db_valid;
  cqn_t                            cq_db_cqn;
  idx_t                            cq_db_ci;
  cqn_t                            cq_stat_cqn;
  logic                            cq_stat_overrun;
  logic                            cq_stat_error;
  idx_t                            cq_stat_err_idx;
  idx_t                            cq_stat_pi;
  logic                            sweep_done;
  logic                            cmpl_init_done;
  logic         [NUM_CNT-1:0][1:0] host_cnt;
  logic         [        1:0]      cmpl_cnt_cq_error;

  nv_host_csr #(
      .CFG       (CFG),
      .NUM_UNITS (NUM_UNITS),
      .cq_setup_t(cq_setup_t)
  ) u_csr (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axil_awvalid (s_axil_awvalid),
      .s_axil_awready (s_axil_awready),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_wvalid  (s_axil_wvalid),
      .s_axil_wready  (s_axil_wready),
      .s_axil_wdata   (s_axil_wdata),
      .s_axil_wstrb   (s_axil_wstrb),
      .s_axil_bvalid  (s_axil_bvalid),
      .s_axil_bready  (s_axil_bready),
      .s_axil_bresp   (s_axil_bresp),
      .s_axil_arvalid (s_axil_arvalid),
      .s_axil_arready (s_axil_arready),
      .s_axil_araddr  (s_axil_araddr),
      .s_axil_rvalid  (s_axil_rvalid),
      .s_axil_rready  (s_axil_rready),
      .s_axil_rdata   (s_axil_rdata),
      .s_axil_rresp   (s_axil_rresp),
      .csr            (csr),
      .setup          (setup),
      .cmd_valid      (cmd_valid),
      .cmd_ready      (cmd_ready),
      .cmd            (cmd),
      .rsp_valid      (rsp_valid),
      .rsp            (rsp),
      .cq_setup_valid (cq_setup_valid),
      .cq_setup       (cq_setup),
      .cq_db_valid    (cq_db_valid),
      .cq_db_cqn      (cq_db_cqn),
      .cq_db_ci       (cq_db_ci),
      .cq_stat_cqn    (cq_stat_cqn),
      .cq_stat_overrun(cq_stat_overrun),
      .cq_stat_error  (cq_stat_error),
      .cq_stat_err_idx(cq_stat_err_idx),
      .cq_stat_pi     (cq_stat_pi),
      .unit_init_done (unit_init_done),
      .sweep_done     (sweep_done),
      .cmpl_init_done (cmpl_init_done),
      .init_done      (init_done),
      .unit_cnt       (unit_cnt),
      .host_cnt       (host_cnt)
  );

  // QP PIPELINE
  logic                                 flush_mark_valid;
  qpn_t                                 flush_mark_qpn;
  logic                                 cmpl_err_valid;
  logic                                 cmpl_err_ready;
  logic                                 cmpl_err_send;
  logic                                 cmpl_err_first;
  qpn_t                                 cmpl_err_qpn;
  logic                                 fetch_err_valid;
  logic                                 fetch_err_ready;
  qpn_t                                 fetch_err_qpn;
  logic                                 fetch_err_done;
  logic                                 drain_op_valid;
  logic                                 drain_op_ready;
  nv_drain_op_e                         drain_op;
  qpn_t                                 drain_qpn;
  logic                                 drain_push_valid;
  qpn_t                                 drain_push_qpn;
  logic                                 fetch_credit;
  logic                                 fetch_admit;
  logic                                 burst_valid;
  nv_fetch_burst_t                      burst;
  logic                                 burst_refund;
  logic                                 fetch_rd_valid;
  qpn_t                                 fetch_rd_qpn;
  logic                                 fetch_rd_ready;
  logic            [RANGE_CREDIT_W-1:0] range_credit;
  logic                                 range_valid;
  nv_cpl_range_t                        range;
  logic            [   EV_CREDIT_W-1:0] cmd_ev_credit;
  logic                                 cmd_ev_push;
  ev_t                                  cmd_ev_in;
  logic                                 cnt_db_ignored;
  logic                                 cnt_cmd_refused;

  nv_host_qp #(
      .CFG           (CFG),
      .cq_req_t      (cq_req_t),
      .rcq_req_t     (rcq_req_t),
      .tmpl_wr_t     (tmpl_wr_t),
      .rcv_init_t    (rcv_init_t),
      .ev_t          (ev_t),
      .EV_CREDIT_W   (EV_CREDIT_W),
      .RANGE_CREDIT_W(RANGE_CREDIT_W)
  ) u_qp (
      .clk             (clk),
      .rst_n           (rst_n),
      .sweep_done      (sweep_done),
      .cmd_valid       (cmd_valid),
      .cmd_ready       (cmd_ready),
      .cmd             (cmd),
      .setup           (setup),
      .rsp_valid       (rsp_valid),
      .rsp             (rsp),
      .cq_req_valid    (cq_req_valid),
      .cq_req_ready    (cq_req_ready),
      .cq_req          (cq_req),
      .rcq_req_valid   (rcq_req_valid),
      .rcq_req_ready   (rcq_req_ready),
      .rcq_req         (rcq_req),
      .flush_mark_valid(flush_mark_valid),
      .flush_mark_qpn  (flush_mark_qpn),
      .gen_err_valid   (gen_dma_err_valid),
      .gen_err_qpn     (gen_dma_err.qpn),
      .cmpl_err_valid  (cmpl_err_valid),
      .cmpl_err_ready  (cmpl_err_ready),
      .cmpl_err_qpn    (cmpl_err_qpn),
      .cmpl_err_send   (cmpl_err_send),
      .cmpl_err_first  (cmpl_err_first),
      .fetch_err_valid (fetch_err_valid),
      .fetch_err_ready (fetch_err_ready),
      .fetch_err_qpn   (fetch_err_qpn),
      .fetch_err_done  (fetch_err_done),
      .drain_op_valid  (drain_op_valid),
      .drain_op_ready  (drain_op_ready),
      .drain_op        (drain_op),
      .drain_qpn       (drain_qpn),
      .drain_push_valid(drain_push_valid),
      .drain_push_qpn  (drain_push_qpn),
      .fetch_credit    (fetch_credit),
      .fetch_admit     (fetch_admit),
      .burst_valid     (burst_valid),
      .burst           (burst),
      .burst_refund    (burst_refund),
      .fetch_rd_valid  (fetch_rd_valid),
      .fetch_rd_qpn    (fetch_rd_qpn),
      .fetch_rd_ready  (fetch_rd_ready),
      .range_credit    (range_credit),
      .range_valid     (range_valid),
      .range           (range),
      .ev_credit       (cmd_ev_credit),
      .ev_valid        (cmd_ev_push),
      .ev              (cmd_ev_in),
      .tmpl_wr_valid   (tmpl_wr_valid),
      .tmpl_wr         (tmpl_wr),
      .rcv_init_valid  (rcv_init_valid),
      .rcv_init        (rcv_init),
      .qps_rd_valid    (qps_rd_valid),
      .qps_rd_qpn      (qps_rd_qpn),
      .qps_rd_ready    (qps_rd_ready),
      .cnt_db_ignored  (cnt_db_ignored),
      .cnt_cmd_refused (cnt_cmd_refused)
  );

  // DRAIN
  logic fetch_fence_done;
  logic drain_jobs_done;
  logic drain_busy;

  nv_host_drain #(
      .CFG(CFG)
  ) u_drain (
      .clk             (clk),
      .rst_n           (rst_n),
      .push_valid      (drain_push_valid),
      .push_qpn        (drain_push_qpn),
      .op_valid        (drain_op_valid),
      .op_ready        (drain_op_ready),
      .op              (drain_op),
      .op_qpn          (drain_qpn),
      .flush_mark_valid(flush_mark_valid),
      .flush_mark_qpn  (flush_mark_qpn),
      .flush_done_valid(flush_done_valid),
      .flush_done_qpn  (flush_done_qpn),
      .fence_req       (fence_req),
      .pl_fence_done   (pl_fence_done),
      .gen_fence_done  (gen_fence_done),
      .fetch_fence_done(fetch_fence_done),
      .jobs_done       (drain_jobs_done),
      .busy            (drain_busy)
  );

  // WORK-ENTRY FETCH
  logic wq_ar_valid;
  logic wq_ar_ready;
  a_t wq_ar;
  logic wq_r_valid;
  logic wq_r_ready;
  r_t wq_r;
  logic fetch_ev_valid;
  logic fetch_ev_ready;
  ev_t fetch_ev;
  logic fetch_cnt_axi_error;
  qpn_t wrid_probe_qpn;
  logic wrid_probe_rq;
  logic wrid_hold;
  logic wrid_fill_valid;
  nv_wrid_fill_t wrid_fill;

  nv_host_fetch #(
      .CFG      (CFG),
      .a_t      (a_t),
      .r_t      (r_t),
      .ev_t     (ev_t),
      .sq_fill_t(sq_fill_t),
      .rq_fill_t(rq_fill_t)
  ) u_fetch (
      .clk            (clk),
      .rst_n          (rst_n),
      .credit         (fetch_credit),
      .admit          (fetch_admit),
      .burst_valid    (burst_valid),
      .burst          (burst),
      .burst_refund   (burst_refund),
      .ar_valid       (wq_ar_valid),
      .ar_ready       (wq_ar_ready),
      .ar             (wq_ar),
      .r_valid        (wq_r_valid),
      .r_ready        (wq_r_ready),
      .r              (wq_r),
      .rd_valid       (fetch_rd_valid),
      .rd_qpn         (fetch_rd_qpn),
      .rd_ready       (fetch_rd_ready),
      .err_valid      (fetch_err_valid),
      .err_ready      (fetch_err_ready),
      .err_qpn        (fetch_err_qpn),
      .err_done       (fetch_err_done),
      .sq_fill_valid  (sq_fill_valid),
      .sq_fill        (sq_fill),
      .rq_fill_valid  (rq_fill_valid),
      .rq_fill        (rq_fill),
      .ev_valid       (fetch_ev_valid),
      .ev_ready       (fetch_ev_ready),
      .ev             (fetch_ev),
      .wrid_probe_qpn (wrid_probe_qpn),
      .wrid_probe_rq  (wrid_probe_rq),
      .wrid_hold      (wrid_hold),
      .wrid_fill_valid(wrid_fill_valid),
      .wrid_fill      (wrid_fill),
      .fence_req      (fence_req),
      .fence_done     (fetch_fence_done),
      .cnt_axi_error  (fetch_cnt_axi_error)
  );

  // EVENT OUTPUT
  nv_host_ev_merge #(
      .ev_t     (ev_t),
      .CMD_DEPTH(CMD_EV_DEPTH)
  ) u_events (
      .clk          (clk),
      .rst_n        (rst_n),
      .cmd_credit   (cmd_ev_credit),
      .cmd_push     (cmd_ev_push),
      .cmd_in       (cmd_ev_in),
      .fetch_valid  (fetch_ev_valid),
      .fetch_ready  (fetch_ev_ready),
      .fetch_ev     (fetch_ev),
      .host_ev_valid(host_ev_valid),
      .host_ev_ready(host_ev_ready),
      .host_ev      (host_ev)
  );

  // COMPLETIONS
  logic cpl_job_valid;
  logic cpl_job_ready;
  job_t cpl_job;
  logic cpl_done_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Drains only count done jobs, they need not know which.
  job_t cpl_done;
  /* verilator lint_on UNUSEDSIGNAL */
  logic cmpl_cnt_overrun;
  logic cmpl_cnt_axi_error;
  logic cpl_ar_valid;
  logic cpl_ar_ready;
  a_t   cpl_ar;
  logic cpl_r_valid;
  logic cpl_r_ready;
  r_t   cpl_r;
  logic cpl_aw_valid;
  logic cpl_aw_ready;
  a_t   cpl_aw;
  logic cpl_w_valid;
  logic cpl_w_ready;
  w_t   cpl_w;
  logic cpl_b_valid;
  logic cpl_b_ready;
  b_t   cpl_b;

  nv_host_jobs #(
      .CFG        (CFG),
      .job_t      (job_t),
      .RANGE_DEPTH(RANGE_DEPTH)
  ) u_jobs (
      .clk            (clk),
      .rst_n          (rst_n),
      .range_valid    (range_valid),
      .range          (range),
      .range_credit   (range_credit),
      .job_valid      (cpl_job_valid),
      .job_ready      (cpl_job_ready),
      .job            (cpl_job),
      .done_valid     (cpl_done_valid),
      .wrid_probe_qpn (wrid_probe_qpn),
      .wrid_probe_rq  (wrid_probe_rq),
      .wrid_hold      (wrid_hold),
      .wrid_fill_valid(wrid_fill_valid),
      .wrid_fill      (wrid_fill),
      .drain_jobs_done(drain_jobs_done)
  );

  nv_host_cmpl #(
      .CFG    (CFG),
      .job_t  (job_t),
      .setup_t(cq_setup_t),
      .a_t    (a_t),
      .w_t    (w_t),
      .b_t    (b_t),
      .r_t    (r_t)
  ) u_cmpl (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (cmpl_init_done),
      .cq_setup_valid (cq_setup_valid),
      .cq_setup       (cq_setup),
      .cq_db_valid    (cq_db_valid),
      .cq_db_cqn      (cq_db_cqn),
      .cq_db_ci       (cq_db_ci),
      .cq_stat_cqn    (cq_stat_cqn),
      .cq_stat_overrun(cq_stat_overrun),
      .cq_stat_error  (cq_stat_error),
      .cq_stat_err_idx(cq_stat_err_idx),
      .cq_stat_pi     (cq_stat_pi),
      .job_valid      (cpl_job_valid),
      .job_ready      (cpl_job_ready),
      .job            (cpl_job),
      .done_valid     (cpl_done_valid),
      .done           (cpl_done),
      .err_valid      (cmpl_err_valid),
      .err_ready      (cmpl_err_ready),
      .err_qpn        (cmpl_err_qpn),
      .err_send       (cmpl_err_send),
      .err_first      (cmpl_err_first),
      .cpl_ar_valid   (cpl_ar_valid),
      .cpl_ar_ready   (cpl_ar_ready),
      .cpl_ar         (cpl_ar),
      .cpl_r_valid    (cpl_r_valid),
      .cpl_r_ready    (cpl_r_ready),
      .cpl_r          (cpl_r),
      .cpl_aw_valid   (cpl_aw_valid),
      .cpl_aw_ready   (cpl_aw_ready),
      .cpl_aw         (cpl_aw),
      .cpl_w_valid    (cpl_w_valid),
      .cpl_w_ready    (cpl_w_ready),
      .cpl_w          (cpl_w),
      .cpl_b_valid    (cpl_b_valid),
      .cpl_b_ready    (cpl_b_ready),
      .cpl_b          (cpl_b),
      .cnt_overrun    (cmpl_cnt_overrun),
      .cnt_axi_error  (cmpl_cnt_axi_error),
      .cnt_cq_error   (cmpl_cnt_cq_error)
  );

  // COUNTERS
  always_comb begin
    host_cnt                     = '0;
    host_cnt[CNT_HI_DB_IGNORED]  = 2'(cnt_db_ignored);
    host_cnt[CNT_HI_CMD_REFUSED] = 2'(cnt_cmd_refused);
    host_cnt[CNT_HI_CQ_OVERRUN]  = 2'(cmpl_cnt_overrun);
    host_cnt[CNT_HI_AXI_ERROR]   = 2'(cmpl_cnt_axi_error) + 2'(fetch_cnt_axi_error);
    host_cnt[CNT_HI_CQ_ERROR]    = cmpl_cnt_cq_error;
    host_cnt[CNT_TX_NOT_READY]   = 2'(cnt_tx_not_ready);
  end

  // AXI ARBITRATION
  nv_axi_mux #(
      .CFG(CFG),
      .a_t(a_t),
      .w_t(w_t),
      .b_t(b_t),
      .r_t(r_t)
  ) u_axi_mux (
      .clk          (clk),
      .rst_n        (rst_n),
      .gen_ar_valid (gen_ar_valid),
      .gen_ar_ready (gen_ar_ready),
      .gen_ar       (gen_ar),
      .gen_r_valid  (gen_r_valid),
      .gen_r_ready  (gen_r_ready),
      .gen_r        (gen_r),
      .wq_ar_valid  (wq_ar_valid),
      .wq_ar_ready  (wq_ar_ready),
      .wq_ar        (wq_ar),
      .wq_r_valid   (wq_r_valid),
      .wq_r_ready   (wq_r_ready),
      .wq_r         (wq_r),
      .cpl_ar_valid (cpl_ar_valid),
      .cpl_ar_ready (cpl_ar_ready),
      .cpl_ar       (cpl_ar),
      .cpl_r_valid  (cpl_r_valid),
      .cpl_r_ready  (cpl_r_ready),
      .cpl_r        (cpl_r),
      .pl_aw_valid  (pl_aw_valid),
      .pl_aw_ready  (pl_aw_ready),
      .pl_aw        (pl_aw),
      .pl_w_valid   (pl_w_valid),
      .pl_w_ready   (pl_w_ready),
      .pl_w         (pl_w),
      .pl_b_valid   (pl_b_valid),
      .pl_b_ready   (pl_b_ready),
      .pl_b         (pl_b),
      .cpl_aw_valid (cpl_aw_valid),
      .cpl_aw_ready (cpl_aw_ready),
      .cpl_aw       (cpl_aw),
      .cpl_w_valid  (cpl_w_valid),
      .cpl_w_ready  (cpl_w_ready),
      .cpl_w        (cpl_w),
      .cpl_b_valid  (cpl_b_valid),
      .cpl_b_ready  (cpl_b_ready),
      .cpl_b        (cpl_b),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast)
  );

`ifndef SYNTHESIS
  a_wq_r_taken :
  assert property (@(posedge clk) disable iff (!rst_n) wq_r_valid |-> wq_r_ready);
  a_fills_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(sq_fill_valid && rq_fill_valid));
  a_fence_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) fence_req |-> drain_busy);
`endif

endmodule
