// Proof harness of the completion request buffer, driven as the pipeline and the generator drive it
module nv_pipeline_cq_formal
  import nv_pkg::*;
#(
    parameter  int unsigned DEPTH  = 4,
    parameter  int unsigned NUM_QP = 3,
    localparam int unsigned QP_W   = (NUM_QP > 1) ? $clog2(NUM_QP) : 1
) (
    input logic                       clk,
    input logic                       in_valid,
    input nv_cq_req_kind_e            in_kind,
    input logic            [QP_W-1:0] in_qp,          // QP index, see qp_value
    input logic            [    15:0] in_lenerr,
    input nv_status_e                 in_status,
    input logic                       confirm_valid,
    input nv_confirm_t                confirm,
    input logic                       out_ready
);

  localparam int unsigned CW = $clog2(DEPTH + 1);
  localparam int unsigned TAG_W = $clog2(DEPTH);
  localparam int unsigned TAG_SLOTS = 2 ** TAG_W;
  localparam int unsigned QP_SLOTS = 2 ** QP_W;
  localparam int unsigned COUNT_MAX = 2 ** CONFIRM_CNT_W - 1;  // largest answer count

  // A send-done joins the waiting send-done at its QP's tail at least while the outstanding
  // count stays within the range the package gives (1 to 16).
  localparam int unsigned MERGE_LIMIT = 16;

  // Cycles a ready QP head may wait with out_ready high: one release for each other QP
  // ahead in the rotation, each taking at most two cycles, and two cycles from the last
  // answer into the output register.
  localparam int unsigned BOUND = 2 * NUM_QP + 2;

  typedef logic [QP_W-1:0] qp_index_t;
  typedef logic [TAG_W-1:0] tag_index_t;
  typedef logic [4:0] stamp_t;

  typedef struct packed {
    nv_cq_req_kind_e kind;
    idx_t            upto_idx;
    logic [15:0]     lenerr_mask;
    nv_status_e      status;
    tag_index_t      tag;
  } entry_t;

  // QPNs under test: 0 upward, and the last QPN of the range for the last index
  function automatic qpn_t qp_value(input qp_index_t q);
    if (32'(q) == NUM_QP - 1) return '1;
    return qpn_t'(q);
  endfunction

  function automatic nv_cq_req_t as_request(input qp_index_t q, input entry_t e);
    nv_cq_req_t r;
    r.kind        = e.kind;
    r.qpn         = qp_value(q);
    r.upto_idx    = e.upto_idx;
    r.lenerr_mask = e.lenerr_mask;
    r.status      = e.status;
    return r;
  endfunction

  // RESET IN THE FIRST CYCLE
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // DUT
  nv_cq_req_t          in_req;
  cq_tag_t             in_tag;
  logic                out_valid;
  nv_cq_req_t          out_req;
  logic       [CW-1:0] count;

  nv_pipeline_cq #(
      .DEPTH(DEPTH)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (in_valid),
      .in_req       (in_req),
      .in_tag       (in_tag),
      .confirm_valid(confirm_valid),
      .confirm      (confirm),
      .out_valid    (out_valid),
      .out_ready    (out_ready),
      .out_req      (out_req),
      .count        (count)
  );

  // MODEL
  // Per QP, the requests still in the buffer in push order, oldest first, and per tag the
  // confirmations owed. A request leaves the model in the cycle it shows in the output
  // register. Each push takes its QP's next upto_idx, so the index names the push.
  entry_t queue[QP_SLOTS][DEPTH];
  stamp_t age[QP_SLOTS][DEPTH];  // push order over all QPs
  logic [CW-1:0] held[QP_SLOTS];
  idx_t next_idx[QP_SLOTS];
  logic [4:0] wait_count[QP_SLOTS];
  confirm_cnt_t owed[TAG_SLOTS];
  logic [CONFIRM_CNT_W-1:0] joined[TAG_SLOTS];  // send-dones in the entry, saturating
  stamp_t next_stamp;
  logic out_hold;
  nv_cq_req_t out_prev;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_hold <= 1'b0;
      out_prev <= '0;
    end else begin
      out_hold <= out_valid && !out_ready;
      out_prev <= out_req;
    end
  end

  // request pushed
  logic   in_send_done;
  entry_t in_entry;

  assign in_send_done = in_valid && (in_kind == CR_SEND_DONE);

  always_comb begin
    in_entry.kind        = in_kind;
    in_entry.upto_idx    = next_idx[in_qp];
    in_entry.lenerr_mask = in_lenerr;
    in_entry.status      = in_status;
    in_entry.tag         = tag_index_t'(in_tag);
  end

  assign in_req = as_request(in_qp, in_entry);

  // request shown in the output register for the first time
  logic      out_new;
  qp_index_t out_q;
  logic      out_qpn_known;
  entry_t    out_expect;

  assign out_new = out_valid && !out_hold;

  always_comb begin
    out_q = '0;
    out_qpn_known = 1'b0;
    for (int q = 0; q < NUM_QP; q++) begin
      if (out_req.qpn == qp_value(qp_index_t'(q))) begin
        out_q = qp_index_t'(q);
        out_qpn_known = 1'b1;
      end
    end
    out_expect = queue[out_q][0];
  end

  // entries in the buffer, less the one that just moved to the output register
  logic live[QP_SLOTS][DEPTH];

  always_comb begin
    for (int q = 0; q < QP_SLOTS; q++) begin
      for (int i = 0; i < DEPTH; i++) begin
        live[q][i] = (CW'(i) < held[q]) && !(i == 0 && out_new && out_q == qp_index_t'(q));
      end
    end
  end

  // entry whose tag a pushed send-done was given, and the QP's youngest entry
  logic       tag_in_range;
  tag_index_t tag_index;
  logic       tag_live;
  qp_index_t  tag_q;
  logic       tag_youngest;
  entry_t     youngest;
  logic       youngest_waiting;
  logic       merge;
  logic       must_merge;
  logic       in_tag_ok;

  assign tag_in_range = 32'(in_tag) < DEPTH;
  assign tag_index    = tag_index_t'(in_tag);

  always_comb begin
    tag_live     = 1'b0;
    tag_q        = '0;
    tag_youngest = 1'b0;
    for (int q = 0; q < NUM_QP; q++) begin
      for (int i = 0; i < DEPTH; i++) begin
        if (live[q][i] && queue[q][i].kind == CR_SEND_DONE && tag_in_range &&
            queue[q][i].tag == tag_index) begin
          tag_live     = 1'b1;
          tag_q        = qp_index_t'(q);
          tag_youngest = (CW'(i + 1) == held[q]);
        end
      end
    end

    youngest = queue[in_qp][0];
    youngest_waiting = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      if (CW'(i + 1) == held[in_qp]) begin
        youngest = queue[in_qp][i];
        youngest_waiting = live[in_qp][i] && youngest.kind == CR_SEND_DONE &&
                           owed[youngest.tag] != '0;
      end
    end

    merge = in_send_done && tag_live;
    must_merge = in_send_done && youngest_waiting && 32'(owed[youngest.tag]) < MERGE_LIMIT;

    // a free tag, or the waiting send-done that is the youngest entry of the same QP
    if (!tag_in_range) begin
      in_tag_ok = 1'b0;
    end else if (tag_live) begin
      in_tag_ok = tag_q == in_qp && tag_youngest && owed[tag_index] != '0 &&
                  32'(owed[tag_index]) < COUNT_MAX;
    end else begin
      in_tag_ok = owed[tag_index] == '0;
    end
  end

  // entries and tag holders in the model
  logic [CW+1:0] total;
  logic [   2:0] owners[DEPTH];

  always_comb begin
    total = '0;
    for (int q = 0; q < QP_SLOTS; q++) total = total + (CW + 2)'(held[q]);
    for (int t = 0; t < DEPTH; t++) begin
      owners[t] = '0;
      for (int q = 0; q < QP_SLOTS; q++) begin
        for (int i = 0; i < DEPTH; i++) begin
          if (CW'(i) < held[q] && queue[q][i].kind == CR_SEND_DONE &&
              queue[q][i].tag == tag_index_t'(t)) begin
            owners[t] = owners[t] + 1'b1;
          end
        end
      end
    end
  end

  // model update
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < QP_SLOTS; q++) begin
        for (int i = 0; i < DEPTH; i++) begin
          queue[q][i] <= '0;
          age[q][i]   <= '0;
        end
        held[q]       <= '0;
        next_idx[q]   <= '0;
        wait_count[q] <= '0;
      end
      for (int t = 0; t < TAG_SLOTS; t++) begin
        owed[t]   <= '0;
        joined[t] <= '0;
      end
      next_stamp <= '0;
    end else begin
      // answers, then the send-done pushed
      for (int t = 0; t < TAG_SLOTS; t++) begin
        confirm_cnt_t o;
        o = owed[t];
        if (confirm_valid && confirm.tag == cq_tag_t'(t)) o = o - confirm.count;
        if (in_send_done && in_tag == cq_tag_t'(t)) o = o + 1'b1;
        owed[t] <= o;
        if (in_send_done && in_tag == cq_tag_t'(t)) begin
          if (!merge) joined[t] <= CONFIRM_CNT_W'(1);
          else if (joined[t] != '1) joined[t] <= joined[t] + 1'b1;
        end
      end

      // push and release of each QP
      for (int q = 0; q < QP_SLOTS; q++) begin
        entry_t          e [DEPTH];
        stamp_t          s [DEPTH];
        logic   [CW-1:0] n;
        n = held[q];
        for (int i = 0; i < DEPTH; i++) begin
          e[i] = queue[q][i];
          s[i] = age[q][i];
        end
        if (in_valid && in_qp == qp_index_t'(q)) begin
          if (merge) begin
            if (n != '0) begin
              e[n-1].upto_idx    = in_entry.upto_idx;
              e[n-1].lenerr_mask = e[n-1].lenerr_mask | in_entry.lenerr_mask;
            end
          end else if (32'(n) < DEPTH) begin
            e[n] = in_entry;
            s[n] = next_stamp;
            n    = n + 1'b1;
          end
        end
        if (out_new && out_q == qp_index_t'(q) && n != '0) begin
          for (int i = 0; i < DEPTH - 1; i++) begin
            e[i] = e[i+1];
            s[i] = s[i+1];
          end
          e[DEPTH-1] = '0;
          s[DEPTH-1] = '0;
          n = n - 1'b1;
        end
        for (int i = 0; i < DEPTH; i++) begin
          queue[q][i] <= e[i];
          age[q][i]   <= s[i];
        end
        held[q] <= n;
        if (in_valid && in_qp == qp_index_t'(q)) next_idx[q] <= next_idx[q] + 1'b1;

        // cycles the QP's oldest entry has been ready without showing at the output
        if (out_new && out_q == qp_index_t'(q)) begin
          wait_count[q] <= '0;
        end else if (held[q] != '0 && (queue[q][0].kind != CR_SEND_DONE ||
                                       owed[queue[q][0].tag] == '0)) begin
          if (wait_count[q] != '1) wait_count[q] <= wait_count[q] + 1'b1;
        end else begin
          wait_count[q] <= '0;
        end
      end

      if (in_valid && !merge && next_stamp != '1) next_stamp <= next_stamp + 1'b1;
    end
  end

  // ENVIRONMENT
  always_comb begin
    assume (32'(in_qp) < NUM_QP);
    if (!rst_n) assume (!in_valid && !confirm_valid);

    // the pipeline pushes only while an entry is free
    if (in_valid) assume (32'(count) < DEPTH);

    // the generator answers 1 up to the confirmations owed, on any tag, at any time
    if (confirm_valid) begin
      assume (32'(confirm.tag) < DEPTH);
      assume (confirm.count != '0 && confirm.count <= owed[tag_index_t'(confirm.tag)]);
    end

`ifdef LIVENESS
    assume (out_ready);
`endif
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (rst_n) begin
`ifdef LIVENESS
      // every ready QP head shows at the output within the bound
      for (int q = 0; q < NUM_QP; q++) assert (32'(wait_count[q]) <= BOUND);
`else
      // output held while stalled
      if (out_hold) assert (out_valid && out_req == out_prev);

      // each request leaves once and in its QP's push order, a merged send-done with the
      // upto_idx of the last one joined and the OR of their lenerr_mask
      if (out_new) begin
        assert (out_qpn_known);
        assert (held[out_q] != '0);
        assert (out_req == as_request(out_q, out_expect));

        // a send-done only after its last answer
        if (out_req.kind == CR_SEND_DONE) assert (owed[out_expect.tag] == '0);
      end

      // entries held, output register included
      assert ((CW + 2)'(count) == total + (CW + 2)'(out_hold));

      // tag of a send-done, and the merge the contract asks for
      if (in_send_done) begin
        assert (in_tag_ok);
        if (must_merge) assert (merge);
      end

      // model: every confirmation owed belongs to exactly one send-done in the buffer
      for (int q = 0; q < QP_SLOTS; q++) begin
        assert (32'(held[q]) <= ((q < NUM_QP) ? DEPTH : 0));
        for (int i = 0; i < DEPTH; i++) begin
          if (CW'(i) >= held[q]) assert (queue[q][i] == '0);
        end
      end
      assert (total <= (CW + 2)'(DEPTH));
      for (int t = 0; t < DEPTH; t++) begin
        assert (32'(owners[t]) <= 1);
        if (owed[t] != '0) assert (owners[t] == 3'd1);
      end
      for (int t = DEPTH; t < TAG_SLOTS; t++) assert (owed[t] == '0);
`endif
    end
  end

  // COVERS
`ifdef COVER
  // a request leaves ahead of an older send-done of another QP that still waits
  logic overtake;

  always_comb begin
    overtake = 1'b0;
    for (int q = 0; q < NUM_QP; q++) begin
      for (int i = 0; i < DEPTH; i++) begin
        if (out_new && out_q != qp_index_t'(q) && live[q][i] &&
            queue[q][i].kind == CR_SEND_DONE && owed[queue[q][i].tag] != '0 &&
            age[q][i] < age[out_q][0]) begin
          overtake = 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (overtake);
      cover (merge);
      cover (merge && confirm_valid && confirm.tag == in_tag && confirm.count == owed[tag_index]);
      cover (out_new && out_req.kind == CR_SEND_DONE && joined[out_expect.tag] >= 5'd3);
      cover (32'(count) == DEPTH && out_hold);
    end
  end
`endif

endmodule
