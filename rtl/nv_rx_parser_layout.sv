// Receive parser at the layout size of the configuration
module nv_rx_parser_layout
  import nv_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  nv_csr_cfg_t                 csr,
    input  logic                        init_done,
    input  logic                        rx_tvalid,
    output logic                        rx_tready,
    input  logic           [DATA_W-1:0] rx_tdata,
    input  logic           [KEEP_W-1:0] rx_tkeep,
    input  logic                        rx_tlast,
    input  logic                        rx_tuser,
    output logic                        qps_rd_valid,
    output qpn_t                        qps_rd_qpn,
    input  logic                        qps_rd_ready,
    output logic                        cred_req_valid,
    output nv_credit_req_t              cred_req,
    input  logic                        cred_rsp_valid,
    input  logic                        cred_rsp_ok,
    output logic                        ack_ev_valid,
    input  logic                        ack_ev_ready,
    output nv_event_t                   ack_ev,
    output logic                        pkt_valid,
    input  logic                        pkt_ready,
    output nv_rx_pkt_t                  pkt,
    output logic                        beat_valid,
    input  logic                        beat_ready,
    output nv_rx_beat_t                 beat,
    output nv_cnt_vec_t                 cnt_inc
);

  nv_rx_parser #(
      .CFG(NV_CFG_LAYOUT)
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
      .cnt_inc       (cnt_inc)
  );

endmodule
