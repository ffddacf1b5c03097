// Event buffer: shared entries as per-QP lists, event sources and credits
module nv_event_buffer
  import nv_pkg::*;
#(
    parameter nv_cfg_t CFG = NV_CFG_DEFAULT,
    parameter type event_t = nv_event_t,
    parameter type rx_event_t = nv_rx_event_t,
    parameter type deq_event_t = nv_deq_event_t,
    parameter type credit_req_t = nv_credit_req_t,
    localparam int unsigned NUM_QP = CFG.num_qp,
    localparam int unsigned ENTRIES = CFG.ev_entries,
    localparam int unsigned QP_AW = $clog2(NUM_QP),
    localparam int unsigned ENTRY_W = $clog2(ENTRIES),
    localparam int unsigned FREE_W = ENTRY_W + 1,
    localparam int unsigned COUNT_W = ENTRY_W + 2
) (
    input  logic        clk,
    input  logic        rst_n,
    // Only the QP cap is read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  nv_csr_cfg_t csr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        init_done,
    // credits
    input  logic        cred_req_valid,
    input  credit_req_t cred_req,
    output logic        cred_rsp_valid,
    output logic        cred_rsp_ok,
    // sources
    input  logic        ack_ev_valid,
    output logic        ack_ev_ready,
    input  event_t      ack_ev,
    input  logic        rx_ev_valid,
    output logic        rx_ev_ready,
    input  rx_event_t   rx_ev,
    input  logic        tmr_ev_valid,
    output logic        tmr_ev_ready,
    input  event_t      tmr_ev,
    input  logic        host_ev_valid,
    output logic        host_ev_ready,
    input  event_t      host_ev,
    // scheduler and pipeline
    output logic        notice_valid,
    output qpn_t        notice_qpn,
    input  logic        deq_valid,
    input  qpn_t        deq_qpn,
    output logic        out_valid,
    output deq_event_t  out_ev,
    output nv_cnt_vec_t cnt_inc
);

  typedef logic [QP_AW-1:0] qp_index_t;
  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [FREE_W-1:0] free_count_t;
  typedef logic [COUNT_W-1:0] count_t;

  localparam free_count_t RESERVE = free_count_t'(CFG.ev_reserved);

  // PER-QP CLEAR
  logic      sweep_valid;
  qp_index_t sweep_idx;

  assign sweep_valid = !init_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_idx <= '0;
      init_done <= 1'b0;
    end else if (!init_done) begin
      sweep_idx <= sweep_idx + 1'b1;
      if (sweep_idx == qp_index_t'(NUM_QP - 1)) begin
        init_done <= 1'b1;
      end
    end
  end

  // FREE ENTRIES
  logic        alloc_valid;
  entry_t      alloc_entry;
  logic        free_valid;
  entry_t      free_entry;
  free_count_t free_count;
  logic        list_alloc_valid;
  entry_t      list_alloc_entry;
  logic        list_alloc_take;

  // MERGE
  typedef struct packed {
    logic       rx_data;     // tail is an RX_DATA
    logic       ack_now;
    logic [7:0] count;       // accepted packets the tail stands for
    logic       high_valid;  // high_psn is placed above the tail's rcv_nxt
    psn_t       high_psn;
  } tail_info_t;

  event_t      stage_event;
  entry_t      stage_entry;
  logic        tail_open;
  tail_info_t  tail_info;
  tail_info_t  info_wdata;
  logic        merge;
  event_t      merge_event;

  // Entries free and not held for an outstanding credit
  // A grant reaches these counts one cycle late, to keep the credit check
  // off the path into them. Until then the decisions below subtract it
  // through thresholds one higher, so they stay exact.
  free_count_t spare;
  free_count_t credits_out;
  logic        grant_late;  // grant of the previous cycle, not yet counted
  logic        spare_over_reserve;
  logic        spare_any;
  logic        spare_over_1;
  logic        spare_over_reserve_1;
  logic        spare_over_reserve_2;

  assign grant_late           = cred_rsp_ok;
  assign spare_over_1         = spare > free_count_t'(1);
  assign spare_over_reserve_1 = spare > RESERVE + free_count_t'(1);
  assign spare_over_reserve_2 = spare > RESERVE + free_count_t'(2);
  assign spare_over_reserve   = grant_late ? spare_over_reserve_1 : spare > RESERVE;
  assign spare_any            = grant_late ? spare_over_1 : spare != '0;

  // SOURCE SELECT
  // Network events go first, ACK and placement taking turns. Timer and host
  // events take turns in cycles without a network event.
  logic net_turn_rx;
  logic local_turn_host;
  logic network_valid;
  logic pick_ack;
  logic pick_rx;
  logic pick_tmr;
  logic pick_host;

  assign network_valid = ack_ev_valid || rx_ev_valid;
  assign pick_rx = rx_ev_valid && (net_turn_rx || !ack_ev_valid);
  assign pick_ack = ack_ev_valid && !pick_rx;
  assign pick_host = !network_valid && host_ev_valid && (local_turn_host || !tmr_ev_valid);
  assign pick_tmr = !network_valid && tmr_ev_valid && !pick_host;

  // ADMISSION
  // An uncredited RX_COMPLETE may not reach into the reserve, so it is taken
  // and dropped when it would. Timer and host events may use the reserve
  // but never an entry held for a credit.
  logic   rx_skip;
  logic   local_room;
  logic   take_ack;
  logic   take_rx;
  logic   take_tmr;
  logic   take_host;
  logic   enq_valid;
  logic   enq_credited;
  logic   enq_uncredited;
  event_t enq_event;

  assign rx_skip = !rx_ev.credited && !spare_over_reserve;
  assign local_room = alloc_valid && spare_any;
  assign take_ack = init_done && pick_ack && alloc_valid;
  assign take_rx = init_done && pick_rx && (rx_skip || alloc_valid);
  assign take_tmr = init_done && pick_tmr && local_room;
  assign take_host = init_done && pick_host && local_room;

  assign ack_ev_ready = take_ack;
  assign rx_ev_ready = take_rx;
  assign tmr_ev_ready = take_tmr;
  assign host_ev_ready = take_host;

  assign enq_valid = take_ack || (take_rx && !rx_skip) || take_tmr || take_host;
  assign enq_credited = take_ack || (take_rx && rx_ev.credited);
  assign enq_uncredited = enq_valid && !enq_credited;

  always_comb begin
    enq_event = host_ev;
    if (pick_ack) begin
      enq_event = ack_ev;
    end else if (pick_rx) begin
      enq_event = rx_ev.ev;
    end else if (pick_tmr) begin
      enq_event = tmr_ev;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      net_turn_rx     <= 1'b0;
      local_turn_host <= 1'b0;
    end else begin
      if (take_ack || take_rx) begin
        net_turn_rx <= take_ack;
      end
      if (take_tmr || take_host) begin
        local_turn_host <= take_tmr;
      end
    end
  end

  // RETURNED ENTRIES
  // The entry of an enqueue that merged comes back here and is handed out
  // before the free list's. The store grows only in a cycle without an
  // enqueue, and the next cycle then has no merge, so two places suffice.
  logic   [1:0] reuse_count;
  entry_t       reuse_entry [2];
  logic         reuse_pop;

  assign reuse_pop       = enq_valid && (reuse_count != '0);
  assign alloc_valid     = list_alloc_valid || (reuse_count != '0);
  assign alloc_entry     = (reuse_count != '0) ? reuse_entry[0] : list_alloc_entry;
  assign list_alloc_take = enq_valid && (reuse_count == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reuse_count <= '0;
    end else begin
      reuse_count <= reuse_count + 2'(merge) - 2'(reuse_pop);
    end
  end

  always_ff @(posedge clk) begin
    case ({
      merge, reuse_pop
    })
      2'b11:   reuse_entry[0] <= stage_entry;
      2'b10: begin
        reuse_entry[0] <= stage_entry;
        reuse_entry[1] <= reuse_entry[0];
      end
      2'b01:   reuse_entry[0] <= reuse_entry[1];
      default: ;
    endcase
  end

  // CREDITS
  logic      credit_room;
  logic      count_rd_valid;
  qp_index_t count_rd_idx;
  count_t    count_rd_unc;
  count_t    count_rd_deq;

  // The check sees this cycle's uncredited enqueue, so the shared count is exact.
  always_comb begin
    case ({
      grant_late, enq_uncredited
    })
      2'b00:   credit_room = spare > RESERVE;
      2'b11:   credit_room = spare_over_reserve_2;
      default: credit_room = spare_over_reserve_1;
    endcase
  end

  nv_event_buffer_credit #(
      .NUM_QP (NUM_QP),
      .COUNT_W(COUNT_W)
  ) u_credit (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .sweep_idx     (sweep_idx),
      .qp_cap        (csr.qp_cap),
      .req_valid     (cred_req_valid),
      .req_idx       (qp_index_t'(cred_req.qpn)),
      .rsp_valid     (cred_rsp_valid),
      .rsp_ok        (cred_rsp_ok),
      .count_rd_valid(count_rd_valid),
      .count_rd_idx  (count_rd_idx),
      .count_unc     (count_rd_unc),
      .count_deq     (count_rd_deq),
      .room          (credit_room)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare       <= free_count_t'(ENTRIES);
      credits_out <= '0;
    end else begin
      spare       <= spare + free_count_t'(free_valid) + free_count_t'(merge) -
          free_count_t'(enq_uncredited) - free_count_t'(grant_late);
      credits_out <= credits_out + free_count_t'(grant_late) - free_count_t'(enq_credited);
    end
  end

  nv_event_buffer_free #(
      .ENTRIES(ENTRIES)
  ) u_free (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc_valid(list_alloc_valid),
      .alloc_entry(list_alloc_entry),
      .alloc_take (list_alloc_take),
      .free_valid (free_valid),
      .free_entry (free_entry),
      .free_count (free_count)
  );

  // MERGE DECISION
  // An RX_DATA folds into a tail RX_DATA of its QP. The merged event keeps
  // the newer snapshot, the OR of ack_now, the accepted count and the
  // highest placed PSN still above the newer rcv_nxt.
  nv_rx_outcome_e       stage_outcome;
  logic                 stage_ack_now;
  psn_t                 stage_rcv_nxt;
  logic                 stage_rx_data;
  logic                 stage_accepted;
  logic           [8:0] stage_offset;
  logic                 stage_above;
  psn_t                 tail_distance;
  logic                 tail_above;
  logic                 keep_tail;

  assign stage_outcome = stage_event.body.rx_data.outcome;
  assign stage_ack_now = stage_event.body.rx_data.ack_now;
  assign stage_rcv_nxt = stage_event.body.rx_data.rcv_nxt;
  assign stage_rx_data = (stage_event.kind == EV_RX_DATA);
  assign stage_accepted = (stage_outcome == RXO_ACCEPTED);
  assign stage_offset = stage_event.body.rx_data.psn_low - stage_rcv_nxt[8:0];
  assign stage_above = (stage_accepted || (stage_outcome == RXO_LENGTH_ERROR)) &&
      !stage_offset[8] && (stage_offset != '0);
  assign tail_distance = tail_info.high_psn - stage_rcv_nxt;
  assign tail_above = tail_info.high_valid && (tail_distance[PSN_W-1:8] == '0) &&
      (tail_distance[7:0] != '0);
  assign keep_tail = tail_above && (!stage_above || (tail_distance[7:0] > stage_offset[7:0]));
  assign merge = tail_open && stage_rx_data && tail_info.rx_data && (tail_info.count != '1);

  always_comb begin
    merge_event = stage_event;
    merge_event.body.rx_data.ack_now = stage_ack_now || tail_info.ack_now;
    merge_event.body.rx_data.folded = tail_info.count;
    if (keep_tail) begin
      merge_event.body.rx_data.psn_low = tail_info.high_psn[8:0];
      merge_event.body.rx_data.kept = 1'b1;
    end
  end

  always_comb begin
    info_wdata = '0;
    if (stage_rx_data) begin
      info_wdata.rx_data = 1'b1;
      info_wdata.ack_now = stage_ack_now || (merge && tail_info.ack_now);
      info_wdata.count = (merge ? tail_info.count : '0) + 8'(stage_accepted);
      info_wdata.high_valid = (merge && keep_tail) || stage_above;
      info_wdata.high_psn   = (merge && keep_tail) ? tail_info.high_psn :
          stage_rcv_nxt + PSN_W'(stage_offset);
    end
  end

  // LISTS
  nv_event_buffer_lists #(
      .NUM_QP     (NUM_QP),
      .ENTRIES    (ENTRIES),
      .event_t    (event_t),
      .deq_event_t(deq_event_t),
      .INFO_W     ($bits(tail_info_t))
  ) u_lists (
      .clk           (clk),
      .rst_n         (rst_n),
      .sweep_valid   (sweep_valid),
      .sweep_idx     (sweep_idx),
      .enq_valid     (enq_valid),
      .enq_idx       (qp_index_t'(enq_event.qpn)),
      .enq_entry     (alloc_entry),
      .enq_credited  (enq_credited),
      .enq_event     (enq_event),
      .stage_event   (stage_event),
      .stage_entry   (stage_entry),
      .tail_open     (tail_open),
      .tail_info     (tail_info),
      .merge         (merge),
      .merge_event   (merge_event),
      .info_wdata    (info_wdata),
      .notice_valid  (notice_valid),
      .notice_qpn    (notice_qpn),
      .deq_valid     (deq_valid),
      .deq_idx       (qp_index_t'(deq_qpn)),
      .out_valid     (out_valid),
      .out_ev        (out_ev),
      .free_valid    (free_valid),
      .free_entry    (free_entry),
      .count_rd_valid(count_rd_valid),
      .count_rd_idx  (count_rd_idx),
      .count_rd_unc  (count_rd_unc),
      .count_rd_deq  (count_rd_deq)
  );

  // COUNTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_inc <= '0;
    end else begin
      cnt_inc <= '0;
      cnt_inc[CNT_EV_ENQUEUED] <= enq_valid;
      cnt_inc[CNT_PL_COMPLETE_SKIPPED] <= take_rx && rx_skip;
      cnt_inc[CNT_EV_WAIT_FULL] <= init_done && (tmr_ev_valid || host_ev_valid) && !local_room;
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

  // Handshakes
  a_ack_stable :
  assert property (held(ack_ev_valid, ack_ev_ready, ack_ev));
  a_rx_stable :
  assert property (held(rx_ev_valid, rx_ev_ready, rx_ev));
  a_tmr_stable :
  assert property (held(tmr_ev_valid, tmr_ev_ready, tmr_ev));
  a_host_stable :
  assert property (held(host_ev_valid, host_ev_ready, host_ev));
  a_one_source :
  assert property ($onehot0({take_ack, take_rx, take_tmr, take_host}));
  a_enq_qpn_range :
  assert property (enq_valid |-> (32'(enq_event.qpn) < NUM_QP));
  a_deq_qpn_range :
  assert property (deq_valid |-> (32'(deq_qpn) < NUM_QP));
  a_cred_qpn_range :
  assert property (cred_req_valid |-> (32'(cred_req.qpn) < NUM_QP));
  a_out_two_cycles :
  assert property (deq_valid |-> ##2 out_valid);
  a_notice :
  assert property (enq_valid |=> ##1 (notice_valid == !$past(
      merge
  )) && (notice_qpn == $past(
      enq_event.qpn, 2
  )));
  a_reuse_count :
  assert property (reuse_count <= 2'd2 && (reuse_count != 2'd2 || !merge));
  a_fresh_rx_data :
  assert property (enq_valid && (enq_event.kind == EV_RX_DATA) |->
    (enq_event.body.rx_data.folded == '0) && !enq_event.body.rx_data.kept);

  // Entry accounting
  a_credit_held :
  assert property (enq_credited |-> 32'(credits_out) + 32'(grant_late) != 0);
  a_spare :
  assert property (32'(spare) + 32'(credits_out) == 32'(free_count) + 32'(reuse_count));
  a_credited_not_starved :
  assert property (32'(free_count) + 32'(reuse_count) >= 32'(credits_out) + 32'(grant_late));
  a_entries_conserved :
  assert property (32'(free_count) + 32'(reuse_count) + u_lists.listed_count +
    32'(u_lists.e1_valid) + 32'(u_lists.d2_valid) == ENTRIES);

  // Shadow state of entries: set while allocated, cleared when freed
  logic in_use[ENTRIES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < ENTRIES; i++) begin
        in_use[i] <= 1'b0;
      end
    end else begin
      if (enq_valid) begin
        in_use[alloc_entry] <= 1'b1;
      end
      if (merge) begin
        in_use[stage_entry] <= 1'b0;
      end
      if (free_valid) begin
        in_use[free_entry] <= 1'b0;
      end
    end
  end

  a_alloc_free_entry :
  assert property (enq_valid |-> !in_use[alloc_entry]);
  a_free_held_entry :
  assert property (free_valid |-> in_use[free_entry]);
  a_alloc_not_freed_now :
  assert property (enq_valid && free_valid |-> alloc_entry != free_entry);
`endif

endmodule
