// Scheduler at the layout size of the configuration
module nv_scheduler_layout
  import nv_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic notice_valid,
    input  qpn_t notice_qpn,
    input  logic ret_valid,
    input  qpn_t ret_qpn,
    input  logic ret_last,
    input  logic disp_ok,
    output logic deq_valid,
    output qpn_t deq_qpn
);

  nv_scheduler #(
      .CFG(NV_CFG_LAYOUT)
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

endmodule
