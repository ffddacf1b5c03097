// Per-QP linked lists of the event buffer with their enqueue and dequeue pipelines
module nv_event_buffer_lists
  import nv_pkg::*;
#(
    parameter int unsigned NUM_QP = 4096,
    parameter int unsigned ENTRIES = 16384,
    parameter type event_t = nv_event_t,
    parameter type deq_event_t = nv_deq_event_t,
    parameter int unsigned INFO_W = 1,
    localparam int unsigned QP_AW = $clog2(NUM_QP),
    localparam int unsigned ENTRY_W = $clog2(ENTRIES),
    localparam int unsigned COUNT_W = ENTRY_W + 2
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     sweep_valid,
    input  logic       [  QP_AW-1:0] sweep_idx,
    // enqueue, entry already allocated
    input  logic                     enq_valid,
    input  logic       [  QP_AW-1:0] enq_idx,
    input  logic       [ENTRY_W-1:0] enq_entry,
    input  logic                     enq_credited,
    input  event_t                   enq_event,
    // merge into the tail, decided in E1
    output event_t                   stage_event,
    output logic       [ENTRY_W-1:0] stage_entry,
    output logic                     tail_open,
    output logic       [ INFO_W-1:0] tail_info,
    input  logic                     merge,
    input  event_t                   merge_event,
    input  logic       [ INFO_W-1:0] info_wdata,
    output logic                     notice_valid,
    output qpn_t                     notice_qpn,
    // dequeue
    input  logic                     deq_valid,
    input  logic       [  QP_AW-1:0] deq_idx,
    output logic                     out_valid,
    output deq_event_t               out_ev,
    output logic                     free_valid,
    output logic       [ENTRY_W-1:0] free_entry,
    // queued counts for the credit check
    input  logic                     count_rd_valid,
    input  logic       [  QP_AW-1:0] count_rd_idx,
    output logic       [COUNT_W-1:0] count_rd_unc,
    output logic       [COUNT_W-1:0] count_rd_deq
);

  typedef logic [QP_AW-1:0] qp_index_t;
  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [COUNT_W-1:0] count_t;

  // Enqueue side of a list, read back by the enqueue pipeline
  typedef struct packed {
    entry_t            tail;
    count_t            enq_count;
    count_t            unc_count;  // uncredited enqueues less merges, for the cap
    logic [INFO_W-1:0] info;       // what a merge needs of the tail event
  } enq_word_t;

  // Dequeue side of a list, read back by the dequeue pipeline
  typedef struct packed {
    logic   head_valid;  // head holds the next entry, else first does
    count_t deq_count;
  } deq_word_t;

  localparam int unsigned EVENT_W = $bits(event_t);
  localparam int unsigned ENQ_WORD_W = $bits(enq_word_t);
  localparam int unsigned DEQ_WORD_W = $bits(deq_word_t);

  // Writes of the enqueue pipeline (E1)
  logic      enq_we;
  qp_index_t enq_waddr;
  enq_word_t enq_wdata;
  count_t    enq_count_wdata;
  count_t    unc_count_wdata;
  count_t    unc_count_plain;
  count_t    unc_count_merged;  // a merge is always a credited RX_DATA
  logic      first_we;
  logic      next_we;
  entry_t    next_waddr;

  // Writes of the dequeue pipeline (D1, D2)
  logic      deq_we;
  qp_index_t deq_waddr;
  deq_word_t deq_wdata;
  logic      head_we;

  // Read data
  enq_word_t enq_rdata;
  count_t    deq_count_for_enq;
  deq_word_t deq_rdata;
  entry_t    head_rdata;
  entry_t    first_rdata;
  count_t    enq_count_for_deq;
  event_t    event_rdata;
  entry_t    next_rdata;

  // ENQUEUE STAGE E1
  logic      e1_valid;
  qp_index_t e1_idx;
  entry_t    e1_entry;
  logic      e1_credited;
  event_t    e1_event;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e1_valid    <= 1'b0;
      e1_idx      <= '0;
      e1_entry    <= '0;
      e1_credited <= 1'b0;
    end else begin
      e1_valid    <= enq_valid;
      e1_idx      <= enq_idx;
      e1_entry    <= enq_entry;
      e1_credited <= enq_credited;
    end
  end

  always_ff @(posedge clk) begin
    if (enq_valid) begin
      e1_event <= enq_event;
    end
  end

  // DEQUEUE STAGES D1, D2
  logic      d1_valid;
  qp_index_t d1_idx;
  logic      d1_last;
  entry_t    d1_entry;
  count_t    d1_deq_count;  // after this dequeue
  logic      d2_valid;
  qp_index_t d2_idx;
  entry_t    d2_entry;
  logic      d2_last;
  count_t    d2_deq_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_valid     <= 1'b0;
      d1_idx       <= '0;
      d2_valid     <= 1'b0;
      d2_idx       <= '0;
      d2_entry     <= '0;
      d2_last      <= 1'b0;
      d2_deq_count <= '0;
    end else begin
      d1_valid     <= deq_valid;
      d1_idx       <= deq_idx;
      d2_valid     <= d1_valid;
      d2_idx       <= d1_idx;
      d2_entry     <= d1_entry;
      d2_last      <= d1_last;
      d2_deq_count <= d1_deq_count;
    end
  end

  // LAST WRITES
  // Each table is read one cycle before its write lands, so the write of
  // the previous cycle is kept here and forwarded.
  logic      ew_valid;
  qp_index_t ew_idx;
  enq_word_t ew_enq_state;
  logic      ew_first;  // the list was empty, entry became first
  logic      hw_valid;
  qp_index_t hw_idx;
  entry_t    hw_head;

  // ENQUEUE: LIST STATE
  enq_word_t enq_state;
  count_t    enq_deq_count;
  logic      enq_meets_deq;
  logic      count_equal;
  logic      count_one_ahead;
  logic      list_empty;

  always_comb begin
    enq_state = enq_rdata;
    if (ew_valid && (ew_idx == e1_idx)) begin
      enq_state = ew_enq_state;
    end
  end

  assign enq_deq_count = (d2_valid && (d2_idx == e1_idx)) ? d2_deq_count : deq_count_for_enq;

  // A dequeue of the same QP in this cycle is ordered first: the list is
  // empty for the enqueue exactly when that dequeue takes the last event.
  // Both pipelines read the same counts then, so the test is made on the
  // enqueue side's counts, to keep the dequeue's forwarding off the merge.
  assign enq_meets_deq = d1_valid && (d1_idx == e1_idx);
  assign count_equal = (enq_state.enq_count == enq_deq_count);
  assign count_one_ahead = (enq_state.enq_count == enq_deq_count + 1'b1);
  assign list_empty = enq_meets_deq ? count_one_ahead : count_equal;

  // ENQUEUE: MERGE
  // The tail may take a merge while it stays queued after the dequeue in D1,
  // because only the head is read then. A merge keeps the tail and the
  // enqueue count, and its entry goes back unused. The counts are summed
  // both ways ahead of the merge select, which comes late.
  entry_t event_waddr;
  event_t event_wdata;

  assign stage_event = e1_event;
  assign stage_entry = e1_entry;
  assign tail_open = e1_valid && !list_empty;
  assign tail_info = enq_state.info;
  assign event_waddr = merge ? enq_state.tail : e1_entry;
  assign event_wdata = merge ? merge_event : e1_event;

  // ENQUEUE: WRITES
  assign enq_we = sweep_valid || e1_valid;
  assign enq_waddr = sweep_valid ? sweep_idx : e1_idx;
  assign enq_count_wdata = sweep_valid ? '0 : merge ? enq_state.enq_count :
      enq_state.enq_count + 1'b1;
  assign unc_count_plain = enq_state.unc_count + count_t'(!e1_credited);
  assign unc_count_merged = enq_state.unc_count - 1'b1;

  // The select is written as gates so that synthesis keeps both sums and
  // does not share one adder behind the late merge.
  assign unc_count_wdata = sweep_valid ? '0 :
      (unc_count_merged & {COUNT_W{merge}}) | (unc_count_plain & {COUNT_W{!merge}});
  assign enq_wdata = enq_word_t'{
          tail: event_waddr,
          enq_count: enq_count_wdata,
          unc_count: unc_count_wdata,
          info: sweep_valid ? '0 : info_wdata
      };
  assign first_we = e1_valid && list_empty;
  assign next_we = e1_valid && !list_empty && !merge;
  assign next_waddr = enq_state.tail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ew_valid     <= 1'b0;
      ew_idx       <= '0;
      ew_enq_state <= '0;
      ew_first     <= 1'b0;
      notice_valid <= 1'b0;
      notice_qpn   <= '0;
    end else begin
      ew_valid     <= e1_valid;
      ew_idx       <= e1_idx;
      ew_enq_state <= enq_wdata;
      ew_first     <= list_empty;
      notice_valid <= e1_valid && !merge;
      notice_qpn   <= e1_event.qpn;
    end
  end

  // DEQUEUE: LIST STATE
  deq_word_t deq_state;
  entry_t    head;
  count_t    enq_count_seen;
  entry_t    first;
  count_t    queued;

  always_comb begin
    deq_state = deq_rdata;
    if (d2_valid && (d2_idx == d1_idx)) begin
      deq_state.head_valid = !d2_last;
      deq_state.deq_count  = d2_deq_count;
    end
  end

  // The dequeue one cycle ahead on the same QP reads its new head from the
  // link RAM in this cycle, so that word is forwarded straight to the read.
  always_comb begin
    head = head_rdata;
    if (hw_valid && (hw_idx == d1_idx)) begin
      head = hw_head;
    end
    if (d2_valid && (d2_idx == d1_idx)) begin
      head = next_rdata;
    end
  end

  // Enqueues up to the cycle before the dequeue count, a same-cycle one does not
  assign enq_count_seen = (ew_valid && (ew_idx == d1_idx)) ? ew_enq_state.enq_count :
                          enq_count_for_deq;
  assign first = (ew_valid && ew_first && (ew_idx == d1_idx)) ? ew_enq_state.tail : first_rdata;
  assign queued = enq_count_seen - deq_state.deq_count;
  assign d1_entry = deq_state.head_valid ? head : first;
  assign d1_last = (queued == count_t'(1));
  assign d1_deq_count = deq_state.deq_count + 1'b1;

  // DEQUEUE: WRITES
  assign deq_we = sweep_valid || d1_valid;
  assign deq_waddr = sweep_valid ? sweep_idx : d1_idx;
  assign deq_wdata = sweep_valid ? '0 : deq_word_t'{
          head_valid: !d1_last,
          deq_count: d1_deq_count
      };
  assign head_we = d2_valid && !d2_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hw_valid <= 1'b0;
      hw_idx   <= '0;
      hw_head  <= '0;
    end else begin
      hw_valid <= head_we;
      hw_idx   <= d2_idx;
      hw_head  <= next_rdata;
    end
  end

  // OUTPUT
  assign out_valid   = d2_valid;
  assign out_ev.ev   = event_rdata;
  assign out_ev.last = d2_last;
  assign free_valid  = d2_valid;
  assign free_entry  = d2_entry;

  // ENQUEUE-SIDE TABLES
  nv_ram_1r1w #(
      .DEPTH(NUM_QP),
      .WIDTH(ENQ_WORD_W)
  ) u_enq_ram (
      .clk  (clk),
      .we   (enq_we),
      .waddr(enq_waddr),
      .wdata(enq_wdata),
      .re   (enq_valid),
      .raddr(enq_idx),
      .rdata(enq_rdata)
  );

  nv_ram_1r1w #(
      .DEPTH(NUM_QP),
      .WIDTH(COUNT_W)
  ) u_enq_count_ram (
      .clk  (clk),
      .we   (enq_we),
      .waddr(enq_waddr),
      .wdata(enq_count_wdata),
      .re   (deq_valid),
      .raddr(deq_idx),
      .rdata(enq_count_for_deq)
  );

  nv_ram_1r1w #(
      .DEPTH(NUM_QP),
      .WIDTH(ENTRY_W)
  ) u_first_ram (
      .clk  (clk),
      .we   (first_we),
      .waddr(e1_idx),
      .wdata(e1_entry),
      .re   (deq_valid),
      .raddr(deq_idx),
      .rdata(first_rdata)
  );

  nv_ram_1r1w #(
      .DEPTH(NUM_QP),
      .WIDTH(COUNT_W)
  ) u_unc_count_ram (
      .clk  (clk),
      .we   (enq_we),
      .waddr(enq_waddr),
      .wdata(unc_count_wdata),
      .re   (count_rd_valid),
      .raddr(count_rd_idx),
      .rdata(count_rd_unc)
  );

  // DEQUEUE-SIDE TABLES
  nv_ram_1r1w #(
      .DEPTH(NUM_QP),
      .WIDTH(DEQ_WORD_W)
  ) u_deq_ram (
      .clk  (clk),
      .we   (deq_we),
      .waddr(deq_waddr),
      .wdata(deq_wdata),
      .re   (deq_valid),
      .raddr(deq_idx),
      .rdata(deq_rdata)
  );

  nv_ram_1r1w #(
      .DEPTH(NUM_QP),
      .WIDTH(COUNT_W)
  ) u_deq_count_enq_ram (
      .clk  (clk),
      .we   (deq_we),
      .waddr(deq_waddr),
      .wdata(deq_wdata.deq_count),
      .re   (enq_valid),
      .raddr(enq_idx),
      .rdata(deq_count_for_enq)
  );

  nv_ram_1r1w #(
      .DEPTH(NUM_QP),
      .WIDTH(COUNT_W)
  ) u_deq_count_cred_ram (
      .clk  (clk),
      .we   (deq_we),
      .waddr(deq_waddr),
      .wdata(deq_wdata.deq_count),
      .re   (count_rd_valid),
      .raddr(count_rd_idx),
      .rdata(count_rd_deq)
  );

  nv_ram_1r1w #(
      .DEPTH(NUM_QP),
      .WIDTH(ENTRY_W)
  ) u_head_ram (
      .clk  (clk),
      .we   (head_we),
      .waddr(d2_idx),
      .wdata(next_rdata),
      .re   (deq_valid),
      .raddr(deq_idx),
      .rdata(head_rdata)
  );

  // ENTRIES AND LINKS
  nv_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(EVENT_W)
  ) u_event_ram (
      .clk  (clk),
      .we   (e1_valid),
      .waddr(event_waddr),
      .wdata(event_wdata),
      .re   (d1_valid),
      .raddr(d1_entry),
      .rdata(event_rdata)
  );

  nv_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(ENTRY_W)
  ) u_next_ram (
      .clk  (clk),
      .we   (next_we),
      .waddr(next_waddr),
      .wdata(e1_entry),
      .re   (d1_valid),
      .raddr(d1_entry),
      .rdata(next_rdata)
  );

`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Shadow ownership of entries: which QP's list holds each entry
  logic        listed       [ENTRIES];
  qp_index_t   owner        [ENTRIES];
  int unsigned listed_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < ENTRIES; i++) begin
        listed[i] <= 1'b0;
      end
      listed_count <= 0;
    end else begin
      if (e1_valid && !merge) begin
        listed[e1_entry] <= 1'b1;
        owner[e1_entry]  <= e1_idx;
      end
      if (d1_valid) begin
        listed[d1_entry] <= 1'b0;
      end
      listed_count <= listed_count + 32'(e1_valid && !merge) - 32'(d1_valid);
    end
  end

  a_no_work_in_sweep :
  assert property (sweep_valid |-> !enq_valid && !deq_valid && !e1_valid && !d1_valid);
  a_deq_not_empty :
  assert property (d1_valid |-> (queued != '0) && (32'(queued) <= ENTRIES));
  a_enq_entry_unlisted :
  assert property (e1_valid |-> !listed[e1_entry]);
  a_merge_open_tail :
  assert property (merge |-> tail_open && listed[enq_state.tail] && (owner[enq_state.tail] == e1_idx));
  a_list_empty_meets_deq :
  assert property (e1_valid && enq_meets_deq |-> (list_empty == d1_last));
  a_merge_credited :
  assert property (merge |-> e1_credited);
  a_merge_not_read :
  assert property (merge && d1_valid |-> enq_state.tail != d1_entry);
  a_deq_entry_owned :
  assert property (d1_valid |-> listed[d1_entry] && (owner[d1_entry] == d1_idx));
  a_out_qpn :
  assert property (out_valid |-> (qp_index_t'(out_ev.ev.qpn) == d2_idx));
  a_link_not_read :
  assert property (next_we && d1_valid |-> next_waddr != d1_entry);
`endif

endmodule
