// Completion request buffer: per-QP order, send-dones held until their confirmations are answered
module nv_pipeline_cq
  import nv_pkg::*;
#(
    parameter int unsigned DEPTH = CQ_REQ_DEPTH,
    localparam int unsigned CW = $clog2(DEPTH + 1)
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 in_valid,
    input  nv_cq_req_t           in_req,
    output cq_tag_t              in_tag,
    input  logic                 confirm_valid,
    input  nv_confirm_t          confirm,
    output logic                 out_valid,
    input  logic                 out_ready,
    output nv_cq_req_t           out_req,
    output logic        [CW-1:0] count
);

  localparam confirm_cnt_t WAIT_MAX = '1;

  typedef logic [DEPTH-1:0] vec_t;

  if (DEPTH > 2 ** CQ_TAG_W) begin : g_depth_check
    $error("DEPTH %0d needs more than %0d tag bits", DEPTH, CQ_TAG_W);
  end

  function automatic cq_tag_t encode(input vec_t onehot);
    cq_tag_t index;
    index = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      index |= onehot[i] ? CQ_TAG_W'(i) : '0;
    end
    return index;
  endfunction

  // ENTRIES
  // An entry's tag is its index. Entries of one QP form a chain from its head, the oldest,
  // to its tail, the youngest, linked by next.
  vec_t         valid;
  vec_t         head;
  vec_t         tail;
  nv_cq_req_t   req          [DEPTH];
  confirm_cnt_t waiting      [DEPTH];  // confirmations not yet answered
  cq_tag_t      next         [DEPTH];

  // TAIL LOOKUP
  vec_t         tail_hit;
  vec_t         joinable;
  logic         in_send_done;
  logic         join_tail;
  logic         alloc;
  vec_t         free_first;
  cq_tag_t      free_tag;

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      tail_hit[i] = valid[i] && tail[i] && (req[i].qpn == in_req.qpn);
      joinable[i] = tail_hit[i] && (req[i].kind == CR_SEND_DONE) && (waiting[i] != '0)
          && (waiting[i] != WAIT_MAX);
    end
  end

  assign in_send_done = (in_req.kind == CR_SEND_DONE);
  assign join_tail    = in_valid && in_send_done && (joinable != '0);
  assign alloc        = in_valid && !join_tail;
  assign free_first   = ~valid & (valid + 1'b1);
  assign free_tag     = encode(free_first);
  assign in_tag       = join_tail ? encode(joinable) : free_tag;

  // RELEASE
  // Ready chain heads are picked in turn from the one after the last pick.
  vec_t    ready;
  vec_t    ready_after;
  vec_t    after_last;
  vec_t    pick;
  logic    load;
  logic    take;
  logic    pick_tail;
  cq_tag_t pick_next;
  logic    link;

  always_comb begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      ready[i] = valid[i] && head[i] && (waiting[i] == '0);
    end
  end

  assign ready_after = ready & after_last;
  assign pick = (ready_after != '0) ? (ready_after & (~ready_after + 1'b1)) :
      (ready & (~ready + 1'b1));
  assign load = !out_valid || out_ready;
  assign take = load && (ready != '0);
  assign pick_tail = (pick & tail) != '0;

  always_comb begin
    pick_next = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      pick_next |= pick[i] ? next[i] : '0;
    end
  end

  // A new entry whose QP's tail leaves in the same cycle heads its chain.
  assign link = (tail_hit != '0) && !(take && ((tail_hit & pick) != '0));

  // ENTRY UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= '0;
      head  <= '0;
      tail  <= '0;
      for (int unsigned i = 0; i < DEPTH; i++) begin
        waiting[i] <= '0;
      end
    end else begin
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (alloc && free_first[i]) begin
          valid[i]   <= 1'b1;
          head[i]    <= !link;
          tail[i]    <= 1'b1;
          waiting[i] <= confirm_cnt_t'(in_send_done);
        end else begin
          if (take && pick[i]) begin
            valid[i] <= 1'b0;
          end
          if (take && !pick_tail && (pick_next == CQ_TAG_W'(i))) begin
            head[i] <= 1'b1;
          end
          if (alloc && tail_hit[i]) begin
            tail[i] <= 1'b0;
          end
          waiting[i] <= waiting[i] + confirm_cnt_t'(join_tail && joinable[i])
              - ((confirm_valid && (confirm.tag == CQ_TAG_W'(i))) ? confirm.count : '0);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (alloc && free_first[i]) begin
        req[i] <= in_req;
      end else if (join_tail && joinable[i]) begin
        req[i].upto_idx    <= in_req.upto_idx;
        req[i].lenerr_mask <= req[i].lenerr_mask | in_req.lenerr_mask;
      end
      if (alloc && tail_hit[i]) begin
        next[i] <= free_tag;
      end
    end
  end

  // OUTPUT REGISTER
  nv_cq_req_t picked;

  always_comb begin
    picked = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      picked |= pick[i] ? req[i] : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      after_last <= '0;
      count      <= '0;
    end else begin
      if (load) begin
        out_valid <= take;
      end
      if (take) begin
        after_last <= ~(pick | (pick - 1'b1));
      end
      count <= count + CW'(alloc) - CW'(out_valid && out_ready);
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      out_req <= picked;
    end
  end

`ifndef SYNTHESIS
  // Shadow state of the checks: push order and the confirmations of each entry
  longint unsigned pushes;
  longint unsigned order        [DEPTH];
  int unsigned     sent         [DEPTH];
  int unsigned     answered     [DEPTH];
  logic            oldest;
  logic            answers_done;
  logic            answer_known;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushes <= 0;
    end else begin
      if (alloc) begin
        pushes <= pushes + 1;
        order[free_tag] <= pushes;
        sent[free_tag] <= int'(in_send_done);
        answered[free_tag] <= 0;
      end
      if (join_tail) begin
        sent[in_tag] <= sent[in_tag] + 1;
      end
      if (confirm_valid && (32'(confirm.tag) < DEPTH)) begin
        answered[confirm.tag] <= answered[confirm.tag] + int'(confirm.count);
      end
    end
  end

  always_comb begin
    oldest = 1'b1;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      if (valid[i] && !pick[i] && (req[i].qpn == picked.qpn) && (order[i] < order[encode(pick)]))
        oldest = 1'b0;
    end
    answers_done = (picked.kind != CR_SEND_DONE) || (answered[encode(pick)] == sent[encode(pick)]);
    answer_known = (32'(confirm.tag) < DEPTH) && valid[confirm.tag]
        && (req[confirm.tag].kind == CR_SEND_DONE) && (confirm.count != '0)
        && (answered[confirm.tag] + int'(confirm.count) <= sent[confirm.tag]);
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A picked entry is its QP's oldest, and a picked send-done has had every answer
  a_qp_order :
  assert property (take |-> oldest);
  a_send_done_answered :
  assert property (take |-> answers_done);
  a_answer_known :
  assert property (confirm_valid |-> answer_known);
  a_room :
  assert property (alloc |-> free_first != '0);
  a_one_tail :
  assert property (in_valid |-> $onehot0(tail_hit));
  a_join_below_max :
  assert property (join_tail |-> waiting[in_tag] != WAIT_MAX);
  a_out_hold :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_req));
  a_count :
  assert property (32'(count) == $countones(valid) + 32'(out_valid));
  a_pick_one :
  assert property ($onehot0(pick));
`endif

endmodule
