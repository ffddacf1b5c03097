// Request intake of the QP pipeline: error queues, work list and one grant a cycle
module nv_host_qp_arb
  import nv_pkg::*;
  import nv_host_pkg::*;
#(
    parameter nv_cfg_t CFG = NV_CFG_DEFAULT,
    parameter type cq_req_t = nv_cq_req_t,
    parameter type rcq_req_t = nv_rcq_req_t,
    parameter type cmd_t = nv_host_cmd_t
) (
    input logic clk,
    input logic rst_n,
    input logic sweep_done,

    // Sources
    input  logic         cmd_valid,
    output logic         cmd_ready,
    input  cmd_t         cmd,
    input  logic         cq_req_valid,
    output logic         cq_req_ready,
    input  cq_req_t      cq_req,
    output logic         flush_mark_valid,
    output qpn_t         flush_mark_qpn,
    input  logic         rcq_req_valid,
    output logic         rcq_req_ready,
    input  rcq_req_t     rcq_req,
    input  logic         gen_err_valid,
    input  qpn_t         gen_err_qpn,
    input  logic         cmpl_err_valid,
    input  qpn_t         cmpl_err_qpn,
    input  logic         fetch_err_valid,
    output logic         fetch_err_ready,
    input  qpn_t         fetch_err_qpn,
    input  logic         drain_op_valid,
    output logic         drain_op_ready,
    input  nv_drain_op_e drain_op,
    input  qpn_t         drain_qpn,
    input  logic         fetch_credit,
    output logic         fetch_admit,

    // QPs put on the work list by the pipeline
    input logic work_push,
    input qpn_t work_push_qpn,

    // Room for what the operation may produce
    input logic range_ok,
    input logic ev_ok,

    output logic      op_valid,
    output nv_qp_op_t op
);

  localparam int unsigned ERR_DEPTH = 8;

  // ERROR PULSE QUEUES
  // The generator and the completion writer report errors without a ready, so the pulses wait
  // here. Errors are granted first; only a run of more than eight distinct QPs fills a queue.
  logic gen_q_valid;
  logic gen_q_ready;
  qpn_t gen_q_qpn;
  logic gen_q_push;
  qpn_t gen_last;
  logic [$clog2(ERR_DEPTH+1)-1:0] gen_q_count;
  logic cmpl_q_valid;
  logic cmpl_q_ready;
  qpn_t cmpl_q_qpn;
  logic cmpl_q_push;
  qpn_t cmpl_last;
  logic [$clog2(ERR_DEPTH+1)-1:0] cmpl_q_count;
  logic gen_q_in_ready;
  logic cmpl_q_in_ready;

  // A pulse for the QP that was pushed last and is still queued adds nothing.
  assign gen_q_push  = gen_err_valid && !((gen_q_count != '0) && (gen_err_qpn == gen_last));
  assign cmpl_q_push = cmpl_err_valid && !((cmpl_q_count != '0) && (cmpl_err_qpn == cmpl_last));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_last  <= '0;
      cmpl_last <= '0;
    end else begin
      if (gen_q_push) begin
        gen_last <= gen_err_qpn;
      end
      if (cmpl_q_push) begin
        cmpl_last <= cmpl_err_qpn;
      end
    end
  end

  nv_fifo #(
      .T    (qpn_t),
      .DEPTH(ERR_DEPTH)
  ) u_gen_err (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (gen_q_push),
      .in_ready (gen_q_in_ready),
      .in_data  (gen_err_qpn),
      .out_valid(gen_q_valid),
      .out_ready(gen_q_ready),
      .out_data (gen_q_qpn),
      .count    (gen_q_count)
  );

  nv_fifo #(
      .T    (qpn_t),
      .DEPTH(ERR_DEPTH)
  ) u_cmpl_err (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmpl_q_push),
      .in_ready (cmpl_q_in_ready),
      .in_data  (cmpl_err_qpn),
      .out_valid(cmpl_q_valid),
      .out_ready(cmpl_q_ready),
      .out_data (cmpl_q_qpn),
      .count    (cmpl_q_count)
  );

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
  logic e_gen;
  logic e_cmpl;
  logic e_ferr;
  logic e_drain;
  logic e_cmd;
  logic e_cq;
  logic e_rcq;
  logic e_fetch;
  logic g_gen;
  logic g_cmpl;
  logic g_ferr;
  logic g_drain;
  logic g_cmd;
  logic g_cq;
  logic g_rcq;
  logic g_fetch;
  logic [1:0] rr_ptr;  // 0 completions, 1 receive completions, 2 fetch first
  logic cq_is_mark;

  assign cq_is_mark = (cq_req.kind == CR_FLUSH_MARK);

  assign e_gen = sweep_done && gen_q_valid;
  assign e_cmpl = sweep_done && cmpl_q_valid;
  assign e_ferr = sweep_done && fetch_err_valid;
  assign e_drain = sweep_done && drain_op_valid &&
                   ((drain_op == DR_START) ? ev_ok :
                    ((drain_op == DR_SQ) || (drain_op == DR_RQ)) ? range_ok : 1'b1);
  assign e_cmd = sweep_done && cmd_valid && ((cmd.kind == HC_OPEN) ? ev_ok : 1'b1);
  assign e_cq    = sweep_done && cq_req_valid && !cq_is_mark &&
                   ((cq_req.kind == CR_SEND_DONE) ? range_ok : 1'b1);
  assign e_rcq = sweep_done && rcq_req_valid && range_ok;
  assign e_fetch = sweep_done && work_valid && fetch_credit;

  always_comb begin
    logic rare;
    g_gen   = e_gen;
    g_cmpl  = e_cmpl && !e_gen;
    g_ferr  = e_ferr && !e_gen && !e_cmpl;
    g_drain = e_drain && !e_gen && !e_cmpl && !e_ferr;
    g_cmd   = e_cmd && !e_gen && !e_cmpl && !e_ferr && !e_drain;
    rare    = e_gen || e_cmpl || e_ferr || e_drain || e_cmd;
    g_cq    = 1'b0;
    g_rcq   = 1'b0;
    g_fetch = 1'b0;
    if (!rare) begin
      unique case (rr_ptr)
        2'd1: begin
          g_rcq   = e_rcq;
          g_fetch = e_fetch && !e_rcq;
          g_cq    = e_cq && !e_rcq && !e_fetch;
        end
        2'd2: begin
          g_fetch = e_fetch;
          g_cq    = e_cq && !e_fetch;
          g_rcq   = e_rcq && !e_fetch && !e_cq;
        end
        default: begin
          g_cq    = e_cq;
          g_rcq   = e_rcq && !e_cq;
          g_fetch = e_fetch && !e_cq && !e_rcq;
        end
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_ptr <= 2'd0;
    end else if (g_cq) begin
      rr_ptr <= 2'd1;
    end else if (g_rcq) begin
      rr_ptr <= 2'd2;
    end else if (g_fetch) begin
      rr_ptr <= 2'd0;
    end
  end

  assign gen_q_ready      = g_gen;
  assign cmpl_q_ready     = g_cmpl;
  assign fetch_err_ready  = g_ferr;
  assign drain_op_ready   = g_drain;
  assign cmd_ready        = g_cmd;
  assign cq_req_ready     = cq_is_mark || g_cq;
  assign rcq_req_ready    = g_rcq;
  assign work_pop         = g_fetch;
  assign fetch_admit      = g_fetch;
  assign flush_mark_valid = cq_req_valid && cq_is_mark;
  assign flush_mark_qpn   = cq_req.qpn;

  // OPERATION SELECT
  always_comb begin
    op        = '0;
    op.status = ST_DMA_ERROR;
    op_valid  = g_gen || g_cmpl || g_ferr || g_drain || g_cmd || g_cq || g_rcq || g_fetch;
    if (g_gen) begin
      op.kind = OP_ERROR;
      op.qpn  = gen_q_qpn;
    end else if (g_cmpl) begin
      op.kind = OP_ERROR;
      op.qpn  = cmpl_q_qpn;
    end else if (g_ferr) begin
      op.kind = OP_FETCH_ERROR;
      op.qpn  = fetch_err_qpn;
    end else if (g_drain) begin
      op.qpn = drain_qpn;
      unique case (drain_op)
        DR_START: op.kind = OP_DRAIN_START;
        DR_SQ:    op.kind = OP_DRAIN_SQ;
        DR_RQ:    op.kind = OP_DRAIN_RQ;
        default:  op.kind = OP_DRAIN_END;
      endcase
    end else if (g_cmd) begin
      op.qpn = cmd.qpn;
      op.idx = cmd.pi;
      unique case (cmd.kind)
        HC_OPEN:  op.kind = OP_OPEN;
        HC_RESET: op.kind = OP_RESET;
        HC_SQ_DB: op.kind = OP_SQ_DB;
        HC_RQ_DB: op.kind = OP_RQ_DB;
        default:  op.kind = OP_STAT;
      endcase
    end else if (g_cq) begin
      op.qpn    = cq_req.qpn;
      op.idx    = cq_req.upto_idx;
      op.mask   = cq_req.lenerr_mask;
      op.status = cq_req.status;
      unique case (cq_req.kind)
        CR_SEND_DONE: op.kind = OP_SEND_DONE;
        CR_OPEN_DONE: op.kind = OP_OPEN_DONE;
        default:      op.kind = OP_ERROR;
      endcase
    end else if (g_rcq) begin
      op.kind   = OP_RECV_DONE;
      op.qpn    = rcq_req.qpn;
      op.idx    = rcq_req.rq_idx;
      op.bytes  = rcq_req.bytes;
      op.status = rcq_req.status;
    end else if (g_fetch) begin
      op.kind = OP_FETCH;
      op.qpn  = work_qpn;
    end
  end


`ifndef SYNTHESIS
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {g_gen, g_cmpl, g_ferr, g_drain, g_cmd, g_cq, g_rcq, g_fetch}
  ));
  a_err_fifo_gen :
  assert property (@(posedge clk) disable iff (!rst_n) gen_q_push |-> gen_q_in_ready);
  a_err_fifo_cmpl :
  assert property (@(posedge clk) disable iff (!rst_n) cmpl_q_push |-> cmpl_q_in_ready);
  a_work_room :
  assert property (@(posedge clk) disable iff (!rst_n) work_push |-> work_in_ready);
  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd
  ));
  a_cq_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    cq_req_valid && !cq_req_ready |=> cq_req_valid && $stable(
      cq_req
  ));
  a_rcq_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rcq_req_valid && !rcq_req_ready |=> rcq_req_valid && $stable(
      rcq_req
  ));
  a_fatal_has_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    cq_req_valid && (cq_req.kind == CR_FATAL) |-> cq_req.status != ST_OK);
`endif

endmodule
