// Decision of the QP table: next state word and actions of one operation
module nv_host_qp_decode
  import nv_pkg::*;
  import nv_host_pkg::*;
  import nv_host_qp_pkg::*;
#(
    parameter nv_cfg_t CFG = NV_CFG_DEFAULT,
    parameter type setup_t = nv_qp_setup_t,
    parameter type burst_t = nv_fetch_burst_t,
    parameter type range_t = nv_cpl_range_t
) (
    input  nv_qp_op_t     op,
    input  nv_qp_word_t   cur,
    /* verilator lint_off UNUSEDSIGNAL */
    // The PSNs, peer and MTU of the setup go to the outputs of the QP table alone.
    input  setup_t        setup,
    /* verilator lint_on UNUSEDSIGNAL */
    output nv_qp_word_t   nxt,
    output nv_qp_action_t action,
    output range_t        range_data,
    output burst_t        burst_data
);

  localparam int unsigned SLOTS = CFG.wqe_slots;
  localparam int unsigned SLOT_CNT_W = $clog2(SLOTS + 1);
  localparam logic [RING_LOG_W-1:0] PAGE_LOG = RING_LOG_W'($clog2(PAGE_WQES));
  localparam int unsigned WRAP_W = $clog2(PAGE_WQES + 1);

  // FETCH PLAN
  typedef struct packed {
    logic           can;
    logic           more;
    burst_entries_t entries;
    burst_beats_t   beats;
    idx_t           next_fi;
    addr_t          addr;
  } plan_t;

  function automatic logic [IDX_W:0] ring_size(input ring_log_t log2);
    return (IDX_W + 1)'(1) << log2;
  endfunction

  // Next burst of one queue, bounded by posted entries, free cache slots, the ring end and
  // the 4 KB page. The bounds are compared with each other at once, and the next fetch index
  // and the beat count are worked out for each bound and picked, not added after the pick.
  // The posted count is compared uncapped, because where that differs from the capped count
  // the free slots are the same number. Its upper bits are checked for zero and only its low
  // bits compared with a bound, so that no compare waits on a full-width carry. The entries
  // fetched and not yet completed never outnumber the slots, so their count is taken from the
  // low bits of the indices alone.
  function automatic burst_beats_t beats_of(input logic odd, input logic [SLOT_CNT_W-1:0] count);
    return BURST_BEAT_W'((SLOT_CNT_W'(odd) + count + 1'b1) >> 1);
  endfunction

  function automatic plan_t plan_fetch(input ring_base_t base, input ring_log_t log2,
                                       input idx_t pi, input idx_t fi, input idx_t ci);
    plan_t                      plan;
    idx_t                       avail;
    logic      [SLOT_CNT_W-1:0] used;
    logic      [SLOT_CNT_W-1:0] room;
    ring_log_t                  wrap_log;
    idx_t                       wrap_mask;
    logic      [    WRAP_W-1:0] wrap;
    logic      [SLOT_CNT_W-1:0] count;
    logic                       avail_in_room;
    logic                       avail_in_wrap;
    idx_t                       pos;  // line of the first entry in the ring
    avail         = pi - fi;
    used          = SLOT_CNT_W'(fi) - SLOT_CNT_W'(ci);
    room          = (used < SLOT_CNT_W'(SLOTS)) ? SLOT_CNT_W'(SLOTS) - used : '0;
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

  // A doorbell moves the producer forward, at most a ring past the consumer
  function automatic logic db_ok(input ring_log_t log2, input idx_t pi_new, input idx_t pi_old,
                                 input idx_t ci);
    idx_t dist_new;
    idx_t dist_old;
    dist_new = pi_new - ci;
    dist_old = pi_old - ci;
    return (dist_new != '0) && ({1'b0, dist_new} <= ring_size(log2)) && (dist_new >= dist_old);
  endfunction

  // PLANS OF BOTH QUEUES
  plan_t sq_plan;
  plan_t rq_plan;
  plan_t pick;
  logic  pick_rq;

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

  assign sq_db_ok = db_ok(cur.sq_log, op.idx, cur.sq_pi, cur.sq_ci);
  assign rq_db_ok = db_ok(cur.rq_log, op.idx, cur.rq_pi, cur.rq_ci);
  assign sq_posted = ((op.kind == OP_SQ_DB) && sq_db_ok) ? (op.idx != cur.sq_fi) :
                     (cur.sq_pi != cur.sq_fi);
  assign rq_posted = ((op.kind == OP_RQ_DB) && rq_db_ok) ? (op.idx != cur.rq_fi) :
                     (cur.rq_pi != cur.rq_fi);
  assign sq_room   = (op.kind == OP_SEND_DONE) ?
                     (idx_t'(cur.sq_fi - op.idx) < IDX_W'(SLOTS)) :
                     (idx_t'(cur.sq_fi - cur.sq_ci) < IDX_W'(SLOTS));
  assign rq_room   = (op.kind == OP_RECV_DONE) ?
                     (idx_t'(cur.rq_fi - op.idx - 1'b1) < IDX_W'(SLOTS)) :
                     (idx_t'(cur.rq_fi - cur.rq_ci) < IDX_W'(SLOTS));
  assign relist    = ((op.kind == OP_SQ_DB) || (op.kind == OP_RQ_DB) ||
                      (op.kind == OP_SEND_DONE) || (op.kind == OP_RECV_DONE)) &&
                     (cur.state == QPS_READY) && !cur.listed &&
                     !((op.kind == OP_RECV_DONE) && (op.status == ST_DMA_ERROR)) &&
                     ((sq_posted && sq_room) || (rq_posted && rq_room));

  always_comb begin
    logic ready;
    logic live;
    logic to_drain;
    logic on_rq;
    nxt                 = cur;
    action              = '0;
    range_data          = '0;
    burst_data          = '0;
    to_drain            = 1'b0;
    ready               = (cur.state == QPS_READY);
    live                = ready || (cur.state == QPS_DRAINING);

    // Ring of the queue the operation completes entries of
    on_rq               = (op.kind == OP_RECV_DONE) || (op.kind == OP_DRAIN_RQ);
    range_data.qpn      = op.qpn;
    range_data.cqn      = on_rq ? cur.recv_cq : cur.send_cq;
    range_data.base     = on_rq ? cur.rq_base : cur.sq_base;
    range_data.ring_log = on_rq ? cur.rq_log : cur.sq_log;
    range_data.first    = on_rq ? cur.rq_ci : cur.sq_ci;

    unique case (op.kind)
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
        if (op.kind == OP_SQ_DB) begin
          action.ok = ready && sq_db_ok;
          if (action.ok) begin
            nxt.sq_pi = op.idx;
          end
        end else begin
          action.ok = ready && rq_db_ok;
          if (action.ok) begin
            nxt.rq_pi = op.idx;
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
          nxt.cause    = op.status;
          nxt.sq_noted = (op.kind == OP_SEND_ERROR);
        end
      end

      OP_SEND_DONE: begin
        if (live) begin
          range_data.kind   = RG_SEND;
          range_data.count  = op.idx - cur.sq_ci;
          range_data.lenerr = op.mask;
          action.range      = (range_data.count != '0);
          nxt.sq_ci         = op.idx;
          action.we         = 1'b1;
        end
      end

      OP_RECV_DONE: begin
        if (live) begin
          action.range      = 1'b1;
          range_data.kind   = RG_RECV;
          range_data.first  = op.idx;
          range_data.count  = count_t'(1);
          range_data.bytes  = op.bytes;
          range_data.status = op.status;
          nxt.rq_ci         = op.idx + 1'b1;
          action.we         = 1'b1;
          // Placement asks for DMA_ERROR on every completion of a QP after a failed write. Only
          // the one that finds the QP ready and drains it keeps it, the others are FLUSHED.
          if (op.status == ST_DMA_ERROR) begin
            if (ready) begin
              to_drain  = 1'b1;
              nxt.cause = ST_DMA_ERROR;
            end else begin
              range_data.status = ST_FLUSHED;
              range_data.bytes  = '0;
            end
          end
        end
      end

      OP_FETCH: begin
        action.we = 1'b1;
        if (ready && pick.can) begin
          action.burst       = 1'b1;
          burst_data.qpn     = op.qpn;
          burst_data.is_rq   = pick_rq;
          burst_data.first   = pick_rq ? cur.rq_fi : cur.sq_fi;
          burst_data.entries = pick.entries;
          burst_data.beats   = pick.beats;
          burst_data.addr    = pick.addr;
          nxt.rq_turn        = !pick_rq;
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
        action.range    = 1'b1;
        action.we       = 1'b1;
        range_data.mark = 1'b1;
        if (on_rq) begin
          range_data.kind   = RG_DRAIN_RECV;
          range_data.count  = cur.rq_pi - cur.rq_ci;
          range_data.status = ST_FLUSHED;
          nxt.rq_fi         = cur.rq_pi;
          nxt.rq_ci         = cur.rq_pi;
        end else begin
          range_data.kind   = RG_DRAIN_SEND;
          range_data.count  = cur.sq_pi - cur.sq_ci;
          range_data.status = (cur.cause == ST_OK) || cur.sq_noted ? ST_FLUSHED : cur.cause;
          nxt.sq_fi         = cur.sq_pi;
          nxt.sq_ci         = cur.sq_pi;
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

endmodule
