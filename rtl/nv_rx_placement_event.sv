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
    input logic             ack_we,
    input logic    [QA-1:0] ack_waddr,
    input pl_ack_t          ack,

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
  // place, since the event that leaves carries the newest count anyway. The
  // entries wait in a ring, and the ring head moves into a candidate
  // register that is checked before it may leave. A candidate held by an
  // RX_DATA of its QP goes back to the ring tail, so that it never holds the
  // completions of other QPs behind it.
  logic [CPL_SLOTS-1:0] ring_live;
  qpn_t [CPL_SLOTS-1:0] ring_qpns;
  msn_t [CPL_SLOTS-1:0] ring_confs;
  logic [  SLOT_IW-1:0] ring_head;
  logic [  SLOT_IW-1:0] ring_tail;
  logic [  SLOT_IW-1:0] alloc_slot;
  logic [CPL_SLOTS-1:0] ring_match;
  logic                 ring_busy;
  logic                 head_match;
  logic                 cand_valid;
  qpn_t                 cand_qpn;
  msn_t                 cand_conf;
  logic                 cand_match;
  logic                 cand_take;
  logic                 cand_rotate;
  logic                 cpl_merge;
  logic                 cpl_alloc;
  logic                 cpl_pop;

  // The match against every ring entry is not registered, since a merge must
  // see the entries of this cycle. The completion's QPN comes straight from a
  // register of tracking.
  always_comb begin
    for (int i = 0; i < CPL_SLOTS; i++) begin
      ring_match[i] = ring_live[i] && (ring_qpns[i] == cpl_qpn);
    end
  end

  // Tracking holds its last QPN and count while cpl_valid is low, so the
  // candidate must match only a valid completion. A candidate leaving in this
  // cycle has read its count already.
  assign cand_match = cpl_valid && cand_valid && (cand_qpn == cpl_qpn) && !cpl_pop;
  assign cpl_merge  = cpl_valid && ((|ring_match) || cand_match);
  assign cpl_alloc  = cpl_valid && !(|ring_match) && !cand_match;

  assign ring_busy  = ring_live[ring_head];
  assign head_match = ring_match[ring_head];
  assign cand_take  = ring_busy && (!cand_valid || cpl_pop || cand_rotate);
  // The rotation takes the tail and a new entry the slot after it, which
  // keeps the tail adder off the path of the match.
  assign alloc_slot = ring_tail + SLOT_IW'(cand_rotate);

  // A ring entry cannot leave in the next cycle, since a candidate is
  // checked for a cycle before it leaves.
  always_comb begin
    probe_hit = 1'b0;
    for (int i = 0; i < CPL_SLOTS; i++) begin
      if (ring_live[i] && (ring_qpns[i] == probe_qpn)) begin
        probe_hit = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_live  <= '0;
      ring_head  <= '0;
      ring_tail  <= '0;
      cand_valid <= 1'b0;
      cpl_used   <= '0;
    end else begin
      cpl_used <= cpl_used + CPL_CW'(cpl_alloc) - CPL_CW'(cpl_pop);
      if (cand_take) begin
        ring_live[ring_head] <= 1'b0;
        ring_head            <= ring_head + 1'b1;
      end
      if (cand_rotate) begin
        ring_live[ring_tail] <= 1'b1;
      end
      if (cpl_alloc) begin
        ring_live[alloc_slot] <= 1'b1;
      end
      ring_tail <= ring_tail + SLOT_IW'(cpl_alloc) + SLOT_IW'(cand_rotate);
      if (cand_take) begin
        cand_valid <= 1'b1;
      end else if (cpl_pop || cand_rotate) begin
        cand_valid <= 1'b0;
      end
    end
  end

  // The match is one-hot and writes its entry without an index.
  always_ff @(posedge clk) begin
    for (int i = 0; i < CPL_SLOTS; i++) begin
      if (cpl_merge && ring_match[i]) begin
        ring_confs[i] <= cpl_conf;
      end
    end
    if (cand_rotate) begin
      ring_qpns[ring_tail]  <= cand_qpn;
      ring_confs[ring_tail] <= cand_match ? cpl_conf : cand_conf;
    end
    if (cpl_alloc) begin
      ring_qpns[alloc_slot]  <= cpl_qpn;
      ring_confs[alloc_slot] <= cpl_conf;
    end
  end

  always_ff @(posedge clk) begin
    if (cand_take) begin
      cand_qpn  <= ring_qpns[ring_head];
      cand_conf <= (cpl_valid && head_match) ? cpl_conf : ring_confs[ring_head];
    end else if (cand_match) begin
      cand_conf <= cpl_conf;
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
  logic               held_hit;
  logic               cand_held;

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

  // HELD is not a power of two, so the write decodes the pointer per entry
  // instead of indexing past the end.
  always_ff @(posedge clk) begin
    for (int i = 0; i < HELD; i++) begin
      if (data_valid && (held_in == HELD_IW'(i))) begin
        held_qpns[i] <= data.qpn;
      end
    end
  end

  // The compare of the candidate against the 17 queued QPNs is registered and
  // used in the next cycle. It includes the RX_DATA entering now, so it
  // covers every RX_DATA queued when the candidate leaves. An RX_DATA that
  // enters in the cycle the candidate leaves read its count after the
  // candidate's last merge and writes its state after the candidate's read,
  // so neither goes back.
  always_comb begin
    held_hit = data_valid && (data.qpn == cand_qpn);
    for (int i = 0; i < HELD; i++) begin
      if (held_live[i] && (held_qpns[i] == cand_qpn)) begin
        held_hit = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    cand_held <= held_hit;
  end

  // ACK STATE COPY
  // Read for the candidate every cycle; it may leave once both the word and
  // the compare above are for it. An RX_DATA leaves its queue two cycles or
  // more after its state was written here, so the word read is never older
  // than an RX_DATA already sent for the QP.
  pl_ack_t head_ack;
  logic    cand_checked;
  logic    cand_ready;
  logic    cand_open;

  nv_ram_1r1w #(
      .DEPTH(CFG.num_qp),
      .WIDTH($bits(pl_ack_t))
  ) u_ack_ram (
      .clk  (clk),
      .we   (ack_we),
      .waddr(ack_waddr),
      .wdata(ack),
      .re   (cand_valid),
      .raddr(cand_qpn[QA-1:0]),
      .rdata(head_ack)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_checked <= 1'b0;
    end else begin
      cand_checked <= cand_valid && !cpl_pop && !cand_rotate;
    end
  end

  assign cand_ready  = cand_valid && cand_checked;
  assign cand_open   = cand_ready && !cand_held;
  // With the ring empty a held candidate stays and is checked again.
  assign cand_rotate = cand_ready && cand_held && ring_busy;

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
  assign pick_cpl = cand_open && (!data_out_valid || (cpl_wait == WAIT_W'(WAIT_LIMIT)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cpl_wait <= '0;
    end else if (!cand_open || cpl_pop) begin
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
      next_ev.ev.qpn                       = cand_qpn;
      next_ev.ev.body.rx_complete.conf_msn = cand_conf;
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
  // RX_DATA of the candidate's QP queued now
  logic cand_queued;

  always_comb begin
    cand_queued = 1'b0;
    for (int i = 0; i < HELD; i++) begin
      if (held_live[i] && (held_qpns[i] == cand_qpn)) cand_queued = 1'b1;
    end
  end

  a_data_room :
  assert property (@(posedge clk) disable iff (!rst_n) data_valid |-> data_in_ready);
  a_cpl_room :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_alloc |-> !ring_live[alloc_slot]);
  a_rotate_room :
  assert property (@(posedge clk) disable iff (!rst_n) cand_rotate |-> !ring_live[ring_tail]);
  a_held_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(held_live) == int'(data_count));
  a_cpl_used :
  assert property (@(posedge clk) disable iff (!rst_n) int'(cpl_used) == $countones(
      ring_live
  ) + int'(cand_valid) && int'(cpl_used) <= CPL_SLOTS);
  a_cpl_one_match :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {ring_match, cand_valid && (cand_qpn == cpl_qpn)}
  ));
  a_cpl_order :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_pop |-> !cand_queued);
  a_rx_ev_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_ev_valid && !rx_ev_ready |=> rx_ev_valid && $stable(
      rx_ev
  ));

  // A count moves with its QP and changes only on a completion of that QP
  logic cand_cpl;
  logic [SLOT_IW-1:0] last_tail;
  msn_t last_head_conf;

  assign cand_cpl = cpl_valid && (cpl_qpn == cand_qpn);

  always_ff @(posedge clk) begin
    last_tail      <= ring_tail;
    last_head_conf <= ring_confs[ring_head];
  end

  a_cand_conf_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    cand_valid && !cand_take && !cand_cpl |=> $stable(
      cand_conf
  ));
  a_take_conf :
  assert property (@(posedge clk) disable iff (!rst_n)
    cand_take && !(cpl_valid && head_match) |=> cand_conf == last_head_conf);
  a_rotate_conf :
  assert property (@(posedge clk) disable iff (!rst_n)
    cand_rotate && !cand_cpl |=> ring_confs[last_tail] == $past(
      cand_conf
  ));

  for (genvar i = 0; i < CPL_SLOTS; i++) begin : g_ring_conf
    a_ring_conf_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      ring_live[i] && !(cpl_valid && (ring_qpns[i] == cpl_qpn)) |=> $stable(
        ring_confs[i]
    ));
  end
`endif

endmodule
