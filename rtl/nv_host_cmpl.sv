// Completion writer: CQ ring state and in-order completion entry writes
module nv_host_cmpl
  import nv_pkg::*;
  import nv_host_cmpl_pkg::*;
#(
    parameter nv_cfg_t CFG = NV_CFG_DEFAULT,
    parameter type job_t = nv_cpl_job_t,
    parameter type setup_t = nv_cq_setup_t,
    parameter type a_t = nv_axi_a_t,
    parameter type w_t = nv_axi_w_t,
    parameter type b_t = nv_axi_b_t,
    parameter type r_t = nv_axi_r_t
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    // Register side
    input  logic   cq_setup_valid,
    input  setup_t cq_setup,
    input  logic   cq_db_valid,
    input  cqn_t   cq_db_cqn,
    input  idx_t   cq_db_ci,
    // High bits are unused when num_cq is below 256, and such a CQ aliases.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cqn_t   cq_stat_cqn,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic   cq_stat_overrun,
    output logic   cq_stat_error,
    output idx_t   cq_stat_err_idx,
    output idx_t   cq_stat_pi,

    // Jobs
    input  logic job_valid,
    output logic job_ready,
    input  job_t job,
    output logic done_valid,
    output job_t done,
    output logic err_valid,
    input  logic err_ready,
    output qpn_t err_qpn,
    output logic err_send,
    input  logic err_first,   // two cycles after an error is taken: its QP was ready

    // AXI
    output logic cpl_ar_valid,
    input  logic cpl_ar_ready,
    output a_t   cpl_ar,
    input  logic cpl_r_valid,
    output logic cpl_r_ready,
    input  r_t   cpl_r,
    output logic cpl_aw_valid,
    input  logic cpl_aw_ready,
    output a_t   cpl_aw,
    output logic cpl_w_valid,
    input  logic cpl_w_ready,
    output w_t   cpl_w,
    input  logic cpl_b_valid,
    output logic cpl_b_ready,
    input  b_t   cpl_b,

    // Counters
    output logic       cnt_overrun,
    output logic       cnt_axi_error,
    output logic [1:0] cnt_cq_error    // entries not written, at most two a cycle
);

  // RING STATE AND SLOT ALLOCATION
  logic       trk_free;
  logic       admit;
  logic       rw_valid;
  logic       rw_answered;
  logic       rw_due;
  job_t       rw_job;
  slot_addr_t rw_slot;
  logic       rw_phase;
  idx_t       rw_ring_idx;
  logic       rw_taken;
  logic       set_err_valid;
  cqn_t       set_err_cqn;
  idx_t       set_err_idx;
  cqn_t       out_cqn;
  logic       out_err;
  logic       ring_cnt_cq_error;
  logic       write_cnt_cq_error;
  logic       s2_valid;
  logic       s2_rewrite;
  logic       s2_drop;
  logic       s2_phase;
  job_t       s2_job;
  trk_cqe_t   s2_cqe;

  nv_host_cmpl_ring #(
      .CFG    (CFG),
      .job_t  (job_t),
      .setup_t(setup_t)
  ) u_ring (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (init_done),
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
      .job_valid      (job_valid),
      .job_ready      (job_ready),
      .job            (job),
      .trk_free       (trk_free),
      .admit          (admit),
      .rw_valid       (rw_valid),
      .rw_answered    (rw_answered),
      .rw_due         (rw_due),
      .rw_job         (rw_job),
      .rw_slot        (rw_slot),
      .rw_phase       (rw_phase),
      .rw_ring_idx    (rw_ring_idx),
      .rw_taken       (rw_taken),
      .set_err_valid  (set_err_valid),
      .set_err_cqn    (set_err_cqn),
      .set_err_idx    (set_err_idx),
      .out_cqn        (out_cqn),
      .out_err        (out_err),
      .s2_valid       (s2_valid),
      .s2_rewrite     (s2_rewrite),
      .s2_drop        (s2_drop),
      .s2_phase       (s2_phase),
      .s2_job         (s2_job),
      .s2_cqe         (s2_cqe),
      .cnt_overrun    (cnt_overrun),
      .cnt_cq_error   (ring_cnt_cq_error)
  );

  // TRACKER, WR_ID READ AND ENTRY BUILD
  trk_ptr_t              tail;
  trk_ptr_t              head;
  logic                  head_drop;
  logic                  aw_issue;
  logic                  build_valid;
  logic                  build_load;
  logic     [TRK_AW-1:0] build_ptr;
  logic                  build_err;
  cqe_t                  build_cqe;
  line_t                 build_line;
  lane_t                 build_lane;
  cqn_t                  build_cqn;
  logic                  build_rewrite;
  idx_t                  build_ring_idx;

  nv_host_cmpl_entry #(
      .a_t(a_t),
      .r_t(r_t)
  ) u_entry (
      .clk           (clk),
      .rst_n         (rst_n),
      .s2_valid      (s2_valid),
      .s2_drop       (s2_drop),
      .s2_read_back  (s2_job.read_back),
      .s2_wqe_line   (s2_job.wqe_addr[ADDR_W-1:WQE_LOG]),
      .s2_cqe        (s2_cqe),
      .tail          (tail),
      .head          (head),
      .head_drop     (head_drop),
      .cpl_ar_valid  (cpl_ar_valid),
      .cpl_ar_ready  (cpl_ar_ready),
      .cpl_ar        (cpl_ar),
      .cpl_r_valid   (cpl_r_valid),
      .cpl_r_ready   (cpl_r_ready),
      .cpl_r         (cpl_r),
      .aw_issue      (aw_issue),
      .build_valid   (build_valid),
      .build_load    (build_load),
      .build_ptr     (build_ptr),
      .build_err     (build_err),
      .build_cqe     (build_cqe),
      .build_line    (build_line),
      .build_lane    (build_lane),
      .build_cqn     (build_cqn),
      .build_rewrite (build_rewrite),
      .build_ring_idx(build_ring_idx)
  );

  // ENTRY WRITE, DONE AND REWRITE
  nv_host_cmpl_write #(
      .job_t(job_t),
      .a_t  (a_t),
      .w_t  (w_t),
      .b_t  (b_t)
  ) u_write (
      .clk           (clk),
      .rst_n         (rst_n),
      .admit         (admit),
      .s2_valid      (s2_valid),
      .s2_rewrite    (s2_rewrite),
      .s2_phase      (s2_phase),
      .s2_job        (s2_job),
      .s2_slot_addr  (s2_cqe.slot_addr),
      .s2_ring_idx   (s2_cqe.ring_idx),
      .tail          (tail),
      .head          (head),
      .head_drop     (head_drop),
      .trk_free      (trk_free),
      .aw_issue      (aw_issue),
      .build_valid   (build_valid),
      .build_load    (build_load),
      .build_ptr     (build_ptr),
      .build_err     (build_err),
      .build_cqe     (build_cqe),
      .build_line    (build_line),
      .build_lane    (build_lane),
      .build_cqn     (build_cqn),
      .build_rewrite (build_rewrite),
      .build_ring_idx(build_ring_idx),
      .cpl_aw_valid  (cpl_aw_valid),
      .cpl_aw_ready  (cpl_aw_ready),
      .cpl_aw        (cpl_aw),
      .cpl_w_valid   (cpl_w_valid),
      .cpl_w_ready   (cpl_w_ready),
      .cpl_w         (cpl_w),
      .cpl_b_valid   (cpl_b_valid),
      .cpl_b_ready   (cpl_b_ready),
      .cpl_b         (cpl_b),
      .rw_valid      (rw_valid),
      .rw_answered   (rw_answered),
      .rw_due        (rw_due),
      .rw_job        (rw_job),
      .rw_slot       (rw_slot),
      .rw_phase      (rw_phase),
      .rw_ring_idx   (rw_ring_idx),
      .rw_taken      (rw_taken),
      .set_err_valid (set_err_valid),
      .set_err_cqn   (set_err_cqn),
      .set_err_idx   (set_err_idx),
      .out_cqn       (out_cqn),
      .out_err       (out_err),
      .done_valid    (done_valid),
      .done          (done),
      .err_valid     (err_valid),
      .err_ready     (err_ready),
      .err_qpn       (err_qpn),
      .err_send      (err_send),
      .err_first     (err_first),
      .cnt_axi_error (cnt_axi_error),
      .cnt_cq_error  (write_cnt_cq_error)
  );

  assign cnt_cq_error = 2'(ring_cnt_cq_error) + 2'(write_cnt_cq_error);

`ifndef SYNTHESIS
  a_entry_pointer :
  assert property (@(posedge clk) disable iff (!rst_n) build_load |-> build_valid);
`endif

endmodule
