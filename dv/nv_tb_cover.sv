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

  // EVENT SOURCES
  input logic                         ack_ev_valid,
  input nv_event_t                    ack_ev,
  input logic                         rx_ev_valid,
  input logic                         host_ev_ready,

  // PIPELINE S2, TIMER
  input logic                         s2_valid,
  input nv_event_t                    s2_ev,
  input nv_pp_ctx_t                   s2_ctx,
  input logic                         tmr_ev_valid,
  input logic                         tmr_ev_ready,
  input nv_event_t                    tmr_ev,

  // EVENT BUFFER
  input logic                         evb_network_room,
  input logic                         evb_spare_any,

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
  // sample can race the engine's own registers and RAM outputs. Every
  // covergroup takes its values through sample() from this module's own
  // processes, because Verilator builds one class for a covergroup of a
  // module bound twice, and a clocked covergroup then reads the signals of
  // one engine only.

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

  // CORNER CASES
  // Each case is counted into nv_tb_corner_pkg, whose counts the corner tests
  // check, and sampled by the covergroup below.
  localparam int unsigned QP_AW = $clog2(CFG.num_qp);

  logic                 new_and_return;
  logic                 emptying_ack;
  logic                 meet_offer;
  logic                 meet_at_buffer;
  logic                 meet_at_pipeline;
  logic                 timer_taken_full;
  logic                 sender_wrap;
  logic                 packet_taken;
  logic                 receiver_wrap;
  logic                 duplicate;
  logic                 duplicate_after_completion;

  logic [CFG.num_qp-1:0] meet_open = '0;  // ACK offered beside an expiry, not yet in S2
  psn_t                  meet_psn  [CFG.num_qp];
  logic [CFG.num_qp-1:0] took_last_psn = '0;  // placement took PSN 2^24 - 1

  assign new_and_return = notice_valid && ret_valid && (notice_qpn == ret_qpn);

  // Expiry beside the ACK that empties the window. At the event buffer the
  // ACK is only known to empty the window once S2 reads it with its context.
  assign emptying_ack = s2_valid && (s2_ev.kind == EV_RX_ACK) && (s2_ctx.snd_una != s2_ctx.snd_nxt)
      && (s2_ev.body.rx_ack.cum_psn == s2_ctx.snd_nxt);
  assign meet_offer = tmr_ev_valid && ack_ev_valid && (ack_ev.kind == EV_RX_ACK) && (ack_ev.qpn == tmr_ev.qpn);
  assign meet_at_buffer = emptying_ack && meet_open[s2_ev.qpn[QP_AW-1:0]]
      && (meet_psn[s2_ev.qpn[QP_AW-1:0]] == s2_ev.body.rx_ack.cum_psn);
  assign meet_at_pipeline = emptying_ack && tmr_ev_valid && (tmr_ev.qpn == s2_ev.qpn);

  always @(negedge clk) begin
    if (!rst_n) begin
      meet_open <= '0;
    end else begin
      if (s2_valid && (s2_ev.kind == EV_RX_ACK) && (meet_psn[s2_ev.qpn[QP_AW-1:0]] == s2_ev.body.rx_ack.cum_psn))
      begin
        meet_open[s2_ev.qpn[QP_AW-1:0]] <= 1'b0;
      end
      if (meet_offer) begin
        meet_open[ack_ev.qpn[QP_AW-1:0]] <= 1'b1;
        meet_psn[ack_ev.qpn[QP_AW-1:0]]  <= ack_ev.body.rx_ack.cum_psn;
      end
    end
  end

  // Timer event taken with the network room gone
  assign timer_taken_full = init_done && !evb_network_room && tmr_ev_valid && tmr_ev_ready;

  // PSN wrap on the sending and the receiving side
  assign sender_wrap = s2_valid && (s2_ev.kind == EV_RX_ACK) && (s2_ctx.snd_nxt < s2_ctx.snd_una);
  assign packet_taken = pkt_valid && pkt_ready;
  assign receiver_wrap = packet_taken && (pkt.psn == '0) && took_last_psn[pkt.qpn[QP_AW-1:0]];

  always @(negedge clk) begin
    if (!rst_n) begin
      took_last_psn <= '0;
    end else if (packet_taken) begin
      took_last_psn[pkt.qpn[QP_AW-1:0]] <= (pkt.psn == '1);
    end
  end

  // Duplicate judged after its message's completion marker
  assign duplicate = pl_s8_pkt && (pl_s8_outcome == RXO_DUPLICATE);
  assign duplicate_after_completion = duplicate && msn_t'(pl_s8_msn - pl_s8_pred_cpl) >= msn_t'(1 << (MSN_W - 1));

  initial nv_tb_corner_pkg::probes++;

  always @(negedge clk) begin
    if (rst_n) begin
      if (new_and_return && ret_last) nv_tb_corner_pkg::hits[nv_tb_corner_pkg::CASE_NEW_AND_RETURN_LAST]++;
      if (new_and_return && !ret_last) nv_tb_corner_pkg::hits[nv_tb_corner_pkg::CASE_NEW_AND_RETURN_NOT_LAST]++;
      if (meet_at_buffer) nv_tb_corner_pkg::hits[nv_tb_corner_pkg::CASE_TIMEOUT_AT_BUFFER]++;
      if (meet_at_pipeline) nv_tb_corner_pkg::hits[nv_tb_corner_pkg::CASE_TIMEOUT_AT_PIPELINE]++;
      if (timer_taken_full) nv_tb_corner_pkg::hits[nv_tb_corner_pkg::CASE_TIMER_TAKEN_FULL]++;
      if (sender_wrap) nv_tb_corner_pkg::hits[nv_tb_corner_pkg::CASE_SENDER_WRAP]++;
      if (receiver_wrap) nv_tb_corner_pkg::hits[nv_tb_corner_pkg::CASE_RECEIVER_WRAP]++;
      if (duplicate_after_completion) nv_tb_corner_pkg::hits[nv_tb_corner_pkg::CASE_DUPLICATE_AFTER_COMPLETION]++;
      if (notice_valid || ret_valid) nv_tb_corner_pkg::seen[nv_tb_corner_pkg::SEEN_NOTICE_OR_RETURN]++;
      if (tmr_ev_valid && tmr_ev_ready) nv_tb_corner_pkg::seen[nv_tb_corner_pkg::SEEN_EXPIRY]++;
      if (emptying_ack) nv_tb_corner_pkg::seen[nv_tb_corner_pkg::SEEN_EMPTYING_ACK]++;
      if (init_done && !evb_network_room) nv_tb_corner_pkg::seen[nv_tb_corner_pkg::SEEN_NETWORK_ROOM_GONE]++;
      if (s2_valid && (s2_ev.kind == EV_RX_ACK)) nv_tb_corner_pkg::seen[nv_tb_corner_pkg::SEEN_ACK_AT_S2]++;
      if (packet_taken) nv_tb_corner_pkg::seen[nv_tb_corner_pkg::SEEN_PACKET]++;
      if (duplicate) nv_tb_corner_pkg::seen[nv_tb_corner_pkg::SEEN_DUPLICATE]++;
    end
  end

  covergroup cg_corner with function sample(bit new_and_return, bit ret_last, bit timeout_meet, bit sender_wrap,
                                             bit receiver_wrap, bit duplicate_after_completion,
                                             bit timer_taken_full);
    option.per_instance = 0;
    new_and_return: coverpoint {new_and_return, ret_last} {
      bins last     = {2'b11};
      bins not_last = {2'b10};
    }
    timeout_meets_emptying_ack: coverpoint timeout_meet {
      bins hit = {1'b1};
    }
    sender_psn_wrap: coverpoint sender_wrap {
      bins hit = {1'b1};
    }
    receiver_psn_wrap: coverpoint receiver_wrap {
      bins hit = {1'b1};
    }
    duplicate_after_completion: coverpoint duplicate_after_completion {
      bins hit = {1'b1};
    }
    full_buffer_timer_pending: coverpoint timer_taken_full {
      bins taken = {1'b1};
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
  covergroup cg_completion with function sample(nv_status_e status);
    option.per_instance = 0;
    status: coverpoint status {
      bins ok             = {ST_OK};
      bins length_error   = {ST_LENGTH_ERROR};
      bins retry_exceeded = {ST_RETRY_EXCEEDED};
      bins dma_error      = {ST_DMA_ERROR};
      bins flushed        = {ST_FLUSHED};
    }
  endgroup

  // QP STATE CHANGES
  covergroup cg_qp_state with function sample(nv_qp_state_e state, nv_qp_state_e next_state, nv_status_e next_cause);
    option.per_instance = 0;
    change: coverpoint {state, next_state, next_cause} {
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
      corner.sample(new_and_return, ret_last, meet_at_buffer || meet_at_pipeline, sender_wrap, receiver_wrap,
                    duplicate_after_completion, timer_taken_full);
      if (cqe_load) completion.sample(cqe_status);
      if (qp_valid && qp_we && (qp_state != qp_next_state)) begin
        qp_state_cover.sample(qp_state, qp_next_state, qp_next_cause);
      end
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

  // A timer event may use the reserve, so at a full buffer it waits only
  // behind a network or host event, or while no entry is free.
  a_timer_waits_for_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    init_done && !evb_network_room && tmr_ev_valid && !tmr_ev_ready
      |-> ack_ev_valid || rx_ev_valid || host_ev_ready || !evb_spare_any);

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
  .ack_ev_valid     (ack_ev_valid),
  .ack_ev           (ack_ev),
  .rx_ev_valid      (rx_ev_valid),
  .host_ev_ready    (host_ev_ready),
  .s2_valid         (u_pipeline.s2_valid),
  .s2_ev            (u_pipeline.s2_ev),
  .s2_ctx           (u_pipeline.ram_rdata),
  .tmr_ev_valid     (tmr_ev_valid),
  .tmr_ev_ready     (tmr_ev_ready),
  .tmr_ev           (tmr_ev),
  .evb_network_room (u_event_buffer.spare_over_reserve),
  .evb_spare_any    (u_event_buffer.spare_any),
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
