// RX_DATA and RX_COMPLETE events onto the one event port
module nv_rx_placement_event
  import nv_pkg::*;
  import nv_rx_placement_pkg::*;
#(
    parameter nv_cfg_t CFG = NV_CFG_DEFAULT,
    parameter type rx_event_t = nv_rx_event_t,
    parameter int unsigned EV_DEPTH = 16,
    parameter int unsigned CPL_SLOTS = 8,
    localparam int unsigned QA = (CFG.num_qp > 1) ? $clog2(CFG.num_qp) : 1,
    localparam int unsigned EV_CW = $clog2(EV_DEPTH + 2),
    localparam int unsigned CPL_CW = $clog2(CPL_SLOTS + 1)
) (
    input logic clk,
    input logic rst_n,

    // RX_DATA from the state pipeline, one a packet
    input  logic                    data_valid,
    input  pl_rx_data_t             data,
    output logic        [EV_CW-1:0] data_count,

    // rcv_nxt and SACK map after each operation
    input logic    ack_we,
    // QPN bits above the table index are zero below 4,096 QPs
    /* verilator lint_off UNUSEDSIGNAL */
    input qpn_t    ack_qpn,
    /* verilator lint_on UNUSEDSIGNAL */
    input pl_ack_t ack,

    // Confirmed count after a completion
    input  logic              cpl_valid,
    input  qpn_t              cpl_qpn,
    input  msn_t              cpl_conf,
    output logic [CPL_CW-1:0] cpl_used,
    input  qpn_t              probe_qpn,  // QP of the next completion
    output logic              probe_hit,  // it merges into an entry not at the head

    output logic      rx_ev_valid,
    input  logic      rx_ev_ready,
    output rx_event_t rx_ev
);

  localparam int unsigned SLOT_IW = $clog2(CPL_SLOTS);

  // RX_DATA QUEUE
  logic        data_out_valid;
  logic        data_pop;
  pl_rx_data_t data_head;
  logic        data_in_ready;

  nv_ram_fifo #(
      .T    (pl_rx_data_t),
      .DEPTH(EV_DEPTH)
  ) u_data_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (data_valid),
      .in_ready (data_in_ready),
      .in_data  (data),
      .out_valid(data_out_valid),
      .out_ready(data_pop),
      .out_data (data_head),
      .count    (data_count)
  );

  // RX_COMPLETE QUEUE
  // One entry a QP: a later completion of a queued QP raises its count in
  // place, since the event that leaves carries the newest count anyway.
  logic [CPL_SLOTS-1:0] cpl_live;
  qpn_t [CPL_SLOTS-1:0] cpl_qpns;
  msn_t [CPL_SLOTS-1:0] cpl_confs;
  logic [  SLOT_IW-1:0] cpl_head;
  logic [  SLOT_IW-1:0] cpl_tail;
  logic [CPL_SLOTS-1:0] cpl_match;
  logic                 cpl_merge;
  logic                 cpl_alloc;
  logic                 cpl_pop;

  // An entry leaving in this cycle has read its count already.
  always_comb begin
    for (int i = 0; i < CPL_SLOTS; i++) begin
      cpl_match[i] = cpl_live[i] && (cpl_qpns[i] == cpl_qpn)
                  && !(cpl_pop && (SLOT_IW'(i) == cpl_head));
    end
  end

  assign cpl_merge = cpl_valid && (|cpl_match);
  assign cpl_alloc = cpl_valid && !(|cpl_match);

  // An entry behind the head cannot leave in the next cycle, since the head
  // is read one cycle before it leaves.
  always_comb begin
    probe_hit = 1'b0;
    for (int i = 0; i < CPL_SLOTS; i++) begin
      if (cpl_live[i] && (cpl_qpns[i] == probe_qpn) && (SLOT_IW'(i) != cpl_head)) begin
        probe_hit = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_live <= '0;
      cpl_head <= '0;
      cpl_tail <= '0;
      cpl_used <= '0;
    end else begin
      cpl_used <= cpl_used + CPL_CW'(cpl_alloc) - CPL_CW'(cpl_pop);
      if (cpl_pop) begin
        cpl_live[cpl_head] <= 1'b0;
        cpl_head           <= cpl_head + 1'b1;
      end
      if (cpl_alloc) begin
        cpl_live[cpl_tail] <= 1'b1;
        cpl_tail           <= cpl_tail + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cpl_alloc) begin
      cpl_qpns[cpl_tail]  <= cpl_qpn;
      cpl_confs[cpl_tail] <= cpl_conf;
    end
    // The match is one-hot and writes its entry without an index.
    for (int i = 0; i < CPL_SLOTS; i++) begin
      if (cpl_merge && cpl_match[i]) begin
        cpl_confs[i] <= cpl_conf;
      end
    end
  end

  // QPS OF THE QUEUED RX_DATA
  // An RX_COMPLETE never leaves ahead of a queued RX_DATA of its QP. Its
  // count and rcv_nxt are newer than that event's, and the ACKs built from
  // the two would go back.
  localparam int unsigned HELD = EV_DEPTH + 1;  // RAM words and the output word
  localparam int unsigned HELD_IW = $clog2(HELD);

  logic [   HELD-1:0] held_live;
  qpn_t [   HELD-1:0] held_qpns;
  logic [HELD_IW-1:0] held_in;
  logic [HELD_IW-1:0] held_out;
  logic               cpl_blocked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_live <= '0;
      held_in   <= '0;
      held_out  <= '0;
    end else begin
      if (data_pop) begin
        held_live[held_out] <= 1'b0;
        held_out <= (held_out == HELD_IW'(HELD - 1)) ? '0 : held_out + 1'b1;
      end
      if (data_valid) begin
        held_live[held_in] <= 1'b1;
        held_in <= (held_in == HELD_IW'(HELD - 1)) ? '0 : held_in + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (data_valid) begin
      held_qpns[held_in] <= data.qpn;
    end
  end

  always_comb begin
    cpl_blocked = 1'b0;
    for (int i = 0; i < HELD; i++) begin
      if (held_live[i] && (held_qpns[i] == cpl_qpns[cpl_head])) begin
        cpl_blocked = 1'b1;
      end
    end
  end

  // ACK STATE COPY
  // Read for the queue head every cycle it is live; the head may leave once
  // the word read for it is back. An RX_DATA leaves its queue two cycles or
  // more after its state was written here, so the word read is never older
  // than an RX_DATA already sent for the QP.
  pl_ack_t               head_ack;
  logic                  read_live;
  logic    [SLOT_IW-1:0] read_index;
  logic                  cpl_ready;

  nv_ram_1r1w #(
      .DEPTH(CFG.num_qp),
      .WIDTH($bits(pl_ack_t))
  ) u_ack_ram (
      .clk  (clk),
      .we   (ack_we),
      .waddr(ack_qpn[QA-1:0]),
      .wdata(ack),
      .re   (cpl_live[cpl_head]),
      .raddr(cpl_qpns[cpl_head][QA-1:0]),
      .rdata(head_ack)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_live <= 1'b0;
    end else begin
      read_live <= cpl_live[cpl_head] && !cpl_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (cpl_live[cpl_head]) begin
      read_index <= cpl_head;
    end
  end

  assign cpl_ready = read_live && cpl_live[cpl_head] && (read_index == cpl_head);

  // OUTPUT REGISTER
  // RX_DATA goes first. RX_COMPLETE takes the gaps, or the next slot once it
  // has waited WAIT_LIMIT cycles.
  localparam int unsigned WAIT_LIMIT = 32;
  localparam int unsigned WAIT_W = $clog2(WAIT_LIMIT + 1);

  logic                   out_load;
  logic                   pick_cpl;
  logic      [WAIT_W-1:0] cpl_wait;
  rx_event_t              next_ev;

  assign out_load = !rx_ev_valid || rx_ev_ready;
  assign pick_cpl = cpl_ready && !cpl_blocked &&
      (!data_out_valid || (cpl_wait == WAIT_W'(WAIT_LIMIT)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_wait <= '0;
    end else if (!cpl_ready || cpl_pop) begin
      cpl_wait <= '0;
    end else if (cpl_wait != WAIT_W'(WAIT_LIMIT)) begin
      cpl_wait <= cpl_wait + 1'b1;
    end
  end
  assign data_pop = out_load && data_out_valid && !pick_cpl;
  assign cpl_pop  = out_load && pick_cpl;

  always_comb begin
    next_ev = '0;
    if (pick_cpl) begin
      next_ev.ev.kind                      = EV_RX_COMPLETE;
      next_ev.ev.qpn                       = cpl_qpns[cpl_head];
      next_ev.ev.body.rx_complete.conf_msn = cpl_confs[cpl_head];
      next_ev.ev.body.rx_complete.rcv_nxt  = head_ack.rcv_nxt;
      next_ev.ev.body.rx_complete.sack     = head_ack.sack;
      next_ev.credited                     = 1'b0;
    end else begin
      next_ev.ev.kind                  = EV_RX_DATA;
      next_ev.ev.qpn                   = data_head.qpn;
      next_ev.ev.body.rx_data.outcome  = data_head.outcome;
      next_ev.ev.body.rx_data.ack_now  = data_head.ack_now;
      next_ev.ev.body.rx_data.conf_msn = data_head.conf;
      next_ev.ev.body.rx_data.rcv_nxt  = data_head.rcv_nxt;
      next_ev.ev.body.rx_data.sack     = data_head.sack;
      next_ev.ev.body.rx_data.psn_low  = data_head.psn_low;
      next_ev.credited                 = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_ev_valid <= 1'b0;
    end else if (out_load) begin
      rx_ev_valid <= data_pop || cpl_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (out_load && (data_pop || cpl_pop)) begin
      rx_ev <= next_ev;
    end
  end

`ifndef SYNTHESIS
  a_data_room :
  assert property (@(posedge clk) disable iff (!rst_n) data_valid |-> data_in_ready);
  a_cpl_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    cpl_alloc |-> !cpl_live[cpl_tail] || cpl_pop && (cpl_tail == cpl_head));
  a_held_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(held_live) == int'(data_count));
  a_cpl_used :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_used == CPL_CW'($countones(cpl_live)));
  a_cpl_one_match :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cpl_match));
  a_rx_ev_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_ev_valid && !rx_ev_ready |=> rx_ev_valid && $stable(
      rx_ev
  ));
`endif

endmodule
