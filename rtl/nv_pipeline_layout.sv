// Protocol pipeline at the layout size of the configuration
module nv_pipeline_layout
  import nv_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  nv_csr_cfg_t   csr,
    output logic          init_done,
    input  logic          ev_valid,
    input  nv_deq_event_t ev,
    output logic          ret_valid,
    output qpn_t          ret_qpn,
    output logic          ret_last,
    output logic          disp_ok,
    output logic          txn_rd_valid,
    output qpn_t          txn_rd_qpn,
    input  psn_t          txn_rd_psn,
    output qpn_t          held_qpn,
    input  logic          held,
    output logic          gen_instr_valid,
    input  logic          gen_instr_ready,
    output nv_gen_instr_t gen_instr,
    output logic          tmr_cmd_valid,
    input  logic          tmr_cmd_ready,
    output nv_tmr_cmd_t   tmr_cmd,
    output logic          cq_req_valid,
    input  logic          cq_req_ready,
    output nv_cq_req_t    cq_req,
    input  logic          confirm_done_valid,
    input  nv_confirm_t   confirm_done,
    output nv_cnt_vec_t   cnt_inc
);

  nv_pipeline #(
      .CFG(NV_CFG_LAYOUT)
  ) u_pipeline (
      .clk               (clk),
      .rst_n             (rst_n),
      .csr               (csr),
      .init_done         (init_done),
      .ev_valid          (ev_valid),
      .ev                (ev),
      .ret_valid         (ret_valid),
      .ret_qpn           (ret_qpn),
      .ret_last          (ret_last),
      .disp_ok           (disp_ok),
      .txn_rd_valid      (txn_rd_valid),
      .txn_rd_qpn        (txn_rd_qpn),
      .txn_rd_psn        (txn_rd_psn),
      .held_qpn          (held_qpn),
      .held              (held),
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
      .cnt_inc           (cnt_inc)
  );

endmodule
