// Operation selection in front of the receive state pipeline
module nv_rx_placement_front
  import nv_pkg::*;
  import nv_rx_placement_pkg::*;
#(
    parameter nv_cfg_t CFG = NV_CFG_DEFAULT,
    parameter type pkt_t = nv_rx_pkt_t,
    parameter type rcv_init_t = nv_rcv_init_t,
    parameter type rq_fill_t = nv_rq_fill_t,
    parameter int unsigned EV_DEPTH = 16,
    parameter int unsigned WORK_DEPTH = 16,
    localparam int unsigned EV_CW = $clog2(EV_DEPTH + 2),
    localparam int unsigned WORK_CW = $clog2(WORK_DEPTH + 2),
    localparam int unsigned QA = (CFG.num_qp > 1) ? $clog2(CFG.num_qp) : 1
) (
    input logic clk,
    input logic rst_n,

    // Sources
    input  logic      pkt_valid,
    output logic      pkt_ready,
    input  pkt_t      pkt,
    input  logic      rcv_init_valid,
    input  rcv_init_t rcv_init,
    input  logic      rq_fill_valid,
    input  rq_fill_t  rq_fill,

    // RQ cache write, one bank a slot
    output logic    [SLOTS-1:0] rqc_we,
    output logic    [   QA-1:0] rqc_waddr,
    output pl_rqc_t             rqc_wdata,

    // Selected operation, read by the pipeline in this cycle
    output logic   op_valid,
    output pl_op_t op,

    // Replay of a stalled packet and the operation behind it, a cycle after the stall
    input logic   replay,
    input pl_op_t replay_op,
    input pl_op_t replay_next,

    // Room behind the pipeline
    input logic               op_exit,
    input logic [  EV_CW-1:0] ev_count,
    input logic [WORK_CW-1:0] work_count,
    input logic               epoch,
    input logic               init_done,

    output logic issue,       // a new operation enters, in epoch
    output logic sweep_done,
    output logic idle         // no operation in the pipeline
);

  localparam int unsigned INIT_DEPTH = 4;
  localparam int unsigned FILL_DEPTH = 8;
  localparam int unsigned FLIGHT_W = 5;

  // HOST WRITE QUEUES
  // Opens and closes take a pipeline slot each. Fills write the RQ cache
  // directly, unless an open or close is queued before them. The host
  // interface sends fewer than one of these a cycle, so the queues take up
  // bursts and the cycles lost to a replay.
  logic      init_out_valid;
  logic      init_pop;
  rcv_init_t init_head;
  logic      init_in_ready;
  logic      fill_out_valid;
  logic      fill_pop;
  logic      fill_push;
  rq_fill_t  fill_head;
  rq_fill_t  fill;  // fill written to the RQ cache
  logic      fill_in_ready;
  logic      clear_slots;
  logic      fill_bypass;

  // The levels are not needed, since the queues empty at one a cycle.
  /* verilator lint_off PINCONNECTEMPTY */
  nv_fifo #(
      .T    (rcv_init_t),
      .DEPTH(INIT_DEPTH)
  ) u_init_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rcv_init_valid),
      .in_ready (init_in_ready),
      .in_data  (rcv_init),
      .out_valid(init_out_valid),
      .out_ready(init_pop),
      .out_data (init_head),
      .count    ()
  );

  nv_fifo #(
      .T    (rq_fill_t),
      .DEPTH(FILL_DEPTH)
  ) u_fill_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fill_push),
      .in_ready (fill_in_ready),
      .in_data  (rq_fill),
      .out_valid(fill_out_valid),
      .out_ready(fill_pop),
      .out_data (fill_head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // SWEEP
  logic [QA:0] sweep_qpn;

  assign sweep_done = (sweep_qpn == (QA + 1)'(CFG.num_qp));

  // REPLAY
  // The stalled packet is taken at once and the operation behind it waits a cycle here.
  logic                  behind_valid;  // an operation was selected in the previous cycle
  logic                  held_valid;
  pl_op_t                held_op;

  // SELECTION
  logic                  pick_replay;
  logic                  pick_sweep;
  logic                  pick_init;
  logic                  pick_pkt;
  logic   [FLIGHT_W-1:0] in_flight;
  logic                  room;
  pl_op_t                pkt_op;
  pl_op_t                init_op;
  pl_op_t                sweep_op;

  always_comb begin
    pkt_op               = '0;
    pkt_op.kind          = PL_OP_PKT;
    pkt_op.qpn           = pkt.qpn;
    pkt_op.psn           = pkt.psn;
    pkt_op.msn           = pkt.msn;
    pkt_op.offset        = pkt.offset;
    pkt_op.payload_len   = pkt.payload_len;
    pkt_op.payload_start = pkt.payload_start;
    pkt_op.has_beats     = pkt.has_payload_beats;
    pkt_op.last          = (pkt.opcode == OP_LAST) || (pkt.opcode == OP_ONLY);
    pkt_op.slot          = pkt.msn[SLOT_W-1:0];
    pkt_op.epoch         = epoch;

    init_op              = '0;
    init_op.kind         = init_head.open ? PL_OP_OPEN : PL_OP_CLOSE;
    init_op.qpn          = init_head.qpn;
    init_op.psn          = init_head.rcv_psn;
    init_op.epoch        = epoch;

    sweep_op             = '0;
    sweep_op.kind        = PL_OP_CLEAR;
    sweep_op.qpn         = qpn_t'(sweep_qpn);
    sweep_op.epoch       = epoch;
  end

  // Every operation in flight may still push an event and a work item.
  assign room = (32'(ev_count) + 32'(in_flight) < EV_DEPTH)
             && (32'(work_count) + 32'(in_flight) < WORK_DEPTH);

  assign pkt_ready = init_done && !replay && !held_valid && !init_out_valid && !fill_out_valid
                   && room;
  assign pick_replay = replay || held_valid;
  assign pick_sweep = !pick_replay && !sweep_done;
  assign pick_init = !pick_replay && sweep_done && init_out_valid;
  assign pick_pkt = pkt_valid && pkt_ready;
  assign init_pop = pick_init;
  assign op_valid = pick_replay || pick_sweep || pick_init || pick_pkt;
  assign issue = op_valid && !pick_replay;

  always_comb begin
    if (replay) begin
      op = replay_op;
    end else if (held_valid) begin
      op = held_op;
    end else if (pick_sweep) begin
      op = sweep_op;
    end else if (pick_init) begin
      op = init_op;
    end else begin
      op = pkt_op;
    end
  end

  // RQ CACHE WRITE
  // An open or sweep clears every slot of its QP as it is selected. A
  // replayed open has done so already and must not clear later fills.
  // Packets wait while fills are queued, so a packet after a fill finds it.
  // A fill arriving with an open or close counts as the later of the two.
  assign clear_slots = op_valid && !pick_replay
                    && ((op.kind == PL_OP_OPEN) || (op.kind == PL_OP_CLEAR));
  assign fill_bypass = rq_fill_valid && !fill_out_valid && !init_out_valid && !rcv_init_valid
                    && !clear_slots;
  assign fill_pop = fill_out_valid && !init_out_valid && !clear_slots;
  assign fill_push = rq_fill_valid && !fill_bypass;
  assign fill = fill_pop ? fill_head : rq_fill;

  always_comb begin
    rqc_we    = '0;
    rqc_waddr = rq_fill.qpn[QA-1:0];
    rqc_wdata = '0;
    if (clear_slots) begin
      rqc_we    = '1;
      rqc_waddr = op.qpn[QA-1:0];
    end else if (fill_pop || fill_bypass) begin
      rqc_we[fill.slot] = 1'b1;
      rqc_waddr         = fill.qpn[QA-1:0];
      rqc_wdata.valid   = 1'b1;
      rqc_wdata.rq_idx  = fill.rq_idx;
      rqc_wdata.addr    = fill.addr;
      rqc_wdata.length  = fill.length;
    end
  end

  // STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_qpn    <= '0;
      behind_valid <= 1'b0;
      held_valid   <= 1'b0;
      in_flight    <= '0;
    end else begin
      if (pick_sweep) begin
        sweep_qpn <= sweep_qpn + 1'b1;
      end
      behind_valid <= op_valid;
      held_valid   <= replay && behind_valid;
      in_flight    <= in_flight + FLIGHT_W'(issue) - FLIGHT_W'(op_exit);
    end
  end

  always_ff @(posedge clk) begin
    if (replay) begin
      held_op <= replay_next;
    end
  end

  assign idle = (in_flight == '0);

`ifndef SYNTHESIS
  a_init_room :
  assert property (@(posedge clk) disable iff (!rst_n) rcv_init_valid |-> init_in_ready);
  a_fill_room :
  assert property (@(posedge clk) disable iff (!rst_n) fill_push |-> fill_in_ready);
  a_fill_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    rq_fill_valid |-> rq_fill.slot == rq_fill.rq_idx[SLOT_W-1:0]);
  a_init_qpn :
  assert property (@(posedge clk) disable iff (!rst_n)
    rcv_init_valid |-> 32'(rcv_init.qpn) < CFG.num_qp);
  a_fill_qpn :
  assert property (@(posedge clk) disable iff (!rst_n)
    rq_fill_valid |-> 32'(rq_fill.qpn) < CFG.num_qp);
  a_pkt_qpn :
  assert property (@(posedge clk) disable iff (!rst_n) pkt_valid |-> 32'(pkt.qpn) < CFG.num_qp);
  a_pkt_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    pkt_valid && !pkt_ready |=> pkt_valid && $stable(
      pkt
  ));
  a_pkt_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
    pkt_valid |-> pkt.has_payload_beats == (pkt.payload_len != '0));
  // A stall needs a packet in classification, and S1 is empty in the cycle of a replay.
  a_replay_alone :
  assert property (@(posedge clk) disable iff (!rst_n) replay |-> !held_valid && !$past(replay));
  // Classification, six unresolved stages, S8 and two replayed operations
  a_flight_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(in_flight) <= PEND + 4);
`endif

endmodule
