// QP table: state pipeline of lifecycle, work-queue indices and completion ranges
module nv_host_qp
  import nv_pkg::*;
  import nv_host_pkg::*;
  import nv_host_qp_pkg::*;
#(
    parameter nv_cfg_t CFG = NV_CFG_DEFAULT,
    parameter type cq_req_t = nv_cq_req_t,
    parameter type rcq_req_t = nv_rcq_req_t,
    parameter type tmpl_wr_t = nv_tmpl_wr_t,
    parameter type rcv_init_t = nv_rcv_init_t,
    parameter type ev_t = nv_event_t,
    parameter type cmd_t = nv_host_cmd_t,
    parameter type rsp_t = nv_host_rsp_t,
    parameter type setup_t = nv_qp_setup_t,
    parameter type burst_t = nv_fetch_burst_t,
    parameter type range_t = nv_cpl_range_t,
    parameter int unsigned EV_CREDIT_W = 2,
    parameter int unsigned RANGE_CREDIT_W = 4,
    localparam int unsigned QPN_AW = $clog2(CFG.num_qp)
) (
    input  logic clk,
    input  logic rst_n,
    output logic sweep_done,

    // Register commands
    input  logic   cmd_valid,
    output logic   cmd_ready,
    input  cmd_t   cmd,
    input  setup_t setup,
    output logic   rsp_valid,
    output rsp_t   rsp,

    // Pipeline and placement requests
    input  logic     cq_req_valid,
    output logic     cq_req_ready,
    input  cq_req_t  cq_req,
    input  logic     rcq_req_valid,
    output logic     rcq_req_ready,
    input  rcq_req_t rcq_req,
    output logic     flush_mark_valid,
    output qpn_t     flush_mark_qpn,

    // Errors
    input  logic gen_err_valid,
    input  qpn_t gen_err_qpn,
    input  logic cmpl_err_valid,
    output logic cmpl_err_ready,
    input  qpn_t cmpl_err_qpn,
    input  logic cmpl_err_send,
    output logic cmpl_err_first,   // the QP of the error taken two cycles before was ready
    input  logic fetch_err_valid,
    output logic fetch_err_ready,
    input  qpn_t fetch_err_qpn,
    output logic fetch_err_done,

    // Drain steps
    input  logic         drain_op_valid,
    output logic         drain_op_ready,
    input  nv_drain_op_e drain_op,
    input  qpn_t         drain_qpn,
    output logic         drain_push_valid,
    output qpn_t         drain_push_qpn,

    // Work-entry fetch
    input  logic   fetch_credit,
    output logic   fetch_admit,
    output logic   burst_valid,
    output burst_t burst,
    output logic   burst_refund,
    input  logic   fetch_rd_valid,
    input  qpn_t   fetch_rd_qpn,
    output logic   fetch_rd_ready,

    // Completion ranges
    input  logic   [RANGE_CREDIT_W-1:0] range_credit,
    output logic                        range_valid,
    output range_t                      range,

    // QP commands to the event buffer
    input  logic [EV_CREDIT_W-1:0] ev_credit,
    output logic                   ev_valid,
    output ev_t                    ev,

    // Writes into placement and the generator
    output logic      tmpl_wr_valid,
    output tmpl_wr_t  tmpl_wr,
    output logic      rcv_init_valid,
    output rcv_init_t rcv_init,

    // Parser lookup
    input  logic qps_rd_valid,
    input  qpn_t qps_rd_qpn,
    output logic qps_rd_ready,

    // Counter pulses
    output logic cnt_db_ignored,
    output logic cnt_cmd_refused
);

  localparam int unsigned SLOTS = CFG.wqe_slots;
  localparam int unsigned WORD_W = $bits(nv_qp_word_t);

  function automatic logic uses_range(input nv_qp_op_e kind);
    return (kind == OP_SEND_DONE) || (kind == OP_RECV_DONE) || (kind == OP_DRAIN_SQ) ||
      (kind == OP_DRAIN_RQ);
  endfunction

  function automatic logic uses_ev(input nv_qp_op_e kind);
    return (kind == OP_OPEN) || (kind == OP_DRAIN_START);
  endfunction

  // PIPELINE REGISTERS
  logic rd_valid;
  nv_qp_op_t rd_op;
  logic rd_hit1;  // the next operation ahead has the same QP
  logic rd_hit2;
  logic rd_hit3;
  logic s1_valid;
  nv_qp_op_t s1_op;
  nv_qp_word_t cur;  // with the writes of the operations ahead
  nv_qp_word_t nxt;
  logic s2_valid;
  qpn_t s2_qpn;
  nv_qp_word_t s2_word;
  logic s2_we;
  nv_qp_word_t s3_word;

  // CREDITS
  logic range_ok;
  logic ev_ok;
  logic [1:0] range_busy;
  logic [1:0] ev_busy;
  logic s0_valid;
  nv_qp_op_t s0_op;
  logic work_push;
  qpn_t work_push_qpn;

  // An operation holds its credit from the grant until its output is counted. The holders are
  // counted a cycle ahead, so that the grant does not wait on the stage registers' decode.
  logic [2:0] range_hold;  // granted, in the read stage, in S1
  logic [2:0] ev_hold;

  assign range_hold[0] = s0_valid && uses_range(s0_op.kind);
  assign range_hold[1] = rd_valid && uses_range(rd_op.kind);
  assign range_hold[2] = s1_valid && uses_range(s1_op.kind);
  assign ev_hold[0]    = s0_valid && uses_ev(s0_op.kind);
  assign ev_hold[1]    = rd_valid && uses_ev(rd_op.kind);
  assign ev_hold[2]    = s1_valid && uses_ev(s1_op.kind);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_busy <= '0;
      ev_busy    <= '0;
    end else begin
      range_busy <= 2'(range_hold[0]) + 2'(range_hold[1]) + 2'(range_hold[2]);
      ev_busy    <= 2'(ev_hold[0]) + 2'(ev_hold[1]) + 2'(ev_hold[2]);
    end
  end

  assign range_ok = RANGE_CREDIT_W'(range_busy) < range_credit;
  assign ev_ok = EV_CREDIT_W'(ev_busy) < ev_credit;

  // WORK LIST
  logic work_valid;
  logic work_pop;
  qpn_t work_qpn;
  logic work_in_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // A QP is listed at most once, so the list cannot overflow.
  logic [$clog2(CFG.num_qp+2)-1:0] work_count;
  /* verilator lint_on UNUSEDSIGNAL */

  nv_ram_fifo #(
      .T    (qpn_t),
      .DEPTH(CFG.num_qp)
  ) u_work_list (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (work_push),
      .in_ready (work_in_ready),
      .in_data  (work_push_qpn),
      .out_valid(work_valid),
      .out_ready(work_pop),
      .out_data (work_qpn),
      .count    (work_count)
  );

  // ARBITRATION
  nv_host_qp_arb #(
      .cq_req_t (cq_req_t),
      .rcq_req_t(rcq_req_t),
      .cmd_t    (cmd_t)
  ) u_arb (
      .clk             (clk),
      .rst_n           (rst_n),
      .sweep_done      (sweep_done),
      .cmd_valid       (cmd_valid),
      .cmd_ready       (cmd_ready),
      .cmd             (cmd),
      .cq_req_valid    (cq_req_valid),
      .cq_req_ready    (cq_req_ready),
      .cq_req          (cq_req),
      .rcq_req_valid   (rcq_req_valid),
      .rcq_req_ready   (rcq_req_ready),
      .rcq_req         (rcq_req),
      .flush_mark_valid(flush_mark_valid),
      .flush_mark_qpn  (flush_mark_qpn),
      .drain_op_valid  (drain_op_valid),
      .drain_op_ready  (drain_op_ready),
      .drain_op        (drain_op),
      .drain_qpn       (drain_qpn),
      .work_valid      (work_valid),
      .work_pop        (work_pop),
      .work_qpn        (work_qpn),
      .fetch_credit    (fetch_credit),
      .fetch_admit     (fetch_admit),
      .gen_err_valid   (gen_err_valid),
      .gen_err_qpn     (gen_err_qpn),
      .cmpl_err_valid  (cmpl_err_valid),
      .cmpl_err_ready  (cmpl_err_ready),
      .cmpl_err_qpn    (cmpl_err_qpn),
      .cmpl_err_send   (cmpl_err_send),
      .fetch_err_valid (fetch_err_valid),
      .fetch_err_ready (fetch_err_ready),
      .fetch_err_qpn   (fetch_err_qpn),
      .range_ok        (range_ok),
      .ev_ok           (ev_ok),
      .op_valid        (s0_valid),
      .op              (s0_op)
  );

  // STATE RAM
  logic                     sweeping;
  logic        [QPN_AW-1:0] sweep_qpn;
  logic                     ram_we;
  logic        [QPN_AW-1:0] ram_waddr;
  nv_qp_word_t              ram_wdata;
  logic        [WORD_W-1:0] ram_rdata;
  logic                     flag_we;
  logic                     flag_parser;
  logic                     flag_fetch;
  logic                     s2_flag_we;
  logic                     s2_parser_bit;
  logic                     s2_fetch_bit;

  assign ram_we      = sweeping || (s2_valid && s2_we);
  assign ram_waddr   = sweeping ? sweep_qpn : s2_qpn[QPN_AW-1:0];
  assign ram_wdata   = sweeping ? '0 : s2_word;
  assign flag_we     = sweeping || (s2_valid && s2_flag_we);
  assign flag_parser = !sweeping && s2_parser_bit;
  assign flag_fetch  = !sweeping && s2_fetch_bit;

  nv_ram_1r1w #(
      .DEPTH(CFG.num_qp),
      .WIDTH(WORD_W)
  ) u_state (
      .clk  (clk),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata),
      .re   (s0_valid),
      .raddr(s0_op.qpn[QPN_AW-1:0]),
      .rdata(ram_rdata)
  );

  // SWEEP
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweeping   <= 1'b1;
      sweep_qpn  <= '0;
      sweep_done <= 1'b0;
    end else if (sweeping) begin
      sweep_qpn <= sweep_qpn + 1'b1;
      if (sweep_qpn == QPN_AW'(CFG.num_qp - 1)) begin
        sweeping   <= 1'b0;
        sweep_done <= 1'b1;
      end
    end
  end

  // READY FLAGS
  // The parser sees a QP only once its context is open, the fetch path while it is ready.
  logic qps_in_range;
  logic fetch_in_range;
  logic qps_rdata;
  logic fetch_rdata;

  nv_ram_1r1w #(
      .DEPTH(CFG.num_qp),
      .WIDTH(1)
  ) u_parser_ready (
      .clk  (clk),
      .we   (flag_we),
      .waddr(ram_waddr),
      .wdata(flag_parser),
      .re   (qps_rd_valid),
      .raddr(qps_rd_qpn[QPN_AW-1:0]),
      .rdata(qps_rdata)
  );

  nv_ram_1r1w #(
      .DEPTH(CFG.num_qp),
      .WIDTH(1)
  ) u_fetch_ready (
      .clk  (clk),
      .we   (flag_we),
      .waddr(ram_waddr),
      .wdata(flag_fetch),
      .re   (fetch_rd_valid),
      .raddr(fetch_rd_qpn[QPN_AW-1:0]),
      .rdata(fetch_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qps_in_range   <= 1'b0;
      fetch_in_range <= 1'b0;
    end else begin
      qps_in_range   <= sweep_done && (32'(qps_rd_qpn) < CFG.num_qp);
      fetch_in_range <= sweep_done && (32'(fetch_rd_qpn) < CFG.num_qp);
    end
  end

  assign qps_rd_ready   = qps_in_range && qps_rdata;
  assign fetch_rd_ready = fetch_in_range && fetch_rdata;

  // READ STAGE
  // The RAM word lacks the writes of the three operations ahead, which were still in flight
  // when it was read. They are merged in here, the nearest one's word as S1 makes it, so that
  // S1 starts from a register. A completion writer error is answered from this word, two
  // cycles after it was taken.
  nv_qp_word_t rd_word;

  always_comb begin
    if (rd_hit1) begin
      rd_word = nxt;
    end else if (rd_hit2) begin
      rd_word = s2_word;
    end else if (rd_hit3) begin
      rd_word = s3_word;
    end else begin
      rd_word = nv_qp_word_t'(ram_rdata);
    end
  end

  // S1: DECIDE
  nv_qp_action_t action;
  range_t        n_range_data;
  burst_t        n_burst_data;

  nv_host_qp_decode #(
      .CFG    (CFG),
      .setup_t(setup_t),
      .burst_t(burst_t),
      .range_t(range_t)
  ) u_decode (
      .op        (s1_op),
      .cur       (cur),
      .setup     (setup),
      .nxt       (nxt),
      .action    (action),
      .range_data(n_range_data),
      .burst_data(n_burst_data)
  );

  // STAGE AND OUTPUT REGISTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid         <= 1'b0;
      rd_hit1          <= 1'b0;
      rd_hit2          <= 1'b0;
      rd_hit3          <= 1'b0;
      s1_valid         <= 1'b0;
      s2_valid         <= 1'b0;
      s2_we            <= 1'b0;
      s2_flag_we       <= 1'b0;
      rsp_valid        <= 1'b0;
      range_valid      <= 1'b0;
      burst_valid      <= 1'b0;
      burst_refund     <= 1'b0;
      ev_valid         <= 1'b0;
      tmpl_wr_valid    <= 1'b0;
      rcv_init_valid   <= 1'b0;
      drain_push_valid <= 1'b0;
      work_push        <= 1'b0;
      fetch_err_done   <= 1'b0;
      cmpl_err_first   <= 1'b0;
      cnt_db_ignored   <= 1'b0;
      cnt_cmd_refused  <= 1'b0;
    end else begin
      rd_valid <= s0_valid;
      rd_hit1 <= s0_valid && rd_valid && (rd_op.qpn == s0_op.qpn);
      rd_hit2 <= s0_valid && s1_valid && (s1_op.qpn == s0_op.qpn);
      rd_hit3 <= s0_valid && s2_valid && (s2_qpn == s0_op.qpn);
      s1_valid <= rd_valid;
      s2_valid <= s1_valid;
      s2_we <= s1_valid && action.we;
      s2_flag_we <= s1_valid && action.flag_we;
      rsp_valid <= s1_valid && action.rsp;
      range_valid <= s1_valid && action.range;
      burst_valid <= s1_valid && action.burst;
      burst_refund <= s1_valid && action.refund;
      ev_valid <= s1_valid && action.ev;
      tmpl_wr_valid <= s1_valid && action.tmpl;
      rcv_init_valid <= s1_valid && action.rcv;
      drain_push_valid <= s1_valid && action.drain;
      work_push <= s1_valid && action.work;
      fetch_err_done   <= s1_valid && (s1_op.qpn == fetch_err_qpn) &&
                          ((s1_op.kind == OP_ERROR) || (s1_op.kind == OP_SEND_ERROR));
      cmpl_err_first <= rd_valid && (rd_word.state == QPS_READY);
      cnt_db_ignored <= s1_valid && action.db_ignored;
      cnt_cmd_refused <= s1_valid && action.refused;
    end
  end

  always_ff @(posedge clk) begin
    rd_op                  <= s0_op;
    s1_op                  <= rd_op;
    cur                    <= rd_word;
    s2_qpn                 <= s1_op.qpn;
    s2_word                <= nxt;
    s2_parser_bit          <= action.parser_bit;
    s2_fetch_bit           <= (nxt.state == QPS_READY);
    s3_word                <= s2_word;
    rsp.ok                 <= action.ok;
    rsp.state              <= cur.state;
    rsp.cause              <= cur.cause;
    range                  <= n_range_data;
    burst                  <= n_burst_data;
    drain_push_qpn         <= s1_op.qpn;
    work_push_qpn          <= s1_op.qpn;
    ev                     <= '0;
    ev.kind                <= EV_QP_CMD;
    ev.qpn                 <= s1_op.qpn;
    ev.body.qp_cmd.op      <= action.ev_open ? QPC_OPEN : QPC_FLUSH;
    ev.body.qp_cmd.mtu_log <= action.ev_open ? setup.mtu_log : '0;
    ev.body.qp_cmd.snd_psn <= action.ev_open ? setup.sq_psn : '0;
    tmpl_wr.qpn            <= s1_op.qpn;
    tmpl_wr.peer_qpn       <= setup.peer_qpn;
    tmpl_wr.peer_ip        <= setup.peer_ip;
    tmpl_wr.mtu_log        <= setup.mtu_log;
    rcv_init.qpn           <= s1_op.qpn;
    rcv_init.open          <= action.rcv_open;
    rcv_init.rcv_psn       <= action.rcv_open ? setup.rq_psn : '0;
  end

`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_work_room :
  assert property (work_push |-> work_in_ready);
  a_no_op_in_sweep :
  assert property (sweeping |-> !s0_valid);
  // Only fetched send entries complete, and receive completions come in RQ order
  a_send_done_fetched :
  assert property (s1_valid && (s1_op.kind == OP_SEND_DONE) && nv_qp_live(
      cur.state
  ) |-> (idx_t'(s1_op.idx - cur.sq_ci) <= idx_t'(cur.sq_fi - cur.sq_ci)));
  a_recv_in_order :
  assert property (s1_valid && (s1_op.kind == OP_RECV_DONE) && nv_qp_live(
      cur.state
  ) |-> (s1_op.idx == cur.rq_ci) && (cur.rq_ci != cur.rq_fi));
  a_recv_live :
  assert property (s1_valid && ((s1_op.kind == OP_RECV_DONE) || (s1_op.kind == OP_SEND_DONE)) |->
    nv_qp_live(
      cur.state
  ));
  a_fetch_listed :
  assert property (s1_valid && (s1_op.kind == OP_FETCH) |-> cur.listed);
  a_slots_bound :
  assert property (s1_valid && nv_qp_live(
      cur.state
  ) |-> (idx_t'(cur.sq_fi - cur.sq_ci) <= IDX_W'(SLOTS)) &&
      (idx_t'(cur.rq_fi - cur.rq_ci) <= IDX_W'(SLOTS)));
  a_drain_ops_draining :
  assert property (s1_valid && ((s1_op.kind == OP_DRAIN_START) || (s1_op.kind == OP_DRAIN_SQ) ||
    (s1_op.kind == OP_DRAIN_RQ) || (s1_op.kind == OP_DRAIN_END)) |-> cur.state == QPS_DRAINING);
`endif

endmodule
