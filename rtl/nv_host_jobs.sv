// Expands completion ranges into one completion-writer job a cycle
module nv_host_jobs
  import nv_pkg::*;
  import nv_host_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    // Kept for the common parameter list; nothing here is sized by it.
    parameter nv_cfg_t CFG = NV_CFG_DEFAULT,
    /* verilator lint_on UNUSEDPARAM */
    parameter type job_t = nv_cpl_job_t,
    parameter type range_t = nv_cpl_range_t,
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

    output logic drain_jobs_done  // every job up to a drain's mark is done
);

  localparam int unsigned OUT_W = 16;  // jobs handed out and not yet done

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
  /* verilator lint_off UNUSEDSIGNAL */
  // The first index and the count live on in cr_idx and cr_left.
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

  always_ff @(posedge clk) begin
    if (job_load) begin
      job.qpn            <= cr.qpn;
      job.cqn            <= cr.cqn;
      job.is_recv        <= is_recv;
      job.idx            <= cr_idx;
      job.wqe_addr       <= {cr.base, {BEAT_LOG{1'b0}}} | (addr_t'(pos) << WQE_LOG);
      job.bytes          <= (cr.kind == RG_RECV) ? cr.bytes : '0;
      job.bytes_from_wqe <= !is_recv;
      job.status         <= status;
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
  a_empty_only_mark :
  assert property (@(posedge clk) disable iff (!rst_n)
    range_valid |-> (range.count != '0) || range.mark);
`endif

endmodule
