// Write tracking, completion points and receive completion requests
module nv_rx_placement_track
  import nv_pkg::*;
  import nv_rx_placement_pkg::*;
#(
    parameter nv_cfg_t CFG = NV_CFG_DEFAULT,
    parameter type rcq_req_t = nv_rcq_req_t,
    parameter type axi_b_t = nv_axi_b_t,
    parameter int unsigned TRACK_DEPTH = 256,
    parameter int unsigned CPL_SLOTS = 8,
    localparam int unsigned QA = (CFG.num_qp > 1) ? $clog2(CFG.num_qp) : 1,
    localparam int unsigned CPL_CW = $clog2(CPL_SLOTS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Tracking entries from the write engine
    input  logic      trk_valid,
    output logic      trk_ready,
    input  pl_track_t trk,

    // Write responses
    input  logic   b_valid,
    output logic   b_ready,
    input  axi_b_t b,

    // Open or sweep of a QP, from the state pipeline
    input logic init_valid,
    input qpn_t init_qpn,

    // Message lengths, written by the state pipeline
    input logic                 len_we,
    input logic [QA+SLOT_W-1:0] len_waddr,
    input len_t                 len_wdata,

    // Confirmed count for RX_DATA, answer one cycle later
    input  logic     conf_re,
    input  qpn_t     conf_raddr,
    output pl_conf_t conf_rdata,

    // Receive completion requests
    output logic     rcq_req_valid,
    input  logic     rcq_req_ready,
    output rcq_req_t rcq_req,

    // RX_COMPLETE to the event merge
    output logic              cpl_ev_valid,
    output qpn_t              cpl_ev_qpn,
    output msn_t              cpl_ev_conf,
    input  logic [CPL_CW-1:0] cpl_ev_used,
    output qpn_t              cpl_probe_qpn,
    input  logic              cpl_probe_hit,

    // Fence accounting
    output logic pop_valid,
    output logic pop_epoch,
    output logic issue_valid,
    output logic issue_epoch,
    output logic rcq_done_valid,
    output logic rcq_done_epoch,
    output logic busy
);

  localparam int unsigned RCQ_DEPTH = 4;
  localparam int unsigned RCQ_CW = $clog2(RCQ_DEPTH + 1);
  localparam int unsigned TRACK_CW = $clog2(TRACK_DEPTH + 2);

  // TRACKING FIFO AND WRITE RESPONSES
  // Responses are taken at once and queued in order. The n-th response
  // belongs to the n-th burst entry, which is never behind the head.
  logic                     head_valid;
  logic                     head_pop;
  pl_track_t                head;
  logic                     resp_valid;
  logic                     resp_pop;
  logic                     resp_err;
  logic                     resp_in_ready;
  logic      [TRACK_CW-1:0] track_count;

  nv_ram_fifo #(
      .T    (pl_track_t),
      .DEPTH(TRACK_DEPTH)
  ) u_track_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (trk_valid),
      .in_ready (trk_ready),
      .in_data  (trk),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .count    (track_count)
  );

  assign b_ready = 1'b1;

  // The level is not needed, since the queue is never fuller than the tracking FIFO.
  /* verilator lint_off PINCONNECTEMPTY */
  nv_ram_fifo #(
      .T    (logic),
      .DEPTH(TRACK_DEPTH)
  ) u_resp_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (b_valid),
      .in_ready (resp_in_ready),
      .in_data  (b.resp != AXI_OKAY),
      .out_valid(resp_valid),
      .out_ready(resp_pop),
      .out_data (resp_err),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // HEAD SEQUENCER
  // A marker entry completes its messages one a cycle. The burst in front
  // of the marker is retired with the first of them.
  logic       [COUNT_W-1:0] part;  // messages of the head entry already issued
  logic                     burst_done;  // the head entry's burst is retired
  logic                     need_resp;
  logic                     room;
  logic                     head_ready;  // the head goes unless an open or sweep takes the slot
  logic                     head_go;
  logic                     head_read;
  logic                     head_last;
  logic                     c1_valid;
  pl_cpl_op_t               c1_op;
  logic       [ RCQ_CW-1:0] rcq_count;
  pl_cpl_op_t               head_op;
  pl_cpl_op_t               c0_op;
  logic                     c0_valid;

  assign need_resp = head.burst && !burst_done;
  // A completion of a QP already queued for RX_COMPLETE needs no new entry.
  assign cpl_probe_qpn = head.qpn;
  assign room          = (32'(rcq_count) + 32'(c1_valid && c1_op.complete) < RCQ_DEPTH)
                      && (cpl_probe_hit || (32'(cpl_ev_used) + 32'(c1_valid && c1_op.complete) < CPL_SLOTS));
  assign head_ready = head_valid && (!need_resp || resp_valid) && (!head.marker || room);
  assign head_go = head_ready && !init_valid;
  assign head_last = !head.marker || (part == head.count - 1'b1);
  assign head_pop = head_go && head_last;
  assign resp_pop = head_go && need_resp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part       <= '0;
      burst_done <= 1'b0;
    end else if (head_pop) begin
      part       <= '0;
      burst_done <= 1'b0;
    end else if (head_go) begin
      part       <= part + 1'b1;
      burst_done <= 1'b1;
    end
  end

  always_comb begin
    head_op          = '0;
    head_op.qpn      = head.qpn;
    head_op.set_err  = need_resp && resp_err;
    head_op.complete = head.marker;
    head_op.msn      = head.msn + MSN_W'(part);
    head_op.lenerr   = head.lenerr[part[SLOT_W-1:0]];
    head_op.epoch    = head.epoch;
  end

  // C0: OPERATION AND READS
  // An open or sweep takes the slot at once, since it has no ready.
  always_comb begin
    c0_op = head_op;
    if (init_valid) begin
      c0_op      = '0;
      c0_op.init = 1'b1;
      c0_op.qpn  = init_qpn;
    end
  end

  assign c0_valid  = init_valid || (head_go && (head_op.set_err || head_op.complete));

  // The head reads even in a cycle an open or sweep takes, and then the word is
  // not used. An open needs no read, so init_valid stays off the read enables
  // and addresses.
  assign head_read = head_ready && (head_op.set_err || head_op.complete);

  pl_conf_t conf_a;
  pl_conf_t conf_b;
  len_t     msg_len;
  logic     conf_we;
  pl_conf_t conf_wdata;
  logic     last_we;
  qpn_t     last_qpn;
  pl_conf_t last_wdata;

  nv_ram_1r1w #(
      .DEPTH(CFG.num_qp),
      .WIDTH($bits(pl_conf_t))
  ) u_conf_ram (
      .clk  (clk),
      .we   (conf_we),
      .waddr(c1_op.qpn[QA-1:0]),
      .wdata(conf_wdata),
      .re   (head_read),
      .raddr(head.qpn[QA-1:0]),
      .rdata(conf_a)
  );

  // Copy read by the state pipeline
  nv_ram_1r1w #(
      .DEPTH(CFG.num_qp),
      .WIDTH($bits(pl_conf_t))
  ) u_conf_copy_ram (
      .clk  (clk),
      .we   (conf_we),
      .waddr(c1_op.qpn[QA-1:0]),
      .wdata(conf_wdata),
      .re   (conf_re),
      .raddr(conf_raddr[QA-1:0]),
      .rdata(conf_b)
  );

  nv_ram_1r1w #(
      .DEPTH(CFG.num_qp * SLOTS),
      .WIDTH(LEN_W)
  ) u_len_ram (
      .clk  (clk),
      .we   (len_we),
      .waddr(len_waddr),
      .wdata(len_wdata),
      .re   (head_ready && head_op.complete),
      .raddr({head.qpn[QA-1:0], head_op.msn[SLOT_W-1:0]}),
      .rdata(msg_len)
  );

  // C1: CONFIRMED COUNT UPDATE
  pl_conf_t      c1_conf;
  pl_rcq_entry_t rcq_in;
  logic          rcq_in_ready;
  logic          rcq_out_valid;
  pl_rcq_entry_t rcq_out;
  logic          copy_hit;
  pl_conf_t      copy_wdata;

  // The write of C1 is kept a cycle for the bypass below.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c1_valid <= 1'b0;
      last_we  <= 1'b0;
    end else begin
      c1_valid <= c0_valid;
      last_we  <= conf_we;
    end
  end

  always_ff @(posedge clk) begin
    if (c0_valid) begin
      c1_op <= c0_op;
    end
    last_qpn   <= c1_op.qpn;
    last_wdata <= conf_wdata;
  end

  // The RAM returns the old word when the previous operation wrote it.
  assign c1_conf = (last_we && (last_qpn == c1_op.qpn)) ? last_wdata : conf_a;

  always_comb begin
    conf_wdata = '0;
    if (!c1_op.init) begin
      conf_wdata.err   = c1_conf.err || c1_op.set_err;
      conf_wdata.conf  = c1_conf.conf + MSN_W'(c1_op.complete);
      // A failed write must never be confirmed to the sender
      conf_wdata.acked = conf_wdata.err ? c1_conf.acked : conf_wdata.conf;
    end
  end

  assign conf_we = c1_valid;

  always_comb begin
    rcq_in            = '0;
    rcq_in.req.qpn    = c1_op.qpn;
    rcq_in.req.rq_idx = c1_op.msn;
    rcq_in.req.bytes  = msg_len;
    rcq_in.epoch      = c1_op.epoch;
    if (conf_wdata.err) begin
      rcq_in.req.status = ST_DMA_ERROR;
    end else if (c1_op.lenerr) begin
      rcq_in.req.status = ST_LENGTH_ERROR;
    end else begin
      rcq_in.req.status = ST_OK;
    end
  end

  nv_fifo #(
      .T    (pl_rcq_entry_t),
      .DEPTH(RCQ_DEPTH)
  ) u_rcq_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (c1_valid && c1_op.complete),
      .in_ready (rcq_in_ready),
      .in_data  (rcq_in),
      .out_valid(rcq_out_valid),
      .out_ready(rcq_req_ready),
      .out_data (rcq_out),
      .count    (rcq_count)
  );

  assign rcq_req_valid = rcq_out_valid;
  assign rcq_req       = rcq_req_t'(rcq_out.req);

  assign cpl_ev_valid  = c1_valid && c1_op.complete;
  assign cpl_ev_qpn    = c1_op.qpn;
  assign cpl_ev_conf   = conf_wdata.acked;

  // CONFIRMED COUNT FOR RX_DATA
  // The copy returns the old word when C1 writes it in the cycle of the read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_hit <= 1'b0;
    end else if (conf_re) begin
      copy_hit <= conf_we && (c1_op.qpn == conf_raddr);
    end
  end

  always_ff @(posedge clk) begin
    if (conf_re) begin
      copy_wdata <= conf_wdata;
    end
  end

  assign conf_rdata     = copy_hit ? copy_wdata : conf_b;

  // FENCE ACCOUNTING
  assign pop_valid      = head_pop;
  assign pop_epoch      = head.epoch;
  assign issue_valid    = head_go && head.marker;
  assign issue_epoch    = head.epoch;
  assign rcq_done_valid = rcq_out_valid && rcq_req_ready;
  assign rcq_done_epoch = rcq_out.epoch;
  assign busy           = c1_valid;

`ifndef SYNTHESIS
  a_resp_room :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> resp_in_ready);
  a_resp_id :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> b.id == AXI_ID_PLACEMENT);
  a_rcq_room :
  assert property (@(posedge clk) disable iff (!rst_n) c1_valid && c1_op.complete |-> rcq_in_ready);
  // Completions follow the confirmed count, so they are in RQ order.
  a_rcq_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    c1_valid && c1_op.complete |-> c1_conf.conf == c1_op.msn);
  a_marker_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_valid && head.marker |-> head.count != '0 && 32'(head.count) <= SLOTS);
  a_entry_kind :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> head.burst || head.marker);
  a_rcq_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rcq_req_valid && !rcq_req_ready |=> rcq_req_valid && $stable(
      rcq_req
  ));
  a_track_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(track_count) <= TRACK_DEPTH + 1);
`endif

endmodule
