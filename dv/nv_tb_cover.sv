// Test plan cover points of one engine, bound into every engine top
module nv_tb_cover
  import nv_pkg::*;
  import nv_pipeline_pkg::*;
#(
  parameter nv_cfg_t CFG = NV_CFG_DEFAULT
) (
  input logic                         clk,
  input logic                         rst_n,
  input logic                         init_done,

  // ENGINE PORTS
  input logic                         rx_tvalid,
  input logic                         tx_tvalid,
  input logic                         m_axi_arvalid,
  input logic                         m_axi_awvalid,
  input logic                         m_axi_rvalid,
  input logic                         m_axi_bvalid,

  // DISPATCH LOOP
  input logic                         notice_valid,
  input qpn_t                         notice_qpn,
  input logic                         ret_valid,
  input qpn_t                         ret_qpn,
  input logic                         ret_last,

  // PIPELINE S2, TIMER
  input logic                         s2_valid,
  input nv_event_t                    s2_ev,
  input nv_pp_ctx_t                   s2_ctx,
  input logic                         tmr_ev_valid,
  input logic                         tmr_ev_ready,
  input nv_event_t                    tmr_ev,
  input logic                         tmr_cmd_valid,
  input logic                         tmr_cmd_ready,
  input nv_tmr_cmd_t                  tmr_cmd,

  // EVENT BUFFER
  input logic                         evb_network_room,

  // PLACEMENT
  input logic                         pkt_valid,
  input logic                         pkt_ready,
  input nv_rx_pkt_t                   pkt,
  input logic                         pl_s8_pkt,
  input nv_rx_outcome_e               pl_s8_outcome,
  input msn_t                         pl_s8_msn,
  input msn_t                         pl_s8_pred_cpl,

  // HOST INTERFACE
  input logic [NUM_CNT-1:0][3:0]      count_step,
  input logic                         cqe_load,
  input nv_status_e                   cqe_status,
  input logic                         qp_valid,
  input logic                         qp_we,
  input nv_host_pkg::nv_qp_op_e       qp_op,
  input nv_qp_state_e                 qp_state,
  input nv_qp_state_e                 qp_next_state,
  input nv_status_e                   qp_next_cause
);

  // Everything is sampled at the falling clock edge. At the rising edge a
  // sample can race the engine's own registers and RAM outputs.

  // TRAFFIC IN THE LAST CYCLES
  localparam int unsigned QUIET = 32;

  logic [5:0] since_traffic = 6'(QUIET);
  logic       traffic;

  assign traffic = since_traffic < 6'(QUIET);

  always @(negedge clk) begin
    if (rx_tvalid || tx_tvalid || m_axi_arvalid || m_axi_awvalid || m_axi_rvalid || m_axi_bvalid) begin
      since_traffic <= '0;
    end else if (since_traffic < 6'(QUIET)) begin
      since_traffic <= since_traffic + 1'b1;
    end
  end

  // EMPTYING ACKS AWAITING THEIR TIMER COMMAND
  // An ACK that moves snd_una to snd_nxt is tracked from S2 until its timer
  // command reaches the timer. An expiry of that QP meanwhile carries the
  // generation the ACK retires.
  logic [CFG.num_qp-1:0] ack_open = '0;
  logic                  emptying_ack;

  assign emptying_ack = s2_valid && (s2_ev.kind == EV_RX_ACK) && (s2_ctx.snd_una != s2_ctx.snd_nxt)
      && (s2_ev.body.rx_ack.cum_psn == s2_ctx.snd_nxt);

  always @(negedge clk) begin
    if (!rst_n) begin
      ack_open <= '0;
    end else begin
      if (tmr_cmd_valid && tmr_cmd_ready) begin
        ack_open[tmr_cmd.qpn[$clog2(CFG.num_qp)-1:0]] <= 1'b0;
      end
      if (emptying_ack) begin
        ack_open[s2_ev.qpn[$clog2(CFG.num_qp)-1:0]] <= 1'b1;
      end
    end
  end

  // CORNER CASES
  covergroup cg_corner @(negedge clk);
    option.per_instance = 0;
    new_and_return: coverpoint {notice_valid && ret_valid && (notice_qpn == ret_qpn), ret_last}
        iff (rst_n) {
      bins last     = {2'b11};
      bins not_last = {2'b10};
    }
    timeout_meets_emptying_ack: coverpoint tmr_ev_valid && tmr_ev_ready
        && ack_open[tmr_ev.qpn[$clog2(CFG.num_qp)-1:0]] iff (rst_n) {
      bins hit = {1'b1};
    }
    sender_psn_wrap: coverpoint s2_valid && (s2_ev.kind == EV_RX_ACK) && (s2_ctx.snd_nxt < s2_ctx.snd_una)
        iff (rst_n) {
      bins hit = {1'b1};
    }
    receiver_psn_wrap: coverpoint pkt_valid && pkt_ready && (pkt.psn == '1) iff (rst_n) {
      bins hit = {1'b1};
    }
    duplicate_after_completion: coverpoint pl_s8_pkt && (pl_s8_outcome == RXO_DUPLICATE)
        && msn_t'(pl_s8_msn - pl_s8_pred_cpl) >= msn_t'(1 << (MSN_W - 1)) iff (rst_n) {
      bins hit = {1'b1};
    }
    full_buffer_timer_pending: coverpoint {tmr_ev_valid, tmr_ev_ready} iff (rst_n && init_done
        && !evb_network_room) {
      bins waiting = {2'b10};
      bins taken   = {2'b11};
    }
  endgroup

  // DROP CLASSES
  covergroup cg_drop with function sample(nv_cnt_e counter);
    option.per_instance = 0;
    drop_class: coverpoint counter {
      bins rx_bad_flag         = {CNT_RX_BAD_FLAG};
      bins rx_malformed        = {CNT_RX_MALFORMED};
      bins rx_unknown_qp       = {CNT_RX_UNKNOWN_QP};
      bins rx_no_credit        = {CNT_RX_NO_CREDIT};
      bins rx_fifo_full        = {CNT_RX_FIFO_FULL};
      bins pl_duplicate        = {CNT_PL_DUPLICATE};
      bins pl_out_of_window    = {CNT_PL_OUT_OF_WINDOW};
      bins pl_no_buffer        = {CNT_PL_NO_BUFFER};
      bins pl_length_error     = {CNT_PL_LENGTH_ERROR};
      bins pl_complete_skipped = {CNT_PL_COMPLETE_SKIPPED};
      bins pp_ack_ignored      = {CNT_PP_ACK_IGNORED};
      bins pp_stale_timeout    = {CNT_PP_STALE_TIMEOUT};
      bins pp_not_ready        = {CNT_PP_NOT_READY};
      bins tx_retx_dropped     = {CNT_TX_RETX_DROPPED};
      bins hi_db_ignored       = {CNT_HI_DB_IGNORED};
      bins hi_cq_overrun       = {CNT_HI_CQ_OVERRUN};
      bins hi_cmd_refused      = {CNT_HI_CMD_REFUSED};
    }
  endgroup

  // COMPLETION STATUS
  covergroup cg_completion @(negedge clk);
    option.per_instance = 0;
    status: coverpoint cqe_status iff (rst_n && cqe_load) {
      bins ok             = {ST_OK};
      bins length_error   = {ST_LENGTH_ERROR};
      bins retry_exceeded = {ST_RETRY_EXCEEDED};
      bins dma_error      = {ST_DMA_ERROR};
      bins flushed        = {ST_FLUSHED};
    }
  endgroup

  // QP STATE CHANGES
  covergroup cg_qp_state @(negedge clk);
    option.per_instance = 0;
    change: coverpoint {qp_state, qp_next_state, qp_next_cause}
        iff (rst_n && qp_valid && qp_we && (qp_state != qp_next_state)) {
      bins open           = {{QPS_RESET, QPS_READY, ST_OK}};
      bins reset_ready    = {{QPS_READY, QPS_DRAINING, ST_OK}};
      bins retry_exceeded = {{QPS_READY, QPS_DRAINING, ST_RETRY_EXCEEDED}};
      bins dma_error      = {{QPS_READY, QPS_DRAINING, ST_DMA_ERROR}};
      bins reset_error    = {{QPS_ERROR, QPS_DRAINING, ST_OK}};
      bins drained_reset  = {{QPS_DRAINING, QPS_RESET, ST_OK}};
      bins drained_retry  = {{QPS_DRAINING, QPS_ERROR, ST_RETRY_EXCEEDED}};
      bins drained_dma    = {{QPS_DRAINING, QPS_ERROR, ST_DMA_ERROR}};
    }
  endgroup

  // RESETS IN MID-TRAFFIC
  covergroup cg_reset with function sample(bit engine, bit busy);
    option.per_instance = 0;
    engine_reset: coverpoint busy iff (engine) {
      bins busy = {1'b1};
    }
    qp_reset: coverpoint busy iff (!engine) {
      bins busy = {1'b1};
    }
  endgroup

  cg_corner     corner     = new();
  cg_drop       drop       = new();
  cg_completion completion = new();
  cg_qp_state   qp_state_cover = new();
  cg_reset      reset      = new();

  always @(negedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < NUM_CNT; i++) begin
        if (count_step[i] != '0) drop.sample(nv_cnt_e'(i));
      end
      if (qp_valid && (qp_op == nv_host_pkg::OP_RESET) && (qp_state == QPS_READY)) begin
        reset.sample(1'b0, traffic);
      end
    end
  end

  always @(negedge rst_n) begin
    reset.sample(1'b1, traffic);
  end

endmodule

bind nv_toe_top nv_tb_cover #(
  .CFG (CFG)
) u_cover (
  .clk              (clk),
  .rst_n            (rst_n),
  .init_done        (init_done),
  .rx_tvalid        (rx_tvalid),
  .tx_tvalid        (tx_tvalid),
  .m_axi_arvalid    (m_axi_arvalid),
  .m_axi_awvalid    (m_axi_awvalid),
  .m_axi_rvalid     (m_axi_rvalid),
  .m_axi_bvalid     (m_axi_bvalid),
  .notice_valid     (notice_valid),
  .notice_qpn       (notice_qpn),
  .ret_valid        (ret_valid),
  .ret_qpn          (ret_qpn),
  .ret_last         (ret_last),
  .s2_valid         (u_pipeline.s2_valid),
  .s2_ev            (u_pipeline.s2_ev),
  .s2_ctx           (u_pipeline.ram_rdata),
  .tmr_ev_valid     (tmr_ev_valid),
  .tmr_ev_ready     (tmr_ev_ready),
  .tmr_ev           (tmr_ev),
  .tmr_cmd_valid    (tmr_cmd_valid),
  .tmr_cmd_ready    (tmr_cmd_ready),
  .tmr_cmd          (tmr_cmd),
  .evb_network_room (u_event_buffer.spare_over_reserve),
  .pkt_valid        (pkt_valid),
  .pkt_ready        (pkt_ready),
  .pkt              (pkt),
  .pl_s8_pkt        (u_rx_placement.u_state.s8_pkt),
  .pl_s8_outcome    (u_rx_placement.u_state.s8.outcome),
  .pl_s8_msn        (u_rx_placement.u_state.s8.op.msn),
  .pl_s8_pred_cpl   (u_rx_placement.u_state.s8.pred_cpl),
  .count_step       (u_host_if.u_csr.cnt_inc),
  .cqe_load         (u_host_if.u_cmpl.build_load),
  .cqe_status       (u_host_if.u_cmpl.build_cqe.status),
  .qp_valid         (u_host_if.u_qp.s1_valid),
  .qp_we            (u_host_if.u_qp.action.we),
  .qp_op            (u_host_if.u_qp.s1_op.kind),
  .qp_state         (u_host_if.u_qp.cur.state),
  .qp_next_state    (u_host_if.u_qp.nxt.state),
  .qp_next_cause    (u_host_if.u_qp.nxt.cause)
);
