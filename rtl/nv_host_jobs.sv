// Expands completion ranges into one completion-writer job a cycle
module nv_host_jobs
  import nv_pkg::*;
  import nv_host_pkg::*;
#(
    parameter nv_cfg_t CFG = NV_CFG_DEFAULT,
    parameter type job_t = nv_cpl_job_t,
    parameter type range_t = nv_cpl_range_t,
    parameter type wrid_fill_t = nv_wrid_fill_t,
    parameter int unsigned RANGE_DEPTH = 4,
    localparam int unsigned CREDIT_W = $clog2(RANGE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic                  range_valid,
    input  range_t                range,
    output logic   [CREDIT_W-1:0] range_credit,

    output logic job_valid,
    input  logic job_ready,
    output job_t job,
    input  logic done_valid,

    // Fetched entries
    input  qpn_t       wrid_probe_qpn,
    input  logic       wrid_probe_rq,
    output logic       wrid_hold,
    input  logic       wrid_fill_valid,
    input  wrid_fill_t wrid_fill,

    output logic drain_jobs_done  // every job up to a drain's mark is done
);

  localparam int unsigned OUT_W = 10;  // jobs handed out and not yet done, at most 513
  localparam int unsigned QA = (CFG.num_qp > 1) ? $clog2(CFG.num_qp) : 1;
  localparam int unsigned SLOTS = CFG.wqe_slots;
  localparam int unsigned SLOT_AW = $clog2(SLOTS);
  localparam int unsigned WRID_W = 64;

  // The range tags are a ring indexed by a wrapping pointer
  if ((RANGE_DEPTH & (RANGE_DEPTH - 1)) != 0) begin : g_depth_check
    $error("RANGE_DEPTH %0d is not a power of two", RANGE_DEPTH);
  end

  // RANGE QUEUE
  logic                  range_in_ready;
  logic                  rq_valid;
  logic                  rq_pop;
  range_t                rq_head;
  logic   [CREDIT_W-1:0] rq_count;

  nv_fifo #(
      .T    (range_t),
      .DEPTH(RANGE_DEPTH)
  ) u_ranges (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (range_valid),
      .in_ready (range_in_ready),
      .in_data  (range),
      .out_valid(rq_valid),
      .out_ready(rq_pop),
      .out_data (rq_head),
      .count    (rq_count)
  );

  assign range_credit = CREDIT_W'(RANGE_DEPTH) - rq_count;

  // EXPANDER
  // The first index and the count of cr live on in cr_idx and cr_left.
  /* verilator lint_off UNUSEDSIGNAL */
  range_t cr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic cr_valid;
  idx_t cr_idx;
  count_t cr_left;
  logic cr_first;
  logic job_load;
  logic cr_end;
  logic mark_event;
  logic is_recv;
  idx_t pos;
  nv_status_e status;

  assign job_load   = cr_valid && (cr_left != '0) && (!job_valid || job_ready);
  assign cr_end     = job_load && (cr_left == count_t'(1));
  assign rq_pop     = rq_valid && (!cr_valid || cr_end);

  // The mark fires when the drain's last job is loaded, or at once for an empty range
  assign mark_event = (cr_end && cr.mark) || (rq_pop && rq_head.mark && (rq_head.count == '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cr_valid <= 1'b0;
      cr_idx   <= '0;
      cr_left  <= '0;
      cr_first <= 1'b0;
    end else if (rq_pop) begin
      cr_valid <= (rq_head.count != '0);
      cr_idx   <= rq_head.first;
      cr_left  <= rq_head.count;
      cr_first <= 1'b1;
    end else if (job_load) begin
      cr_valid <= !cr_end;
      cr_idx   <= cr_idx + 1'b1;
      cr_left  <= cr_left - 1'b1;
      cr_first <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rq_pop) begin
      cr <= rq_head;
    end
  end

  // JOB
  job_t job_q;
  logic [WRID_W-1:0] wrid_rdata;
  logic [2*LEN_W-1:0] length_rdata;

  assign is_recv = (cr.kind == RG_RECV) || (cr.kind == RG_DRAIN_RECV);
  assign pos     = cr_idx & ((IDX_W'(1) << cr.ring_log) - 1'b1);

  always_comb begin
    unique case (cr.kind)
      RG_SEND:       status = cr.lenerr[cr_idx[SLOT_W-1:0]] ? ST_LENGTH_ERROR : ST_OK;
      RG_RECV:       status = cr.status;
      RG_DRAIN_SEND: status = cr_first ? cr.status : ST_FLUSHED;
      default:       status = ST_FLUSHED;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid <= 1'b0;
    end else if (job_load) begin
      job_valid <= 1'b1;
    end else if (job_ready) begin
      job_valid <= 1'b0;
    end
  end

  // A drain also completes entries that were posted but never fetched, so its jobs read
  // wr_id and length back from the work entry.
  always_ff @(posedge clk) begin
    if (job_load) begin
      job_q.qpn       <= cr.qpn;
      job_q.cqn       <= cr.cqn;
      job_q.is_recv   <= is_recv;
      job_q.idx       <= cr_idx;
      job_q.wr_id     <= '0;
      job_q.wqe_addr  <= {cr.base, {BEAT_LOG{1'b0}}} | (addr_t'(pos) << WQE_LOG);
      job_q.bytes     <= (cr.kind == RG_RECV) ? cr.bytes : '0;
      job_q.read_back <= (cr.kind == RG_DRAIN_SEND) || (cr.kind == RG_DRAIN_RECV);
      job_q.status    <= status;
    end
  end

  always_comb begin
    job = job_q;
    if (!job_q.read_back) begin
      job.wr_id = wrid_rdata;
      if (!job_q.is_recv) begin
        job.bytes = job_q.idx[0] ? length_rdata[2*LEN_W-1:LEN_W] : length_rdata[LEN_W-1:0];
      end
    end
  end

  // WR_ID STORE
  // One word for each cache slot of every queue, written by the fetch and read as the job is
  // made. The read data stays put while the job waits, as nothing else reads these RAMs.
  nv_ram_1r1w #(
      .DEPTH(CFG.num_qp * 2 * SLOTS),
      .WIDTH(WRID_W)
  ) u_wrid (
      .clk  (clk),
      .we   (wrid_fill_valid),
      .waddr({wrid_fill.qpn[QA-1:0], wrid_fill.is_rq, wrid_fill.slot[SLOT_AW-1:0]}),
      .wdata(wrid_fill.wr_id),
      .re   (job_load),
      .raddr({cr.qpn[QA-1:0], is_recv, cr_idx[SLOT_AW-1:0]}),
      .rdata(wrid_rdata)
  );

  // Posted lengths of SQ entries, two slots a word
  nv_ram_1r1w #(
      .DEPTH     (CFG.num_qp * SLOTS / 2),
      .WIDTH     (2 * LEN_W),
      .WRITE_MASK(1'b1)
  ) u_length (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (wrid_fill_valid && !wrid_fill.is_rq),
      .waddr({wrid_fill.qpn[QA-1:0], wrid_fill.slot[SLOT_AW-1:1]}),
      .wdata({wrid_fill.length, wrid_fill.length}),
      .wmask(wrid_fill.slot[0] ? {{LEN_W{1'b1}}, {LEN_W{1'b0}}} : {{LEN_W{1'b0}}, {LEN_W{1'b1}}}),
      .re   (job_load),
      .raddr({cr.qpn[QA-1:0], cr_idx[SLOT_AW-1:1]}),
      .rdata(length_rdata)
  );

  // FILL HOLD
  // Queues with a range waiting or being expanded. The answer is a cycle late, which is
  // safe because a slot is refilled only long after the range that freed it was pushed.
  logic   tag_valid[RANGE_DEPTH];
  qpn_t   tag_qpn  [RANGE_DEPTH];
  logic   tag_rq   [RANGE_DEPTH];
  logic   [$clog2(RANGE_DEPTH)-1:0] tag_wp;
  logic   [$clog2(RANGE_DEPTH)-1:0] tag_rp;
  logic   hold_next;

  function automatic logic range_rq(input nv_range_e kind);
    return (kind == RG_RECV) || (kind == RG_DRAIN_RECV);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_wp <= '0;
      tag_rp <= '0;
      for (int i = 0; i < RANGE_DEPTH; i++) begin
        tag_valid[i] <= 1'b0;
      end
    end else begin
      if (range_valid) begin
        tag_wp <= tag_wp + 1'b1;
        tag_valid[tag_wp] <= 1'b1;
      end
      if (rq_pop) begin
        tag_rp <= tag_rp + 1'b1;
        tag_valid[tag_rp] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (range_valid) begin
      tag_qpn[tag_wp] <= range.qpn;
      tag_rq[tag_wp]  <= range_rq(range.kind);
    end
  end

  always_comb begin
    hold_next = range_valid && (range.qpn == wrid_probe_qpn) &&
        (range_rq(range.kind) == wrid_probe_rq);
    hold_next = hold_next || (cr_valid && (cr.qpn == wrid_probe_qpn) && (is_recv == wrid_probe_rq));
    for (int i = 0; i < RANGE_DEPTH; i++) begin
      hold_next = hold_next || (tag_valid[i] && (tag_qpn[i] == wrid_probe_qpn) &&
                                (tag_rq[i] == wrid_probe_rq));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrid_hold <= 1'b0;
    end else begin
      wrid_hold <= hold_next;
    end
  end

  // DRAIN MARK
  logic [OUT_W-1:0] outstanding;
  logic [OUT_W-1:0] outstanding_next;
  logic [OUT_W-1:0] mark_count;
  logic             mark_pending;

  assign outstanding_next = outstanding + OUT_W'(job_load) - OUT_W'(done_valid);
  assign drain_jobs_done  = mark_pending && (mark_count == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding  <= '0;
      mark_count   <= '0;
      mark_pending <= 1'b0;
    end else begin
      outstanding <= outstanding_next;
      if (mark_event) begin
        mark_pending <= 1'b1;
        mark_count   <= outstanding_next;
      end else if (mark_pending) begin
        if (mark_count == '0) begin
          mark_pending <= 1'b0;
        end else begin
          mark_count <= mark_count - OUT_W'(done_valid);
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_range_room :
  assert property (@(posedge clk) disable iff (!rst_n) range_valid |-> range_in_ready);
  a_job_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_valid && !job_ready |=> job_valid && $stable(
      job
  ));
  a_done_owed :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> outstanding != '0);
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding != '1);
  a_one_mark :
  assert property (@(posedge clk) disable iff (!rst_n) mark_event |-> !mark_pending);
  a_tag_free :
  assert property (@(posedge clk) disable iff (!rst_n) range_valid |-> !tag_valid[tag_wp]);
  a_empty_only_mark :
  assert property (@(posedge clk) disable iff (!rst_n)
    range_valid |-> (range.count != '0) || range.mark);
`endif

endmodule
