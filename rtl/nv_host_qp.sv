// Request arbiter and QP state pipeline: lifecycle, work-queue indices and completion ranges
module nv_host_qp
  import nv_pkg::*;
  import nv_host_pkg::*;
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
  localparam int unsigned SLOT_CNT_W = $clog2(SLOTS + 1);
  localparam logic [RING_LOG_W-1:0] PAGE_LOG = RING_LOG_W'($clog2(PAGE_WQES));
  localparam int unsigned WRAP_W = $clog2(PAGE_WQES + 1);

  // STATE WORD
  typedef struct packed {
    ring_base_t   sq_base;
    ring_base_t   rq_base;
    ring_log_t    sq_log;
    ring_log_t    rq_log;
    cqn_t         send_cq;
    cqn_t         recv_cq;
    nv_qp_state_e state;
    nv_status_e   cause;     // drain cause, OK for qp_reset
    logic         sq_noted;  // a send completion already carries the error
    logic         listed;    // on the work list or being fetched
    logic         rq_turn;
    idx_t         sq_pi;
    idx_t         sq_fi;
    idx_t         sq_ci;
    idx_t         rq_pi;
    idx_t         rq_fi;
    idx_t         rq_ci;
  } word_t;

  localparam int unsigned WORD_W = $bits(word_t);

  typedef struct packed {
    logic           can;
    logic           more;
    burst_entries_t entries;
    burst_beats_t   beats;
    idx_t           next_fi;
    addr_t          addr;
  } plan_t;

  function automatic logic uses_range(input nv_qp_op_e kind);
    return (kind == OP_SEND_DONE) || (kind == OP_RECV_DONE) || (kind == OP_DRAIN_SQ) ||
      (kind == OP_DRAIN_RQ);
  endfunction

  function automatic logic uses_ev(input nv_qp_op_e kind);
    return (kind == OP_OPEN) || (kind == OP_DRAIN_START);
  endfunction

  function automatic logic [IDX_W:0] ring_size(input ring_log_t log2);
    return (IDX_W + 1)'(1) << log2;
  endfunction

  // Next burst of one queue, bounded by posted entries, free cache slots, the ring end and
  // the 4 KB page. The bounds are compared with each other at once, and the next fetch index
  // and the beat count are worked out for each bound and picked, not added after the pick.
  // The posted count is compared uncapped, because where that differs from the capped count
  // the free slots are the same number. Its upper bits are checked for zero and only its low
  // bits compared with a bound, so that no compare waits on a full-width carry.
  function automatic burst_beats_t beats_of(input logic odd, input logic [SLOT_CNT_W-1:0] count);
    return BURST_BEAT_W'((SLOT_CNT_W'(odd) + count + 1'b1) >> 1);
  endfunction

  function automatic plan_t plan_fetch(input ring_base_t base, input ring_log_t log2,
                                       input idx_t pi, input idx_t fi, input idx_t ci);
    plan_t                      plan;
    idx_t                       avail;
    idx_t                       used;
    logic      [SLOT_CNT_W-1:0] room;
    ring_log_t                  wrap_log;
    idx_t                       wrap_mask;
    logic      [    WRAP_W-1:0] wrap;
    logic      [SLOT_CNT_W-1:0] count;
    logic                       avail_in_room;
    logic                       avail_in_wrap;
    idx_t                       pos;  // line of the first entry in the ring
    avail         = pi - fi;
    used          = fi - ci;
    room          = (used < IDX_W'(SLOTS)) ? SLOT_CNT_W'(SLOTS) - SLOT_CNT_W'(used) : '0;
    wrap_log      = (log2 > PAGE_LOG) ? PAGE_LOG : log2;
    wrap_mask     = (IDX_W'(1) << wrap_log) - 1'b1;
    wrap          = WRAP_W'(~fi & wrap_mask) + 1'b1;
    avail_in_room = ((avail >> SLOT_CNT_W) == '0) && (SLOT_CNT_W'(avail) <= room);
    avail_in_wrap = ((avail >> WRAP_W) == '0) && (WRAP_W'(avail) <= wrap);
    if (avail_in_room && avail_in_wrap) begin
      count        = SLOT_CNT_W'(avail);
      plan.beats   = beats_of(fi[0], SLOT_CNT_W'(avail));
      plan.next_fi = pi;
    end else if (WRAP_W'(room) <= wrap) begin
      count        = room;
      plan.beats   = beats_of(fi[0], room);
      plan.next_fi = ci + IDX_W'(SLOTS);
    end else begin
      count        = SLOT_CNT_W'(wrap);
      plan.beats   = beats_of(fi[0], SLOT_CNT_W'(wrap));
      plan.next_fi = (fi | wrap_mask) + 1'b1;
    end
    pos          = (fi & IDX_W'(ring_size(log2) - 1'b1)) >> 1;
    plan.can     = (pi != fi) && (room != '0);
    plan.more    = !avail_in_wrap && (WRAP_W'(room) > wrap);
    plan.entries = BURST_ENTRY_W'(count);
    plan.addr    = {base, {BEAT_LOG{1'b0}}} | (addr_t'(pos) << BEAT_LOG);
    return plan;
  endfunction

  function automatic logic live_state(input nv_qp_state_e state);
    return (state == QPS_READY) || (state == QPS_DRAINING);
  endfunction

  // A doorbell moves the producer forward, at most a ring past the consumer
  function automatic logic db_ok(input ring_log_t log2, input idx_t pi_new, input idx_t pi_old,
                                 input idx_t ci);
    idx_t dist_new;
    idx_t dist_old;
    dist_new = pi_new - ci;
    dist_old = pi_old - ci;
    return (dist_new != '0) && ({1'b0, dist_new} <= ring_size(log2)) && (dist_new >= dist_old);
  endfunction

  // PIPELINE REGISTERS
  logic rd_valid;
  nv_qp_op_t rd_op;
  logic rd_hit1;  // the next operation ahead has the same QP
  logic rd_hit2;
  logic rd_hit3;
  logic s1_valid;
  nv_qp_op_t s1_op;
  word_t cur;  // with the writes of the operations ahead
  word_t nxt;
  logic s2_valid;
  qpn_t s2_qpn;
  word_t s2_word;
  logic s2_we;
  word_t s3_word;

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

  // ERROR PORT
  // Errors take the pipeline ahead of every other request, so they cannot pile up here
  // however many QPs fail at once. Generator pulses have no ready and are registered. The
  // completion writer and the fetch hold their errors while a pulse is taken. A completion
  // writer error enters S0 in the cycle it is taken, so cmpl_err_first answers it two cycles
  // later from the read stage, with the state that the operation in S1 leaves.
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
    s0_op        = '0;
    s0_op.status = ST_DMA_ERROR;
    s0_valid     = g_err || g_drain || g_cmd || g_cq || g_rcq || g_fetch;
    if (g_err) begin
      s0_op.kind = OP_ERROR;
      if (gen_held) begin
        s0_op.qpn = gen_held_qpn;
      end else if (cmpl_err_valid) begin
        s0_op.qpn = cmpl_err_qpn;
        if (cmpl_err_send) begin
          s0_op.kind = OP_SEND_ERROR;
        end
      end else begin
        s0_op.qpn = fetch_err_qpn;
      end
    end else if (g_drain) begin
      s0_op.qpn = drain_qpn;
      unique case (drain_op)
        DR_START: s0_op.kind = OP_DRAIN_START;
        DR_SQ:    s0_op.kind = OP_DRAIN_SQ;
        DR_RQ:    s0_op.kind = OP_DRAIN_RQ;
        default:  s0_op.kind = OP_DRAIN_END;
      endcase
    end else if (g_cmd) begin
      s0_op.qpn = cmd.qpn;
      s0_op.idx = cmd.pi;
      unique case (cmd.kind)
        HC_OPEN:  s0_op.kind = OP_OPEN;
        HC_RESET: s0_op.kind = OP_RESET;
        HC_SQ_DB: s0_op.kind = OP_SQ_DB;
        HC_RQ_DB: s0_op.kind = OP_RQ_DB;
        default:  s0_op.kind = OP_STAT;
      endcase
    end else if (g_cq) begin
      s0_op.qpn    = cq_req.qpn;
      s0_op.idx    = cq_req.upto_idx;
      s0_op.mask   = cq_req.lenerr_mask;
      s0_op.status = cq_req.status;
      unique case (cq_req.kind)
        CR_SEND_DONE: s0_op.kind = OP_SEND_DONE;
        CR_OPEN_DONE: s0_op.kind = OP_OPEN_DONE;
        default:      s0_op.kind = OP_ERROR;
      endcase
    end else if (g_rcq) begin
      s0_op.kind   = OP_RECV_DONE;
      s0_op.qpn    = rcq_req.qpn;
      s0_op.idx    = rcq_req.rq_idx;
      s0_op.bytes  = rcq_req.bytes;
      s0_op.status = rcq_req.status;
    end else if (g_fetch) begin
      s0_op.kind = OP_FETCH;
      s0_op.qpn  = work_qpn;
    end
  end

  // STATE RAM
  logic               sweeping;
  logic  [QPN_AW-1:0] sweep_qpn;
  logic               ram_we;
  logic  [QPN_AW-1:0] ram_waddr;
  word_t              ram_wdata;
  logic  [WORD_W-1:0] ram_rdata;
  logic               flag_we;
  logic               flag_parser;
  logic               flag_fetch;
  logic               s2_flag_we;
  logic               s2_parser_bit;
  logic               s2_fetch_bit;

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
  // S1 starts from a register.
  word_t rd_word;

  always_comb begin
    if (rd_hit1) begin
      rd_word = nxt;
    end else if (rd_hit2) begin
      rd_word = s2_word;
    end else if (rd_hit3) begin
      rd_word = s3_word;
    end else begin
      rd_word = word_t'(ram_rdata);
    end
  end

  // S1: DECIDE
  typedef struct packed {
    logic we;
    logic flag_we;
    logic parser_bit;
    logic drain;
    logic work;
    logic rsp;
    logic ok;
    logic range;
    logic burst;
    logic refund;
    logic ev;
    logic ev_open;
    logic tmpl;
    logic rcv;
    logic rcv_open;
    logic db_ignored;
    logic refused;
  } action_t;

  action_t action;
  range_t  n_range_data;
  burst_t  n_burst_data;
  plan_t   sq_plan;
  plan_t   rq_plan;
  plan_t   pick;
  logic    pick_rq;

  assign sq_plan = plan_fetch(cur.sq_base, cur.sq_log, cur.sq_pi, cur.sq_fi, cur.sq_ci);
  assign rq_plan = plan_fetch(cur.rq_base, cur.rq_log, cur.rq_pi, cur.rq_fi, cur.rq_ci);
  assign pick_rq = rq_plan.can && (!sq_plan.can || cur.rq_turn);
  assign pick    = pick_rq ? rq_plan : sq_plan;

  // WORK LIST ENTRY
  // Whether a doorbell or a completion makes a QP fetchable is found from the stored word and
  // the operation's index side by side, not from the updated word, to keep it off the long path.
  logic sq_db_ok;
  logic rq_db_ok;
  logic sq_posted;
  logic rq_posted;
  logic sq_room;
  logic rq_room;
  logic relist;

  assign sq_db_ok = db_ok(cur.sq_log, s1_op.idx, cur.sq_pi, cur.sq_ci);
  assign rq_db_ok = db_ok(cur.rq_log, s1_op.idx, cur.rq_pi, cur.rq_ci);
  assign sq_posted = ((s1_op.kind == OP_SQ_DB) && sq_db_ok) ? (s1_op.idx != cur.sq_fi) :
                     (cur.sq_pi != cur.sq_fi);
  assign rq_posted = ((s1_op.kind == OP_RQ_DB) && rq_db_ok) ? (s1_op.idx != cur.rq_fi) :
                     (cur.rq_pi != cur.rq_fi);
  assign sq_room   = (s1_op.kind == OP_SEND_DONE) ?
                     (idx_t'(cur.sq_fi - s1_op.idx) < IDX_W'(SLOTS)) :
                     (idx_t'(cur.sq_fi - cur.sq_ci) < IDX_W'(SLOTS));
  assign rq_room   = (s1_op.kind == OP_RECV_DONE) ?
                     (idx_t'(cur.rq_fi - s1_op.idx - 1'b1) < IDX_W'(SLOTS)) :
                     (idx_t'(cur.rq_fi - cur.rq_ci) < IDX_W'(SLOTS));
  assign relist    = ((s1_op.kind == OP_SQ_DB) || (s1_op.kind == OP_RQ_DB) ||
                      (s1_op.kind == OP_SEND_DONE) || (s1_op.kind == OP_RECV_DONE)) &&
                     (cur.state == QPS_READY) && !cur.listed &&
                     !((s1_op.kind == OP_RECV_DONE) && (s1_op.status == ST_DMA_ERROR)) &&
                     ((sq_posted && sq_room) || (rq_posted && rq_room));

  always_comb begin
    logic ready;
    logic live;
    logic to_drain;
    logic on_rq;
    nxt                   = cur;
    action                = '0;
    n_range_data          = '0;
    n_burst_data          = '0;
    to_drain              = 1'b0;
    ready                 = (cur.state == QPS_READY);
    live                  = ready || (cur.state == QPS_DRAINING);

    // Ring of the queue the operation completes entries of
    on_rq                 = (s1_op.kind == OP_RECV_DONE) || (s1_op.kind == OP_DRAIN_RQ);
    n_range_data.qpn      = s1_op.qpn;
    n_range_data.cqn      = on_rq ? cur.recv_cq : cur.send_cq;
    n_range_data.base     = on_rq ? cur.rq_base : cur.sq_base;
    n_range_data.ring_log = on_rq ? cur.rq_log : cur.sq_log;
    n_range_data.first    = on_rq ? cur.rq_ci : cur.sq_ci;

    unique case (s1_op.kind)
      OP_OPEN: begin
        action.rsp = 1'b1;
        action.ok  = (cur.state == QPS_RESET);
        if (action.ok) begin
          nxt             = '0;
          nxt.sq_base     = setup.sq_base[ADDR_W-1:BEAT_LOG];
          nxt.rq_base     = setup.rq_base[ADDR_W-1:BEAT_LOG];
          nxt.sq_log      = setup.sq_log;
          nxt.rq_log      = setup.rq_log;
          nxt.send_cq     = setup.send_cq;
          nxt.recv_cq     = setup.recv_cq;
          nxt.state       = QPS_READY;
          nxt.cause       = ST_OK;
          nxt.listed      = cur.listed;
          action.we       = 1'b1;
          action.flag_we  = 1'b1;
          action.ev       = 1'b1;
          action.ev_open  = 1'b1;
          action.tmpl     = 1'b1;
          action.rcv      = 1'b1;
          action.rcv_open = 1'b1;
        end else begin
          action.refused = 1'b1;
        end
      end

      OP_RESET: begin
        action.rsp = 1'b1;
        action.ok  = ready || (cur.state == QPS_ERROR);
        if (action.ok) begin
          to_drain  = 1'b1;
          nxt.cause = ST_OK;
        end else begin
          action.refused = 1'b1;
        end
      end

      OP_STAT: begin
        action.rsp = 1'b1;
        action.ok  = 1'b1;
      end

      OP_SQ_DB, OP_RQ_DB: begin
        action.rsp = 1'b1;
        if (s1_op.kind == OP_SQ_DB) begin
          action.ok = ready && sq_db_ok;
          if (action.ok) begin
            nxt.sq_pi = s1_op.idx;
          end
        end else begin
          action.ok = ready && rq_db_ok;
          if (action.ok) begin
            nxt.rq_pi = s1_op.idx;
          end
        end
        action.db_ignored = !action.ok;
        action.we         = action.ok;
      end

      OP_OPEN_DONE: begin
        action.flag_we    = ready;
        action.parser_bit = 1'b1;
      end

      OP_ERROR, OP_SEND_ERROR: begin
        if (ready) begin
          to_drain     = 1'b1;
          nxt.cause    = s1_op.status;
          nxt.sq_noted = (s1_op.kind == OP_SEND_ERROR);
        end
      end

      OP_SEND_DONE: begin
        if (live) begin
          n_range_data.kind   = RG_SEND;
          n_range_data.count  = s1_op.idx - cur.sq_ci;
          n_range_data.lenerr = s1_op.mask;
          action.range        = (n_range_data.count != '0);
          nxt.sq_ci           = s1_op.idx;
          action.we           = 1'b1;
        end
      end

      OP_RECV_DONE: begin
        if (live) begin
          action.range        = 1'b1;
          n_range_data.kind   = RG_RECV;
          n_range_data.first  = s1_op.idx;
          n_range_data.count  = count_t'(1);
          n_range_data.bytes  = s1_op.bytes;
          n_range_data.status = s1_op.status;
          nxt.rq_ci           = s1_op.idx + 1'b1;
          action.we           = 1'b1;
          if (ready && (s1_op.status == ST_DMA_ERROR)) begin
            to_drain  = 1'b1;
            nxt.cause = ST_DMA_ERROR;
          end
        end
      end

      OP_FETCH: begin
        action.we = 1'b1;
        if (ready && pick.can) begin
          action.burst         = 1'b1;
          n_burst_data.qpn     = s1_op.qpn;
          n_burst_data.is_rq   = pick_rq;
          n_burst_data.first   = pick_rq ? cur.rq_fi : cur.sq_fi;
          n_burst_data.entries = pick.entries;
          n_burst_data.beats   = pick.beats;
          n_burst_data.addr    = pick.addr;
          nxt.rq_turn          = !pick_rq;
          if (pick_rq) begin
            nxt.rq_fi = pick.next_fi;
          end else begin
            nxt.sq_fi = pick.next_fi;
          end
          nxt.listed  = pick.more || (pick_rq ? sq_plan.can : rq_plan.can);
          action.work = nxt.listed;
        end else begin
          action.refund = 1'b1;
          nxt.listed    = 1'b0;
        end
      end

      OP_DRAIN_START: begin
        action.ev  = 1'b1;
        action.rcv = 1'b1;
      end

      // Both drain ranges are pushed even when empty, because each carries a mark.
      OP_DRAIN_SQ, OP_DRAIN_RQ: begin
        action.range      = 1'b1;
        action.we         = 1'b1;
        n_range_data.mark = 1'b1;
        if (on_rq) begin
          n_range_data.kind   = RG_DRAIN_RECV;
          n_range_data.count  = cur.rq_pi - cur.rq_ci;
          n_range_data.status = ST_FLUSHED;
          nxt.rq_fi           = cur.rq_pi;
          nxt.rq_ci           = cur.rq_pi;
        end else begin
          n_range_data.kind   = RG_DRAIN_SEND;
          n_range_data.count  = cur.sq_pi - cur.sq_ci;
          n_range_data.status = (cur.cause == ST_OK) || cur.sq_noted ? ST_FLUSHED : cur.cause;
          nxt.sq_fi           = cur.sq_pi;
          nxt.sq_ci           = cur.sq_pi;
        end
      end

      OP_DRAIN_END: begin
        nxt.state      = (cur.cause == ST_OK) ? QPS_RESET : QPS_ERROR;
        action.we      = 1'b1;
        action.flag_we = 1'b1;
      end

      default: begin
      end
    endcase

    if (to_drain) begin
      nxt.state      = QPS_DRAINING;
      action.we      = 1'b1;
      action.flag_we = 1'b1;
      action.drain   = 1'b1;
    end

    if (relist) begin
      nxt.listed  = 1'b1;
      action.work = 1'b1;
      action.we   = 1'b1;
    end
  end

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
  a_work_room :
  assert property (work_push |-> work_in_ready);
  a_cmd_stable :
  assert property (held(cmd_valid, cmd_ready, cmd));
  a_cq_stable :
  assert property (held(cq_req_valid, cq_req_ready, cq_req));
  a_rcq_stable :
  assert property (held(rcq_req_valid, rcq_req_ready, rcq_req));
  a_fatal_has_cause :
  assert property (cq_req_valid && (cq_req.kind == CR_FATAL) |-> cq_req.status != ST_OK);
  a_no_op_in_sweep :
  assert property (sweeping |-> !s0_valid);
  // Only fetched send entries complete, and receive completions come in RQ order
  a_send_done_fetched :
  assert property (s1_valid && (s1_op.kind == OP_SEND_DONE) && live_state(
      cur.state
  ) |-> (idx_t'(s1_op.idx - cur.sq_ci) <= idx_t'(cur.sq_fi - cur.sq_ci)));
  a_recv_in_order :
  assert property (s1_valid && (s1_op.kind == OP_RECV_DONE) && live_state(
      cur.state
  ) |-> (s1_op.idx == cur.rq_ci) && (cur.rq_ci != cur.rq_fi));
  a_recv_live :
  assert property (s1_valid && ((s1_op.kind == OP_RECV_DONE) || (s1_op.kind == OP_SEND_DONE)) |->
    live_state(
      cur.state
  ));
  a_fetch_listed :
  assert property (s1_valid && (s1_op.kind == OP_FETCH) |-> cur.listed);
  a_slots_bound :
  assert property (s1_valid && live_state(
      cur.state
  ) |-> (idx_t'(cur.sq_fi - cur.sq_ci) <= IDX_W'(SLOTS)) &&
      (idx_t'(cur.rq_fi - cur.rq_ci) <= IDX_W'(SLOTS)));
  a_drain_ops_draining :
  assert property (s1_valid && ((s1_op.kind == OP_DRAIN_START) || (s1_op.kind == OP_DRAIN_SQ) ||
    (s1_op.kind == OP_DRAIN_RQ) || (s1_op.kind == OP_DRAIN_END)) |-> cur.state == QPS_DRAINING);
`endif

endmodule
