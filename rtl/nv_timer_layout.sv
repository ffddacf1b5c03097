// Timer at the layout size of the configuration
module nv_timer_layout
  import nv_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  nv_csr_cfg_t csr,
    output logic        init_done,
    input  logic        cmd_valid,
    output logic        cmd_ready,
    input  nv_tmr_cmd_t cmd,
    output logic        ev_valid,
    input  logic        ev_ready,
    output nv_event_t   ev
);

  nv_timer #(
      .CFG(NV_CFG_LAYOUT)
  ) u_timer (
      .clk      (clk),
      .rst_n    (rst_n),
      .csr      (csr),
      .init_done(init_done),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .cmd      (cmd),
      .ev_valid (ev_valid),
      .ev_ready (ev_ready),
      .ev       (ev)
  );

endmodule
