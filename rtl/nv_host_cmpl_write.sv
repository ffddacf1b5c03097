// Completion writer back: entry writes, their responses, job done and rewrites
module nv_host_cmpl_write
  import nv_pkg::*;
  import nv_host_cmpl_pkg::*;
#(
    parameter type job_t = nv_cpl_job_t,
    parameter type a_t   = nv_axi_a_t,
    parameter type w_t   = nv_axi_w_t,
    parameter type b_t   = nv_axi_b_t
) (
    input logic clk,
    input logic rst_n,

    // Allocated entries
    input logic       admit,
    input logic       s2_valid,
    input logic       s2_rewrite,
    input logic       s2_phase,
    input job_t       s2_job,
    input slot_addr_t s2_slot_addr,
    input idx_t       s2_ring_idx,

    // Tracker ends
    input  trk_ptr_t tail,
    output trk_ptr_t head,
    input  logic     head_drop,
    output logic     trk_free,

    // Built entries
    input  logic               aw_issue,
    input  logic               build_valid,
    output logic               build_load,
    input  logic  [TRK_AW-1:0] build_ptr,
    input  logic               build_err,
    input  cqe_t               build_cqe,
    input  line_t              build_line,
    input  lane_t              build_lane,
    input  cqn_t               build_cqn,
    input  logic               build_rewrite,
    input  idx_t               build_ring_idx,

    // Entry writes
    output logic cpl_aw_valid,
    input  logic cpl_aw_ready,
    output a_t   cpl_aw,
    output logic cpl_w_valid,
    input  logic cpl_w_ready,
    output w_t   cpl_w,
    input  logic cpl_b_valid,
    output logic cpl_b_ready,
    input  b_t   cpl_b,

    // Rewrites and lost marks
    output logic       rw_valid,
    output logic       rw_answered,
    output logic       rw_due,
    output job_t       rw_job,
    output slot_addr_t rw_slot,
    output logic       rw_phase,
    output idx_t       rw_ring_idx,
    input  logic       rw_taken,

    // Ring error
    output logic set_err_valid,
    output cqn_t set_err_cqn,
    output idx_t set_err_idx,
    output cqn_t out_cqn,
    input  logic out_err,

    // Done and errors
    output logic done_valid,
    output job_t done,
    output logic err_valid,
    input  logic err_ready,
    output qpn_t err_qpn,
    output logic err_send,
    input  logic err_first,   // two cycles after an error is taken: its QP was ready

    output logic cnt_axi_error,
    output logic cnt_cq_error
);

  localparam int unsigned GATHER_WAIT = 15;  // idle cycles an open beat waits for its next entry
  localparam int unsigned RW_OUT_DEPTH = 4;  // writes with a rewrite awaiting their response

  // Per job fields the done stage needs, and the slot for a rewrite
  typedef struct packed {
    job_t       job;
    slot_addr_t slot_addr;
    logic       phase;
    idx_t       ring_idx;
    logic       rewrite;
  } trk_job_t;

  // A write that holds a rewrite, with the first rewrite in it
  typedef struct packed {
    trk_ptr_t write;
    cqn_t     cqn;
    idx_t     ring_idx;
  } rw_out_t;

  trk_job_t job_wdata;
  trk_job_t job_rdata;
  logic     done_issue;
  trk_ptr_t inflight;  // admitted jobs not yet done, and those done in the last cycle
  logic     done_last;

  assign trk_free = (32'(inflight) < TRK_DEPTH);
  assign job_wdata = '{
          job: s2_job,
          slot_addr: s2_slot_addr,
          phase: s2_phase,
          ring_idx: s2_ring_idx,
          rewrite: s2_rewrite
      };

  nv_ram_1r1w #(
      .DEPTH(TRK_DEPTH),
      .WIDTH($bits(trk_job_t))
  ) u_trk_job (
      .clk  (clk),
      .we   (s2_valid),
      .waddr(tail[TRK_AW-1:0]),
      .wdata(job_wdata),
      .re   (done_issue),
      .raddr(head[TRK_AW-1:0]),
      .rdata(job_rdata)
  );

  // ENTRY WRITE
  // Entries gather in the output beat while the next one goes to the following slot of the
  // same line and ring. The beat is offered once that fails, with one strobe group an entry, or
  // after GATHER_WAIT cycles without a next entry. Payload and completion writes share one
  // write channel, so at small messages a beat of one entry costs as much as a packet.
  logic out_valid;
  logic out_open;  // still taking entries
  logic aw_out_valid;
  logic w_out_valid;
  line_t out_line;
  lane_t out_lane;  // lane of the newest entry
  logic [CQE_LANES-1:0] out_lanes;
  cqe_t out_cqe[CQE_LANES];
  logic [TRK_AW-1:0] out_ptr;  // tracker entry of the newest entry
  logic [TRK_AW-1:0] out_lane_ptr[CQE_LANES];
  logic [CQE_LANES-1:0] out_lane_rewrite;
  logic out_rewrite;  // the beat holds a rewrite
  idx_t out_ring_idx;  // ring index of its first rewrite
  logic out_merge;
  logic out_offer;
  logic out_send;
  logic out_kill;
  logic out_killing;  // dropping the beat's entries, one a cycle
  logic out_full;  // newest entry in the last lane
  logic [$clog2(GATHER_WAIT+1)-1:0] out_wait;
  logic out_done;
  lane_t kill_lane;
  logic rw_out_ready;
  logic out_ring_busy;  // a rewrite of the beat's ring is unanswered
  logic wr_last[TRK_DEPTH];  // by job: last entry of its write
  logic rd_err[TRK_DEPTH];  // by job: the entry carries DMA_ERROR
  logic killed[TRK_DEPTH];  // by job: not written, its ring in error

  // A beat of a ring in error is not offered, and its entries are dropped one a cycle. A beat
  // with a rewrite waits for room to keep the rewrite until its response. A beat of a ring
  // whose rewrite is unanswered waits for that response. The error flag and the port lie
  // several registers apart, so a write issued before the flag is set would still reach the
  // port after a failed rewrite.
  assign out_merge = out_open && build_valid && (build_line == out_line) && !out_full &&
                     (build_lane == out_lane + 1'b1) && (build_cqn == out_cqn);
  assign out_full = (32'(out_lane) == CQE_LANES - 1);
  assign out_offer = out_open && !out_merge &&
                     (build_valid || out_full || (32'(out_wait) == GATHER_WAIT)) &&
                     (out_err || (!out_ring_busy && (!out_rewrite || rw_out_ready)));
  assign out_send = out_offer && !out_err;
  assign out_kill = out_offer && out_err;
  assign out_done = out_valid && !out_open &&
                    (out_killing ? (out_lanes == (CQE_LANES'(1) << kill_lane)) :
                     ((!aw_out_valid || cpl_aw_ready) && (!w_out_valid || cpl_w_ready)));
  assign build_load = build_valid && (!out_valid || out_done || out_merge);

  always_comb begin
    kill_lane = '0;
    for (int lane = CQE_LANES - 1; lane >= 0; lane--) begin
      if (out_lanes[lane]) begin
        kill_lane = lane_t'(lane);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid    <= 1'b0;
      out_open     <= 1'b0;
      out_killing  <= 1'b0;
      out_wait     <= '0;
      aw_out_valid <= 1'b0;
      w_out_valid  <= 1'b0;
    end else begin
      if (build_load) begin
        out_wait <= '0;
      end else if (out_open && !aw_issue && !build_valid && (32'(out_wait) != GATHER_WAIT)) begin
        out_wait <= out_wait + 1'b1;
      end
      if (build_load) begin
        out_valid <= 1'b1;
        out_open  <= 1'b1;
      end else if (out_done) begin
        out_valid <= 1'b0;
      end else if (out_offer) begin
        out_open <= 1'b0;
      end
      if (out_kill) begin
        out_killing <= 1'b1;
      end else if (out_done) begin
        out_killing <= 1'b0;
      end
      if (out_send) begin
        aw_out_valid <= 1'b1;
      end else if (cpl_aw_ready) begin
        aw_out_valid <= 1'b0;
      end
      if (out_send) begin
        w_out_valid <= 1'b1;
      end else if (cpl_w_ready) begin
        w_out_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (build_load) begin
      out_line                     <= build_line;
      out_lane                     <= build_lane;
      out_ptr                      <= build_ptr;
      out_cqn                      <= build_cqn;
      out_cqe[build_lane]          <= build_cqe;
      out_lane_ptr[build_lane]     <= build_ptr;
      out_lane_rewrite[build_lane] <= build_rewrite;
      wr_last[build_ptr]           <= 1'b0;
      rd_err[build_ptr]            <= build_err;
      if (out_merge) begin
        out_lanes[build_lane] <= 1'b1;
        if (!out_rewrite) begin
          out_rewrite  <= build_rewrite;
          out_ring_idx <= build_ring_idx;
        end
      end else begin
        out_lanes    <= CQE_LANES'(1) << build_lane;
        out_rewrite  <= build_rewrite;
        out_ring_idx <= build_ring_idx;
      end
    end else if (out_killing) begin
      out_lanes[kill_lane] <= 1'b0;
    end
    if (out_send) begin
      wr_last[out_ptr] <= 1'b1;
    end
    if (s2_valid) begin
      killed[tail[TRK_AW-1:0]] <= 1'b0;
    end
    if (out_killing) begin
      killed[out_lane_ptr[kill_lane]] <= 1'b1;
    end
  end

  // An entry whose write is not issued counts once. A rewrite does not count, because its
  // entry was written before.
  assign cnt_cq_error = out_killing && !out_lane_rewrite[kill_lane];

  always_comb begin
    cpl_aw      = '0;
    cpl_aw.id   = AXI_ID_CQE_WRITE;
    cpl_aw.addr = {out_line, BEAT_LOG'(0)};
    cpl_aw.len  = 8'd0;
  end

  always_comb begin
    cpl_w = '0;
    for (int lane = 0; lane < CQE_LANES; lane++) begin
      cpl_w.data[lane*CQE_W+:CQE_W]         = out_cqe[lane];
      cpl_w.strb[lane*CQE_BYTES+:CQE_BYTES] = {CQE_BYTES{out_lanes[lane]}};
    end
    cpl_w.last = 1'b1;
  end

  assign cpl_aw_valid = aw_out_valid;
  assign cpl_w_valid  = w_out_valid;

  // WRITE RESPONSES
  logic     wr_resp_err[TRK_DEPTH];  // by write order: the write failed
  trk_ptr_t wr_issued;
  trk_ptr_t wr_acked;
  trk_ptr_t wr_retired;

  assign cpl_b_ready = 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_issued <= '0;
      wr_acked  <= '0;
    end else begin
      if (out_send) begin
        wr_issued <= wr_issued + 1'b1;
      end
      if (cpl_b_valid) begin
        wr_acked <= wr_acked + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cpl_b_valid) begin
      wr_resp_err[wr_acked[TRK_AW-1:0]] <= (cpl_b.resp != AXI_OKAY);
    end
  end

  // RING ERROR
  // Writes that hold a rewrite are kept in issue order until their response. A failed one puts
  // its ring in error at once, ahead of the done stage, which can lag the responses. A ring has
  // at most one of them, because its later writes wait for the response.
  localparam int unsigned RW_OUT_AW = $clog2(RW_OUT_DEPTH);

  rw_out_t                    rw_out_q     [RW_OUT_DEPTH];
  logic    [RW_OUT_DEPTH-1:0] rw_out_live;
  logic    [   RW_OUT_AW-1:0] rw_out_put;
  logic    [   RW_OUT_AW-1:0] rw_out_take;
  logic                       rw_out_push;
  logic                       rw_out_valid;
  rw_out_t                    rw_out_head;
  logic                       rw_out_match;

  assign rw_out_ready = !rw_out_live[rw_out_put];
  assign rw_out_valid = rw_out_live[rw_out_take];
  assign rw_out_head  = rw_out_q[rw_out_take];
  assign rw_out_push  = out_send && out_rewrite;

  always_comb begin
    out_ring_busy = 1'b0;
    for (int entry = 0; entry < RW_OUT_DEPTH; entry++) begin
      if (rw_out_live[entry] && (rw_out_q[entry].cqn == out_cqn)) begin
        out_ring_busy = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rw_out_live <= '0;
      rw_out_put  <= '0;
      rw_out_take <= '0;
    end else begin
      if (rw_out_push) begin
        rw_out_live[rw_out_put] <= 1'b1;
        rw_out_put              <= rw_out_put + 1'b1;
      end
      if (rw_out_match) begin
        rw_out_live[rw_out_take] <= 1'b0;
        rw_out_take              <= rw_out_take + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rw_out_push) begin
      rw_out_q[rw_out_put] <= '{write: wr_issued, cqn: out_cqn, ring_idx: out_ring_idx};
    end
  end

  assign rw_out_match  = cpl_b_valid && rw_out_valid && (rw_out_head.write == wr_acked);
  assign set_err_valid = rw_out_match && (cpl_b.resp != AXI_OKAY);
  assign set_err_cqn   = rw_out_head.cqn;
  assign set_err_idx   = rw_out_head.ring_idx;

  // DONE
  // A failed job waits here until the QP pipeline takes its error, and a failed write also
  // until the rewrite before it has gone in. The done of a failed write comes with its
  // rewrite. A failed write counts once, with the last of its entries. A job with both a read
  // and a write error counts two responses, so the next done waits one cycle for the second
  // pulse. An entry dropped for its ring's error has no write, but its read error still goes
  // to the QP.
  logic       done_pending;
  logic       done_acked;
  logic       done_err;
  logic       done_wait;
  logic       done_retire;
  logic       done_free;
  logic       done_double;
  logic       done_q_valid;
  logic       done_q_read_err;
  logic       done_q_write_err;
  logic       done_q_last;  // last entry of its write
  logic       extra_err;
  logic       head_kill;
  logic       head_written;
  logic [1:0] rw_wait;  // cycles until the QP pipeline answers

  assign head_kill = killed[head[TRK_AW-1:0]];
  assign head_written = !head_drop && !head_kill;
  assign done_pending = (head != tail);
  assign done_acked = (wr_acked != wr_retired);
  assign rw_due = done_q_valid && done_q_write_err && !job_rdata.rewrite;
  assign done_err = done_q_valid && !job_rdata.rewrite && (done_q_read_err || done_q_write_err);
  assign done_wait = rw_due && rw_valid;
  assign done_retire = done_q_valid && !done_wait && (!done_err || err_ready);
  assign done_free = !done_q_valid || done_retire;
  assign done_double = done_retire && done_q_read_err && done_q_write_err && done_q_last;
  assign done_issue   = done_pending && (head_drop || head_kill || done_acked) && done_free &&
                        !done_double;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head             <= '0;
      wr_retired       <= '0;
      inflight         <= '0;
      done_last        <= 1'b0;
      done_q_valid     <= 1'b0;
      done_q_read_err  <= 1'b0;
      done_q_write_err <= 1'b0;
      done_q_last      <= 1'b0;
      extra_err        <= 1'b0;
    end else begin
      if (done_issue) begin
        head <= head + 1'b1;
      end
      if (done_issue && head_written && wr_last[head[TRK_AW-1:0]]) begin
        wr_retired <= wr_retired + 1'b1;
      end
      // A done job leaves the count a cycle late, which keeps done_issue off the adder. The
      // count never falls below the jobs in flight, so the tracker cannot be overrun.
      done_last <= done_issue;
      inflight  <= inflight + trk_ptr_t'(admit) - trk_ptr_t'(done_last);
      if (done_free) begin
        done_q_valid     <= done_issue;
        done_q_read_err  <= done_issue && !head_drop && rd_err[head[TRK_AW-1:0]];
        done_q_write_err <= done_issue && head_written && wr_resp_err[wr_retired[TRK_AW-1:0]];
        done_q_last      <= done_issue && head_written && wr_last[head[TRK_AW-1:0]];
      end
      extra_err <= done_double;
    end
  end

  // REWRITE
  // An entry whose write failed is written once more, to the same slot, because software
  // polls the slots in order and would wait on the hole for ever. It carries DMA_ERROR when
  // the QP pipeline answers that its error found the QP ready, so a QP reports one write
  // failure. A rewrite that fails as well puts its ring in error, and is not written again.
  assign rw_answered = (rw_wait == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rw_valid <= 1'b0;
      rw_wait  <= '0;
    end else begin
      rw_wait <= {rw_wait[0], done_retire && rw_due};
      if (done_retire && rw_due) begin
        rw_valid <= 1'b1;
      end else if (rw_taken) begin
        rw_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (done_retire && rw_due) begin
      rw_job      <= job_rdata.job;
      rw_slot     <= job_rdata.slot_addr;
      rw_phase    <= job_rdata.phase;
      rw_ring_idx <= job_rdata.ring_idx;
    end else if (rw_wait[1] && err_first) begin
      rw_job.status <= ST_DMA_ERROR;
    end
  end

  assign done_valid = done_retire && !rw_due;
  assign done = job_rdata.job;
  assign err_valid = done_err && !done_wait;
  assign err_qpn = job_rdata.job.qpn;
  assign err_send = !job_rdata.job.is_recv;
  assign cnt_axi_error = (done_retire && (done_q_read_err || (done_q_write_err && done_q_last))) ||
                         extra_err;

`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  property held(valid, ready, data);
    valid && !ready |=> valid && $stable(
        data
    );
  endproperty

  a_aw_held :
  assert property (held(cpl_aw_valid, cpl_aw_ready, cpl_aw));
  a_w_held :
  assert property (held(cpl_w_valid, cpl_w_ready, cpl_w));
  a_err_held :
  assert property (held(err_valid, err_ready, err_qpn));
  a_b_expected :
  assert property (cpl_b_valid |-> (wr_acked != wr_issued) && (cpl_b.id == AXI_ID_CQE_WRITE));
  a_inflight :
  assert property (32'(inflight) <= TRK_DEPTH);
  a_writes_bounded :
  assert property (32'(trk_ptr_t'(wr_issued - wr_retired)) <= TRK_DEPTH);
  a_beat_has_entry :
  assert property (out_valid |-> (out_lanes != '0));
  a_beat_held :
  assert property (out_valid && !out_open && !out_killing && !out_done |=> out_valid && !out_open &&
    $stable(
      out_lanes
  ));
  a_kill_not_offered :
  assert property (out_killing |-> !aw_out_valid && !w_out_valid);
  a_rewrite_kept :
  assert property (out_send && out_rewrite |-> rw_out_ready);
  a_rewrite_outstanding :
  assert property (rw_out_valid |->
    trk_ptr_t'(rw_out_head.write - wr_acked) < trk_ptr_t'(wr_issued - wr_acked));
  a_rewrite_per_ring :
  assert property (rw_out_push |-> !out_ring_busy);
  a_error_after_writes :
  assert property (set_err_valid |-> !(aw_out_valid && (out_cqn == set_err_cqn)));
  a_answer_awaited :
  assert property (rw_wait != '0 |-> rw_valid && !rw_taken);
`endif

endmodule
