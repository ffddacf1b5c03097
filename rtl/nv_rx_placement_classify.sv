// Receive state forwarding and packet classification
module nv_rx_placement_classify
  import nv_pkg::*;
  import nv_rx_placement_pkg::*;
(
    // Clock and reset serve the assertions only.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic    clk,
    input logic    rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic    op_valid,
    // Payload layout, the epoch and the buffer address are used after classification.
    /* verilator lint_off UNUSEDSIGNAL */
    input pl_op_t  op,
    input pl_rcv_t ram_state,
    input pl_rqc_t ram_rqc,
    /* verilator lint_on UNUSEDSIGNAL */

    // Operations ahead: S2 (index 0) to S7 unresolved, S8 and S9 resolved
    input pl_tag_t [PEND-1:0] tags,
    input logic               s8_valid,
    input qpn_t               s8_qpn,
    input pl_rcv_t            s8_state,
    input logic               s9_valid,
    input qpn_t               s9_qpn,
    input pl_rcv_t            s9_state,

    output logic                    stall,
    output nv_rx_outcome_e          outcome,
    output logic                    consumed,
    output logic                    own_lenerr,
    output logic                    open,
    output pl_rcv_t                 base,
    output pl_pend_t       [PEND:0] pend
);

  // SAME-QP OPERATIONS AHEAD
  logic [PEND-1:0] hit;
  logic [PEND-1:0] fresh;  // open or sweep: a known state, no resolution needed
  logic [PEND-1:0] fresh_first;  // youngest fresh operation
  logic [PEND-1:0] hit_first;  // youngest operation of the QP
  logic [PEND-1:0] after_fresh;  // no fresh operation younger than this stage
  logic [PEND-1:0] after_hit;
  logic [PEND-1:0] open_ahead;
  logic            s8_hit;
  logic            s9_hit;
  logic            self_fresh;

  assign s8_hit     = s8_valid && (s8_qpn == op.qpn);
  assign s9_hit     = s9_valid && (s9_qpn == op.qpn);
  assign self_fresh = (op.kind == PL_OP_OPEN) || (op.kind == PL_OP_CLEAR);

  always_comb begin
    logic fresh_seen;
    logic hit_seen;
    fresh_seen = 1'b0;
    hit_seen   = 1'b0;
    for (int i = 0; i < PEND; i++) begin
      hit[i]         = tags[i].valid && (tags[i].qpn == op.qpn);
      open_ahead[i]  = tags[i].open;
      fresh[i]       = hit[i] && ((tags[i].kind == PL_OP_OPEN) || (tags[i].kind == PL_OP_CLEAR));
      after_fresh[i] = !fresh_seen;
      after_hit[i]   = !hit_seen;
      fresh_seen     = fresh_seen || fresh[i];
      hit_seen       = hit_seen || hit[i];
    end
  end

  assign fresh_first = fresh & after_fresh;
  assign hit_first   = hit & after_hit;

  // BASE STATE
  // The youngest state known without resolution: a fresh operation ahead,
  // S8, S9 or the RAM. Consumed packets between it and this one are pending.
  psn_t fresh_psn;

  always_comb begin
    fresh_psn = '0;
    for (int i = 0; i < PEND; i++) begin
      if (fresh_first[i] && (tags[i].kind == PL_OP_OPEN)) begin
        fresh_psn = fresh_psn | tags[i].psn;
      end
    end
  end

  always_comb begin
    if (self_fresh) begin
      base         = '0;
      base.rcv_nxt = (op.kind == PL_OP_OPEN) ? op.psn : '0;
    end else if (|fresh) begin
      base         = '0;
      base.rcv_nxt = fresh_psn;
    end else if (s8_hit) begin
      base = s8_state;
    end else if (s9_hit) begin
      base = s9_state;
    end else begin
      base = ram_state;
    end
  end

  pl_pend_t [PEND-1:0] ahead;
  pl_pend_t            own;

  always_comb begin
    for (int i = 0; i < PEND; i++) begin
      ahead[i].valid  = !self_fresh && hit[i] && tags[i].consumed && after_fresh[i];
      ahead[i].pos    = tags[i].psn[WIN_W-1:0];
      ahead[i].last   = tags[i].last;
      ahead[i].lenerr = tags[i].lenerr;
      ahead[i].slot   = tags[i].slot;
    end
  end

  assign own.valid  = consumed;
  assign own.pos    = op.psn[WIN_W-1:0];
  assign own.last   = op.last;
  assign own.lenerr = own_lenerr;
  assign own.slot   = op.slot;
  assign pend       = {own, ahead};

  // OPEN FLAG
  // It changes only here, so the youngest operation of the QP holds it.
  logic open_now;

  always_comb begin
    open_now = ram_state.open;
    if (|hit) begin
      open_now = |(hit_first & open_ahead);
    end else if (s8_hit) begin
      open_now = s8_state.open;
    end else if (s9_hit) begin
      open_now = s9_state.open;
    end
  end

  always_comb begin
    unique case (op.kind)
      PL_OP_OPEN:  open = 1'b1;
      PL_OP_CLOSE: open = 1'b0;
      PL_OP_CLEAR: open = 1'b0;
      default:     open = open_now;
    endcase
  end

  // CLASSIFICATION
  // Every base candidate gets its own subtraction and window test, and the
  // match only picks a result. A subtraction behind the base select would
  // follow the tag compares or the RAM read.
  logic below;
  logic beyond;
  logic seen;
  logic moved;
  logic slot_ok;
  logic too_long;
  logic is_pkt;

  assign is_pkt = (op.kind == PL_OP_PKT);

  // Before rcv_nxt, or at or past rcv_nxt + WIN
  function automatic logic [1:0] window_test(input psn_t psn, input psn_t rcv_nxt);
    psn_t distance;
    distance = psn - rcv_nxt;
    return {distance[PSN_W-1], !distance[PSN_W-1] && (distance[PSN_W-1:WIN_W] != '0)};
  endfunction

  logic [PEND-1:0][1:0] test_fresh;
  logic [     1:0]      test_self;
  logic [     1:0]      test_s8;
  logic [     1:0]      test_s9;
  logic [     1:0]      test_ram;
  logic [     1:0]      test_ahead;

  always_comb begin
    test_ahead = '0;
    for (int i = 0; i < PEND; i++) begin
      test_fresh[i] = window_test(op.psn, (tags[i].kind == PL_OP_OPEN) ? tags[i].psn : '0);
      test_ahead    = test_ahead | (fresh_first[i] ? test_fresh[i] : 2'b00);
    end
  end

  assign test_self = window_test(op.psn, (op.kind == PL_OP_OPEN) ? op.psn : '0);
  assign test_s8   = window_test(op.psn, s8_state.rcv_nxt);
  assign test_s9   = window_test(op.psn, s9_state.rcv_nxt);
  assign test_ram  = window_test(op.psn, ram_state.rcv_nxt);

  always_comb begin
    if (self_fresh) begin
      {below, beyond} = test_self;
    end else if (|fresh) begin
      {below, beyond} = test_ahead;
    end else if (s8_hit) begin
      {below, beyond} = test_s8;
    end else if (s9_hit) begin
      {below, beyond} = test_s9;
    end else begin
      {below, beyond} = test_ram;
    end
  end

  assign slot_ok  = ram_rqc.valid && (ram_rqc.rq_idx == op.msn);
  assign too_long = ({1'b0, op.offset} + 33'(op.payload_len)) > {1'b0, ram_rqc.length};

  // The received bit is picked from each source before the base is chosen,
  // which keeps the wide base select off the path to the outcome.
  logic seen_base;

  always_comb begin
    if (self_fresh || (|fresh)) begin
      seen_base = 1'b0;
    end else if (s8_hit) begin
      seen_base = s8_state.rcvd[op.psn[WIN_W-1:0]];
    end else if (s9_hit) begin
      seen_base = s9_state.rcvd[op.psn[WIN_W-1:0]];
    end else begin
      seen_base = ram_state.rcvd[op.psn[WIN_W-1:0]];
    end
  end

  always_comb begin
    seen  = seen_base;
    moved = 1'b0;
    for (int i = 0; i < PEND; i++) begin
      if (ahead[i].valid && (ahead[i].pos == op.psn[WIN_W-1:0])) begin
        seen = 1'b1;
      end
      if (ahead[i].valid && (ahead[i].pos == base.rcv_nxt[WIN_W-1:0])) begin
        moved = 1'b1;
      end
    end
  end

  // A PSN past the base window is out of window only if rcv_nxt has not
  // moved since the base. When a pending packet may have moved it, the packet
  // waits for that packet to resolve.
  always_comb begin
    stall = 1'b0;
    if (!open_now) begin
      outcome = RXO_NO_BUFFER;
    end else if (below || (!beyond && seen)) begin
      outcome = RXO_DUPLICATE;
    end else if (beyond) begin
      outcome = RXO_OUT_OF_WINDOW;
      stall   = moved;
    end else if (!slot_ok) begin
      outcome = RXO_NO_BUFFER;
    end else if (too_long) begin
      outcome = RXO_LENGTH_ERROR;
    end else begin
      outcome = RXO_ACCEPTED;
    end
    stall = stall && op_valid && is_pkt;
  end

  assign consumed   = is_pkt && ((outcome == RXO_ACCEPTED) || (outcome == RXO_LENGTH_ERROR));
  assign own_lenerr = is_pkt && (outcome == RXO_LENGTH_ERROR);

`ifndef SYNTHESIS
  logic pend_distinct;

  // A PSN is consumed once, so consumed packets never share a position.
  always_comb begin
    pend_distinct = 1'b1;
    for (int i = 0; i <= PEND; i++) begin
      for (int j = i + 1; j <= PEND; j++) begin
        if (pend[i].valid && pend[j].valid && (pend[i].pos == pend[j].pos)) begin
          pend_distinct = 1'b0;
        end
      end
    end
  end

  a_pend_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> pend_distinct);
  a_one_base :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> $onehot0(fresh_first));
  a_stall_beyond :
  assert property (@(posedge clk) disable iff (!rst_n) stall |-> beyond && moved);
  a_consumed_new :
  assert property (@(posedge clk) disable iff (!rst_n)
    op_valid && consumed |-> !below && !beyond && !seen && open_now);
`endif

endmodule
