// Event buffer at the layout size of the configuration
module nv_event_buffer_layout
  import nv_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  nv_csr_cfg_t    csr,
    output logic           init_done,
    input  logic           cred_req_valid,
    input  nv_credit_req_t cred_req,
    output logic           cred_rsp_valid,
    output logic           cred_rsp_ok,
    input  logic           ack_ev_valid,
    output logic           ack_ev_ready,
    input  nv_event_t      ack_ev,
    input  logic           rx_ev_valid,
    output logic           rx_ev_ready,
    input  nv_rx_event_t   rx_ev,
    input  logic           tmr_ev_valid,
    output logic           tmr_ev_ready,
    input  nv_event_t      tmr_ev,
    input  logic           host_ev_valid,
    output logic           host_ev_ready,
    input  nv_event_t      host_ev,
    output logic           notice_valid,
    output qpn_t           notice_qpn,
    input  logic           deq_valid,
    input  qpn_t           deq_qpn,
    output logic           out_valid,
    output nv_deq_event_t  out_ev,
    output nv_cnt_vec_t    cnt_inc
);

  nv_event_buffer #(
      .CFG(NV_CFG_LAYOUT)
  ) u_event_buffer (
      .clk           (clk),
      .rst_n         (rst_n),
      .csr           (csr),
      .init_done     (init_done),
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
      .out_valid     (out_valid),
      .out_ev        (out_ev),
      .cnt_inc       (cnt_inc)
  );

endmodule
