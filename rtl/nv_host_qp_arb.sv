// Request arbiter of the QP table: errors, drain steps and commands by priority, then
// completions and fetches in turn
module nv_host_qp_arb
  import nv_pkg::*;
  import nv_host_pkg::*;
#(
    parameter type cq_req_t  = nv_cq_req_t,
    parameter type rcq_req_t = nv_rcq_req_t,
    parameter type cmd_t     = nv_host_cmd_t
) (
    input logic clk,
    input logic rst_n,
    input logic sweep_done,

    // Requests
    input  logic         cmd_valid,
    output logic         cmd_ready,
    input  cmd_t         cmd,
    input  logic         cq_req_valid,
    output logic         cq_req_ready,
    input  cq_req_t      cq_req,
    input  logic         rcq_req_valid,
    output logic         rcq_req_ready,
    input  rcq_req_t     rcq_req,
    output logic         flush_mark_valid,
    output qpn_t         flush_mark_qpn,
    input  logic         drain_op_valid,
    output logic         drain_op_ready,
    input  nv_drain_op_e drain_op,
    input  qpn_t         drain_qpn,
    input  logic         work_valid,
    output logic         work_pop,
    input  qpn_t         work_qpn,
    input  logic         fetch_credit,
    output logic         fetch_admit,

    // Errors
    input  logic gen_err_valid,
    input  qpn_t gen_err_qpn,
    input  logic cmpl_err_valid,
    output logic cmpl_err_ready,
    input  qpn_t cmpl_err_qpn,
    input  logic cmpl_err_send,
    input  logic fetch_err_valid,
    output logic fetch_err_ready,
    input  qpn_t fetch_err_qpn,

    // Credits of the outputs
    input logic range_ok,
    input logic ev_ok,

    // Granted operation
    output logic      op_valid,
    output nv_qp_op_t op
);

  // ERROR PORT
  // Errors take the pipeline ahead of every other request, so they cannot pile up here
  // however many QPs fail at once. Generator pulses have no ready and are registered. The
  // completion writer and the fetch hold their errors while a pulse is taken. A completion
  // writer error enters S0 in the cycle it is taken.
  logic gen_held;
  qpn_t gen_held_qpn;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_held <= 1'b0;
    end else begin
      gen_held <= gen_err_valid;
    end
  end

  always_ff @(posedge clk) begin
    gen_held_qpn <= gen_err_qpn;
  end

  assign cmpl_err_ready  = sweep_done && !gen_held;
  assign fetch_err_ready = cmpl_err_ready && !cmpl_err_valid;

  // ARBITRATION
  logic e_err;
  logic e_drain;
  logic e_cmd;
  logic e_cq;
  logic e_rcq;
  logic e_fetch;
  logic g_err;
  logic g_drain;
  logic g_cmd;
  logic g_cq;
  logic g_rcq;
  logic g_fetch;
  logic [2:0] rr_first;  // one-hot: completions, receive completions, fetch
  logic cq_is_mark;

  assign cq_is_mark = (cq_req.kind == CR_FLUSH_MARK);

  assign e_err = sweep_done && (gen_held || cmpl_err_valid || fetch_err_valid);
  assign e_drain = sweep_done && drain_op_valid &&
                   ((drain_op == DR_START) ? ev_ok :
                    ((drain_op == DR_SQ) || (drain_op == DR_RQ)) ? range_ok : 1'b1);
  assign e_cmd = sweep_done && cmd_valid && ((cmd.kind == HC_OPEN) ? ev_ok : 1'b1);
  assign e_cq    = sweep_done && cq_req_valid && !cq_is_mark &&
                   ((cq_req.kind == CR_SEND_DONE) ? range_ok : 1'b1);
  assign e_rcq = sweep_done && rcq_req_valid && range_ok;
  assign e_fetch = sweep_done && work_valid && fetch_credit;

  // The frequent requests take turns, from the one rr_first names upwards, then wrapping
  always_comb begin
    logic [2:0] frequent;
    logic [2:0] upper;
    logic [2:0] turn;
    g_err = e_err;
    g_drain = e_drain && !e_err;
    g_cmd = e_cmd && !e_err && !e_drain;
    frequent = (e_err || e_drain || e_cmd) ? 3'b000 : {e_fetch, e_rcq, e_cq};
    upper = frequent & ~(rr_first - 3'd1);
    turn = (upper != '0) ? (upper & (~upper + 3'd1)) : (frequent & (~frequent + 3'd1));
    {g_fetch, g_rcq, g_cq} = turn;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_first <= 3'b001;
    end else if (g_cq || g_rcq || g_fetch) begin
      rr_first <= {g_rcq, g_cq, g_fetch};
    end
  end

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
    op_valid  = g_err || g_drain || g_cmd || g_cq || g_rcq || g_fetch;
    if (g_err) begin
      op.kind = OP_ERROR;
      if (gen_held) begin
        op.qpn = gen_held_qpn;
      end else if (cmpl_err_valid) begin
        op.qpn = cmpl_err_qpn;
        if (cmpl_err_send) begin
          op.kind = OP_SEND_ERROR;
        end
      end else begin
        op.qpn = fetch_err_qpn;
      end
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
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  property held(valid, ready, data);
    valid && !ready |=> valid && $stable(
        data
    );
  endproperty

  a_one_grant :
  assert property ($onehot0({g_err, g_drain, g_cmd, g_cq, g_rcq, g_fetch}));
  a_turn_one_hot :
  assert property ($onehot(rr_first));
  a_pulse_taken :
  assert property (gen_held |-> g_err);
  a_cmpl_err_stable :
  assert property (held(cmpl_err_valid, cmpl_err_ready, cmpl_err_qpn));
  a_cmd_stable :
  assert property (held(cmd_valid, cmd_ready, cmd));
  a_cq_stable :
  assert property (held(cq_req_valid, cq_req_ready, cq_req));
  a_rcq_stable :
  assert property (held(rcq_req_valid, rcq_req_ready, rcq_req));
  a_fatal_has_cause :
  assert property (cq_req_valid && (cq_req.kind == CR_FATAL) |-> cq_req.status != ST_OK);
`endif

endmodule
