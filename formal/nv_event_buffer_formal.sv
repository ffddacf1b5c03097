// Proof harness of the event buffer: entry accounting, merges and per-QP order of tagged events
module nv_event_buffer_formal
  import nv_pkg::*;
(
    input logic                 clk,
    input logic                 cred_req_valid,
    input nv_credit_req_t       cred_req,
    input logic                 ack_ev_valid,
    input logic           [1:0] ack_tag,
    input qpn_t                 ack_qpn,
    input logic                 rx_ev_valid,
    input logic           [1:0] rx_tag,
    input qpn_t                 rx_qpn,
    input logic                 rx_credited,
    input logic                 rx_data,         // RX_DATA, else RX_COMPLETE
    input logic                 tmr_ev_valid,
    input logic           [1:0] tmr_tag,
    input qpn_t                 tmr_qpn,
    input logic                 host_ev_valid,
    input logic           [1:0] host_tag,
    input qpn_t                 host_qpn,
    input logic                 deq_valid,
    input qpn_t                 deq_qpn,
    input qpn_t                 watch_qp,        // QP under watch, chosen by the solver
    input logic           [1:0] watch_entry      // entry under watch
);

  localparam nv_cfg_t CFG = '{
      num_qp: 2,
      num_cq: 1,
      ev_entries: 4,
      ev_reserved: 1,
      ev_cap_default: 4,
      wqe_slots: 16,
      window: 256,
      max_reads: 1,
      retx_slots: 1,
      rx_fifo_beats: 4
  };
  localparam int unsigned NUM_QP = CFG.num_qp;
  localparam int unsigned ENTRIES = CFG.ev_entries;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned QP_AW = $clog2(NUM_QP);

  // A narrow event: the RX_DATA fields a merge reads, and a tag that stands
  // for the rest of the body. Merges are decided by kind, so the fields stay
  // zero.
  typedef struct packed {
    logic [1:0]     tag;
    logic [7:0]     folded;
    logic           kept;
    logic [8:0]     psn_low;
    nv_rx_outcome_e outcome;
    logic           ack_now;
    logic [8:0]     rcv_nxt;
  } rx_data_t;

  typedef struct packed {rx_data_t rx_data;} body_t;

  typedef struct packed {
    nv_ev_kind_e kind;
    qpn_t        qpn;
    body_t       body;
  } event_t;

  typedef struct packed {
    event_t ev;
    logic   credited;
  } rx_event_t;

  typedef struct packed {
    event_t ev;
    logic   last;
  } deq_event_t;

  function automatic event_t tag_event(input nv_ev_kind_e kind, input qpn_t qpn,
                                       input logic [1:0] tag);
    event_t ev;
    ev = '0;
    ev.kind = kind;
    ev.qpn = qpn;
    ev.body.rx_data.tag = tag;
    return ev;
  endfunction

  // RESET IN THE FIRST CYCLE
  logic               started = 1'b0;
  logic               rst_n;
  qpn_t               watch_qp_first;
  logic [ENTRY_W-1:0] watch_entry_first;

  always_ff @(posedge clk) begin
    started           <= 1'b1;
    watch_qp_first    <= watch_qp;
    watch_entry_first <= watch_entry;
  end

  assign rst_n = started;

  // the watched QP and entry stay the same
  always_comb begin
    if (started) assume (watch_qp == watch_qp_first && watch_entry == watch_entry_first);
  end

  // DUT
  nv_csr_cfg_t csr;
  logic        init_done;
  logic        cred_rsp_valid;
  logic        cred_rsp_ok;
  logic        ack_ev_ready;
  logic        rx_ev_ready;
  logic        tmr_ev_ready;
  logic        host_ev_ready;
  event_t      ack_ev;
  rx_event_t   rx_ev;
  event_t      tmr_ev;
  event_t      host_ev;
  logic        notice_valid;
  qpn_t        notice_qpn;
  logic        out_valid;
  deq_event_t  out_ev;
  nv_cnt_vec_t cnt_inc;

  always_comb begin
    csr        = '0;
    csr.qp_cap = 16'd2;
  end

  assign ack_ev  = tag_event(EV_RX_ACK, ack_qpn, ack_tag);
  assign rx_ev   = '{
          ev: tag_event(rx_data ? EV_RX_DATA : EV_RX_COMPLETE, rx_qpn, rx_tag),
          credited: rx_credited
      };
  assign tmr_ev  = tag_event(EV_TIMEOUT, tmr_qpn, tmr_tag);
  assign host_ev = tag_event(EV_SEND_WQE, host_qpn, host_tag);

  nv_event_buffer #(
      .CFG        (CFG),
      .event_t    (event_t),
      .rx_event_t (rx_event_t),
      .deq_event_t(deq_event_t)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .csr           (csr),
      .init_done     (init_done),
      .cred_req_valid(cred_req_valid),
      .cred_req      (cred_req),
      .cred_rsp_valid(cred_rsp_valid),
      .cred_rsp_ok   (cred_rsp_ok),
      .ack_ev_valid  (ack_ev_valid),
      .ack_ev_ready  (ack_ev_ready),
      .ack_ev        (ack_ev),
      .rx_ev_valid   (rx_ev_valid),
      .rx_ev_ready   (rx_ev_ready),
      .rx_ev         (rx_ev),
      .tmr_ev_valid  (tmr_ev_valid),
      .tmr_ev_ready  (tmr_ev_ready),
      .tmr_ev        (tmr_ev),
      .host_ev_valid (host_ev_valid),
      .host_ev_ready (host_ev_ready),
      .host_ev       (host_ev),
      .notice_valid  (notice_valid),
      .notice_qpn    (notice_qpn),
      .deq_valid     (deq_valid),
      .deq_qpn       (deq_qpn),
      .out_valid     (out_valid),
      .out_ev        (out_ev),
      .cnt_inc       (cnt_inc)
  );

  // MODEL OF THE SOURCES AND THE SCHEDULER
  logic [4:0] queued[NUM_QP];  // events entered in earlier cycles, not dequeued
  logic [3:0] credits[NUM_QP];  // granted, not used
  logic tag_in[3];  // tagged event entered
  logic tag_out[3];  // tagged event left
  logic [4:0] tag_pos[3];  // events of the watched QP ahead of the tagged one
  logic [4:0] watch_deqs;  // dequeues of the watched QP so far
  logic pipe_valid[2];
  qpn_t pipe_qpn[2];
  logic pipe_last[2];
  logic [4:0] pipe_seq[2];  // dequeue number of the watched QP
  logic ack_take;
  logic rx_take;
  logic rx_enters;
  logic tmr_take;
  logic host_take;
  logic enters;
  event_t entered;
  logic entered_credited;
  logic merge_now;  // an event of the cycle before merges into its tail
  qpn_t merge_qpn;
  logic [4:0] dequeuable[NUM_QP];  // queued, less a merge decided now
  logic [1:0] entered_tag;

  assign ack_take  = ack_ev_valid && ack_ev_ready;
  assign rx_take   = rx_ev_valid && rx_ev_ready;
  assign rx_enters = rx_take && (rx_credited || u_dut.spare_over_reserve);
  assign tmr_take  = tmr_ev_valid && tmr_ev_ready;
  assign host_take = host_ev_valid && host_ev_ready;
  assign enters    = ack_take || rx_enters || tmr_take || host_take;
  assign merge_now = u_dut.merge;
  assign merge_qpn = qpn_t'(u_dut.u_lists.e1_idx);
  assign entered_tag = entered.body.rx_data.tag;

  always_comb begin
    for (int q = 0; q < NUM_QP; q++) begin
      dequeuable[q] = queued[q] - 5'(merge_now && merge_qpn == qpn_t'(q));
    end
  end

  always_comb begin
    entered = host_ev;
    entered_credited = 1'b0;
    if (ack_take) begin
      entered = ack_ev;
      entered_credited = 1'b1;
    end else if (rx_take) begin
      entered = rx_ev.ev;
      entered_credited = rx_credited;
    end else if (tmr_take) begin
      entered = tmr_ev;
    end
  end

  // SOURCE ASSUMPTIONS
  logic ack_hold;
  logic rx_hold;
  logic tmr_hold;
  logic host_hold;
  event_t ack_prev;
  rx_event_t rx_prev;
  event_t tmr_prev;
  event_t host_prev;

  always_ff @(posedge clk) begin
    ack_hold  <= rst_n && ack_ev_valid && !ack_ev_ready;
    rx_hold   <= rst_n && rx_ev_valid && !rx_ev_ready;
    tmr_hold  <= rst_n && tmr_ev_valid && !tmr_ev_ready;
    host_hold <= rst_n && host_ev_valid && !host_ev_ready;
    ack_prev  <= ack_ev;
    rx_prev   <= rx_ev;
    tmr_prev  <= tmr_ev;
    host_prev <= host_ev;
  end

`ifdef SYNTHESIS
  always_comb begin
    // valid held with its data until taken
    if (ack_hold) assume (ack_ev_valid && ack_ev == ack_prev);
    if (rx_hold) assume (rx_ev_valid && rx_ev == rx_prev);
    if (tmr_hold) assume (tmr_ev_valid && tmr_ev == tmr_prev);
    if (host_hold) assume (host_ev_valid && host_ev == host_prev);

    // QPs in range
    assume (32'(ack_qpn) < NUM_QP && 32'(rx_qpn) < NUM_QP && 32'(tmr_qpn) < NUM_QP);
    assume (32'(host_qpn) < NUM_QP && 32'(deq_qpn) < NUM_QP && 32'(cred_req.qpn) < NUM_QP);
    assume (32'(watch_qp) < NUM_QP);

    // credited events only against credits held, one credit per event
    for (int q = 0; q < NUM_QP; q++) begin
      assume (32'(ack_ev_valid && ack_qpn == qpn_t'(q)) +
              32'(rx_ev_valid && rx_credited && rx_qpn == qpn_t'(q)) <= 32'(credits[q]));
    end

    // dequeues only for QPs with events of earlier cycles
    if (deq_valid) assume (dequeuable[deq_qpn[QP_AW-1:0]] != '0);

    // RX_DATA is credited and never tagged
    if (rx_ev_valid && rx_data) assume (rx_credited && rx_tag == 2'd0);

    // tags 1 and 2 on the watched QP only, each offered by at most one
    // source and entered at most once, tag 2 after tag 1
    for (int t = 1; t < 3; t++) begin
      if (ack_ev_valid && ack_tag == 2'(t)) assume (ack_qpn == watch_qp && !tag_in[t]);
      if (rx_ev_valid && rx_tag == 2'(t)) assume (rx_qpn == watch_qp && !tag_in[t]);
      if (tmr_ev_valid && tmr_tag == 2'(t)) assume (tmr_qpn == watch_qp && !tag_in[t]);
      if (host_ev_valid && host_tag == 2'(t)) assume (host_qpn == watch_qp && !tag_in[t]);
      assume (32'(ack_ev_valid && ack_tag == 2'(t)) + 32'(rx_ev_valid && rx_tag == 2'(t)) +
              32'(tmr_ev_valid && tmr_tag == 2'(t)) + 32'(host_ev_valid && host_tag == 2'(t)) <= 1);
    end
    if (ack_ev_valid && ack_tag == 2'd2) assume (tag_in[1]);
    if (rx_ev_valid && rx_tag == 2'd2) assume (tag_in[1]);
    if (tmr_ev_valid && tmr_tag == 2'd2) assume (tag_in[1]);
    if (host_ev_valid && host_tag == 2'd2) assume (tag_in[1]);
    assume (ack_tag != 2'd3 && rx_tag != 2'd3 && tmr_tag != 2'd3 && host_tag != 2'd3);
    if (rx_ev_valid && rx_tag != 2'd0) assume (rx_credited);
  end
`else
  // Simulation checks the stimulus at the clock only, because the inputs of one cycle do not
  // change together.
  default clocking cb @(posedge clk);
  endclocking
  // Checks start one cycle after reset, when the harness registers hold known values.
  logic checking = 1'b0;

  always_ff @(posedge clk) begin
    checking <= rst_n;
  end

  default disable iff (!checking);

  m_ack_hold: assume property (ack_hold |-> ack_ev_valid && ack_ev == ack_prev);
  m_rx_hold: assume property (rx_hold |-> rx_ev_valid && rx_ev == rx_prev);
  m_tmr_hold: assume property (tmr_hold |-> tmr_ev_valid && tmr_ev == tmr_prev);
  m_host_hold: assume property (host_hold |-> host_ev_valid && host_ev == host_prev);
  m_range: assume property (32'(ack_qpn) < NUM_QP && 32'(rx_qpn) < NUM_QP && 32'(tmr_qpn) < NUM_QP &&
                            32'(host_qpn) < NUM_QP && 32'(deq_qpn) < NUM_QP &&
                            32'(cred_req.qpn) < NUM_QP && 32'(watch_qp) < NUM_QP);
  m_dequeue: assume property (deq_valid |-> dequeuable[deq_qpn[QP_AW-1:0]] != '0);
  m_rx_data: assume property (rx_ev_valid && rx_data |-> rx_credited && rx_tag == 2'd0);
  m_tag_3: assume property (ack_tag != 2'd3 && rx_tag != 2'd3 && tmr_tag != 2'd3 && host_tag != 2'd3);
  m_tag_credited: assume property (rx_ev_valid && rx_tag != 2'd0 |-> rx_credited);

  for (genvar q = 0; q < NUM_QP; q++) begin : g_credit_sva
    m_credit: assume property (32'(ack_ev_valid && ack_qpn == qpn_t'(q)) +
                               32'(rx_ev_valid && rx_credited && rx_qpn == qpn_t'(q)) <= 32'(credits[q]));
  end

  for (genvar t = 1; t < 3; t++) begin : g_tag_sva
    m_ack_tag: assume property (ack_ev_valid && ack_tag == 2'(t) |-> ack_qpn == watch_qp && !tag_in[t]);
    m_rx_tag: assume property (rx_ev_valid && rx_tag == 2'(t) |-> rx_qpn == watch_qp && !tag_in[t]);
    m_tmr_tag: assume property (tmr_ev_valid && tmr_tag == 2'(t) |-> tmr_qpn == watch_qp && !tag_in[t]);
    m_host_tag: assume property (host_ev_valid && host_tag == 2'(t) |-> host_qpn == watch_qp && !tag_in[t]);
    m_tag_once: assume property (32'(ack_ev_valid && ack_tag == 2'(t)) + 32'(rx_ev_valid && rx_tag == 2'(t)) +
                                 32'(tmr_ev_valid && tmr_tag == 2'(t)) +
                                 32'(host_ev_valid && host_tag == 2'(t)) <= 1);
  end

  m_tag_order: assume property ((ack_ev_valid && ack_tag == 2'd2) || (rx_ev_valid && rx_tag == 2'd2) ||
                                (tmr_ev_valid && tmr_tag == 2'd2) || (host_ev_valid && host_tag == 2'd2)
                                |-> tag_in[1]);
`endif

  // MODEL STATE
  logic [4:0] watch_enqs;
  qpn_t       cred_qpn_d1;
  qpn_t       cred_qpn_at_rsp;  // request QPN seen at its response

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cred_qpn_d1     <= '0;
      cred_qpn_at_rsp <= '0;
    end else begin
      cred_qpn_d1     <= cred_req.qpn;
      cred_qpn_at_rsp <= cred_qpn_d1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < NUM_QP; q++) begin
        queued[q]  <= '0;
        credits[q] <= '0;
      end
      for (int t = 0; t < 3; t++) begin
        tag_in[t]  <= 1'b0;
        tag_out[t] <= 1'b0;
        tag_pos[t] <= '0;
      end
      watch_enqs <= '0;
      watch_deqs <= '0;
      for (int i = 0; i < 2; i++) begin
        pipe_valid[i] <= 1'b0;
        pipe_qpn[i]   <= '0;
        pipe_last[i]  <= 1'b0;
        pipe_seq[i]   <= '0;
      end
    end else begin
      for (int q = 0; q < NUM_QP; q++) begin
        queued[q] <= dequeuable[q] + 5'(enters && entered.qpn == qpn_t'(q))
                                   - 5'(deq_valid && deq_qpn == qpn_t'(q));
        credits[q] <= credits[q] + 4'(cred_rsp_ok && cred_qpn_at_rsp == qpn_t'(q))
                                 - 4'((ack_take && ack_qpn == qpn_t'(q)) ||
                                      (rx_take && rx_credited && rx_qpn == qpn_t'(q)));
      end
      watch_enqs <= watch_enqs + 5'(enters && entered.qpn == watch_qp)
                               - 5'(merge_now && merge_qpn == watch_qp);
      if (enters && entered.qpn == watch_qp && entered_tag != 2'd0) begin
        tag_in[entered_tag]  <= 1'b1;
        tag_pos[entered_tag] <= watch_enqs - 5'(merge_now && merge_qpn == watch_qp);
      end
      if (deq_valid && deq_qpn == watch_qp) begin
        watch_deqs <= watch_deqs + 1'b1;
      end
      pipe_valid[0] <= deq_valid;
      pipe_qpn[0]   <= deq_qpn;
      pipe_last[0]  <= (dequeuable[deq_qpn[QP_AW-1:0]] == 5'd1);
      pipe_seq[0]   <= watch_deqs;
      pipe_valid[1] <= pipe_valid[0];
      pipe_qpn[1]   <= pipe_qpn[0];
      pipe_last[1]  <= pipe_last[0];
      pipe_seq[1]   <= pipe_seq[0];
      if (out_valid && out_ev.ev.body.rx_data.tag != 2'd0) begin
        tag_out[out_ev.ev.body.rx_data.tag] <= 1'b1;
      end
    end
  end

  // WATCHED ENTRY
  logic entry_held;  // allocated and not yet freed

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_held <= 1'b0;
    end else begin
      if (u_dut.enq_valid && u_dut.alloc_entry == watch_entry) begin
        entry_held <= 1'b1;
      end
      if (u_dut.free_valid && u_dut.free_entry == watch_entry) begin
        entry_held <= 1'b0;
      end
      if (merge_now && u_dut.stage_entry == watch_entry) begin
        entry_held <= 1'b0;
      end
    end
  end

  // LIST COUNTS OF THE DUT
  // A merge is decided from the per-QP counts in the list tables, so the
  // induction ties them to the model's queued counts. The word mirrors the
  // list's enqueue word, whose last field is the 35-bit tail information.
  localparam int unsigned COUNT_W = ENTRY_W + 2;

  typedef struct packed {
    logic [ENTRY_W-1:0] tail;
    logic [COUNT_W-1:0] enq_count;
    logic [COUNT_W-1:0] unc_count;
    logic [34:0]        info;
  } enq_word_t;

  enq_word_t          enq_word [NUM_QP];
  logic [COUNT_W-1:0] enq_count[NUM_QP];
  logic [COUNT_W-1:0] deq_count[NUM_QP];
  logic [COUNT_W-1:0] deq_count_cred[NUM_QP];
  logic [COUNT_W-1:0] deq_count_word[NUM_QP];
  logic [COUNT_W-1:0] listed_dut[NUM_QP];

  always_comb begin
    for (int q = 0; q < NUM_QP; q++) begin
      enq_word[q] = u_dut.u_lists.u_enq_ram.g_flops.mem[q];
      enq_count[q] = u_dut.u_lists.u_enq_count_ram.g_flops.mem[q];
      deq_count[q] = u_dut.u_lists.u_deq_count_enq_ram.g_flops.mem[q];
      deq_count_cred[q] = u_dut.u_lists.u_deq_count_cred_ram.g_flops.mem[q];
      deq_count_word[q] = u_dut.u_lists.u_deq_ram.g_flops.mem[q][COUNT_W-1:0];
      listed_dut[q] = enq_count[q] - deq_count[q]
          + COUNT_W'(u_dut.u_lists.e1_valid && u_dut.u_lists.e1_idx == QP_AW'(q))
          - COUNT_W'(u_dut.u_lists.d1_valid && u_dut.u_lists.d1_idx == QP_AW'(q));
    end
  end

  // PROPERTIES
  int unsigned stock;
  int unsigned listed;
  int unsigned credits_held;
  int unsigned free_total;

  assign free_total = 32'(u_dut.free_count) + 32'(u_dut.reuse_count);

  assign stock = ENTRIES - 32'(u_dut.u_free.fresh_next) + 32'(u_dut.u_free.ram_count)
               + 32'(u_dut.u_free.ahead_count) + 32'(u_dut.u_free.read_pending);
  always_comb begin
    listed = 0;
    credits_held = 0;
    for (int q = 0; q < NUM_QP; q++) begin
      listed += 32'(queued[q]);
      credits_held += 32'(credits[q]);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
`ifdef ACCOUNTING
      // no entry lost: entries on hand in the free list match its count,
      // and free, listed and in-flight entries add up to all of them
      assert (32'(u_dut.free_count) == stock);
      assert (free_total + listed + 32'(pipe_valid[0]) + 32'(pipe_valid[1]) == ENTRIES);

      // credited events always find an entry
      assert (free_total >= 32'(u_dut.credits_out) + 32'(cred_rsp_ok));

      // induction helpers
      assert (pipe_valid[0] == u_dut.u_lists.d1_valid);
      assert (pipe_valid[1] == u_dut.u_lists.d2_valid);
      assert (32'(u_dut.spare) + 32'(u_dut.credits_out) == free_total);
      assert (u_dut.reuse_count <= 2'd2);
      assert (u_dut.reuse_count != 2'd2 || !u_dut.u_lists.e1_valid);
      assert (!u_dut.u_lists.e1_valid || 32'(u_dut.u_lists.e1_idx) < NUM_QP);

      // emptiness on the enqueue side's counts matches the dequeue's last
      if (u_dut.u_lists.e1_valid && u_dut.u_lists.enq_meets_deq) begin
        assert (u_dut.u_lists.list_empty == u_dut.u_lists.d1_last);
      end
      if (u_dut.merge) assert (u_dut.u_lists.e1_credited);

      // list tables against the model, and the read data of the stages
      if (u_dut.init_done) begin
        for (int q = 0; q < NUM_QP; q++) begin
          assert (enq_word[q].enq_count == enq_count[q]);
          assert (deq_count_cred[q] == deq_count[q] && deq_count_word[q] == deq_count[q]);
          assert (COUNT_W'(queued[q]) == listed_dut[q] && 32'(queued[q]) <= ENTRIES);
        end
        if (u_dut.u_lists.ew_valid) begin
          assert (u_dut.u_lists.u_enq_ram.g_flops.mem[u_dut.u_lists.ew_idx] ==
                  u_dut.u_lists.ew_enq_state);
        end
        if (u_dut.u_lists.d2_valid) begin
          assert (deq_count[u_dut.u_lists.d2_idx] == u_dut.u_lists.d2_deq_count);
        end
        if (u_dut.u_lists.e1_valid && !(u_dut.u_lists.ew_valid &&
                                        u_dut.u_lists.ew_idx == u_dut.u_lists.e1_idx)) begin
          assert (u_dut.u_lists.enq_rdata == u_dut.u_lists.u_enq_ram.g_flops.mem[u_dut.u_lists.e1_idx]);
        end
        if (u_dut.u_lists.e1_valid && !(u_dut.u_lists.d2_valid &&
                                        u_dut.u_lists.d2_idx == u_dut.u_lists.e1_idx)) begin
          assert (u_dut.u_lists.deq_count_for_enq == deq_count[u_dut.u_lists.e1_idx]);
        end
        if (u_dut.u_lists.d1_valid && !(u_dut.u_lists.ew_valid &&
                                        u_dut.u_lists.ew_idx == u_dut.u_lists.d1_idx)) begin
          assert (u_dut.u_lists.enq_count_for_deq == enq_count[u_dut.u_lists.d1_idx]);
        end
        if (u_dut.u_lists.d1_valid && !(u_dut.u_lists.d2_valid &&
                                        u_dut.u_lists.d2_idx == u_dut.u_lists.d1_idx)) begin
          assert (u_dut.u_lists.deq_rdata[COUNT_W-1:0] == deq_count[u_dut.u_lists.d1_idx]);
        end
      end
      if (!u_dut.init_done) begin
        assert (!u_dut.u_lists.e1_valid && !u_dut.u_lists.ew_valid);
        assert (!u_dut.u_lists.d1_valid && !u_dut.u_lists.d2_valid);
        for (int q = 0; q < NUM_QP; q++) begin
          assert (queued[q] == '0);
          if (32'(q) < 32'(u_dut.sweep_idx)) begin
            assert (enq_word[q].enq_count == '0 && enq_count[q] == '0 && deq_count[q] == '0);
            assert (deq_count_cred[q] == '0 && deq_count_word[q] == '0);
          end
        end
      end
      if (merge_now) assert (queued[merge_qpn[QP_AW-1:0]] >= 5'd2);
      assert (32'(u_dut.spare) <= ENTRIES);
      assert (32'(u_dut.credits_out) == credits_held);
      assert (!cred_rsp_ok || cred_rsp_valid);
      assert (32'(cred_qpn_d1) < NUM_QP && 32'(cred_qpn_at_rsp) < NUM_QP);
      assert (32'(u_dut.u_free.read_pending) + 32'(u_dut.u_free.ahead_count) <= 4);
      assert (u_dut.u_free.write_ptr == ENTRY_W'(u_dut.u_free.read_ptr + u_dut.u_free.ram_count));
      assert (32'(u_dut.u_free.fresh_next) <= ENTRIES);
      assert (32'(u_dut.u_free.ram_count) <= ENTRIES);
      assert (u_dut.u_free.u_ahead.wr_ptr ==
              2'(u_dut.u_free.u_ahead.rd_ptr + u_dut.u_free.u_ahead.count));
      assert (!u_dut.u_free.read_pending || u_dut.u_free.fresh_next == ENTRIES);
`endif

`ifdef ENTRY
      // no entry duplicated: the watched entry is handed out only while free
      // and returned only while held
      if (u_dut.enq_valid && u_dut.alloc_entry == watch_entry) assert (!entry_held);
      if (u_dut.free_valid && u_dut.free_entry == watch_entry) assert (entry_held);
      if (merge_now && u_dut.stage_entry == watch_entry) assert (entry_held);
      if (u_dut.reuse_count != 2'd0 && u_dut.reuse_entry[0] == watch_entry) assert (!entry_held);
      if (u_dut.reuse_count == 2'd2 && u_dut.reuse_entry[1] == watch_entry) assert (!entry_held);
      if (u_dut.reuse_count == 2'd2) assert (u_dut.reuse_entry[0] != u_dut.reuse_entry[1]);
`endif

`ifdef ORDER
      // events leave in order: the watched QP's n-th dequeue returns its
      // n-th event, so a tagged event leaves once, at its place, with the
      // right last flag
      if (pipe_valid[1]) begin
        assert (out_valid && out_ev.ev.qpn == pipe_qpn[1]);
        assert (out_ev.last == pipe_last[1]);
        if (pipe_qpn[1] == watch_qp) begin
          for (int t = 1; t < 3; t++) begin
            if (tag_in[t] && pipe_seq[1] == tag_pos[t]) assert (out_ev.ev.body.rx_data.tag == 2'(t));
            if (out_ev.ev.body.rx_data.tag == 2'(t)) assert (tag_in[t] && pipe_seq[1] == tag_pos[t]);
          end
        end
      end
      if (out_valid && out_ev.ev.body.rx_data.tag == 2'd2) assert (tag_out[1]);
`endif
    end
  end

  // CONCURRENT FORM
  // The proved properties as sampled assertions, all three groups at once, for simulation
  // runs of this harness. The solver reads only the immediate form above.
`ifndef SYNTHESIS
  a_stock: assert property (32'(u_dut.free_count) == stock);
  a_all_entries: assert property (free_total + listed + 32'(pipe_valid[0]) +
                                  32'(pipe_valid[1]) == ENTRIES);
  a_credit_entry: assert property (free_total >= 32'(u_dut.credits_out) + 32'(cred_rsp_ok));
  a_credits: assert property (32'(u_dut.credits_out) == credits_held &&
                              32'(u_dut.spare) + 32'(u_dut.credits_out) == free_total);
  a_alloc_free: assert property (u_dut.enq_valid && u_dut.alloc_entry == watch_entry |-> !entry_held);
  a_free_held: assert property (u_dut.free_valid && u_dut.free_entry == watch_entry |-> entry_held);
  a_merge_held: assert property (merge_now && u_dut.stage_entry == watch_entry |-> entry_held);
  a_out_qp: assert property (pipe_valid[1] |->
                             out_valid && out_ev.ev.qpn == pipe_qpn[1] && out_ev.last == pipe_last[1]);
  a_tag_out_after: assert property (out_valid && out_ev.ev.body.rx_data.tag == 2'd2 |-> tag_out[1]);

  for (genvar t = 1; t < 3; t++) begin : g_order_sva
    // The dequeue count wraps in a long run, so the place is checked until the tag leaves.
    a_tag_place: assert property (pipe_valid[1] && pipe_qpn[1] == watch_qp && tag_in[t] && !tag_out[t] &&
                                  pipe_seq[1] == tag_pos[t] |-> out_ev.ev.body.rx_data.tag == 2'(t));
    a_tag_once: assert property (pipe_valid[1] && pipe_qpn[1] == watch_qp && out_ev.ev.body.rx_data.tag == 2'(t) |->
                                 tag_in[t] && pipe_seq[1] == tag_pos[t]);
  end
`endif

endmodule
