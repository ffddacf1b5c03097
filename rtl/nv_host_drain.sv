// Drain sequencer: one QP at a time from a queue of QPs in draining
module nv_host_drain
  import nv_pkg::*;
  import nv_host_pkg::*;
#(
    parameter nv_cfg_t CFG = NV_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // QPs entering draining
    input logic push_valid,
    input qpn_t push_qpn,

    // Steps into the QP pipeline
    output logic         op_valid,
    input  logic         op_ready,
    output nv_drain_op_e op,
    output qpn_t         op_qpn,

    // Flush acknowledgements
    input logic flush_mark_valid,
    input qpn_t flush_mark_qpn,
    input logic flush_done_valid,
    input qpn_t flush_done_qpn,

    // Fences
    output logic fence_req,
    input  logic pl_fence_done,
    input  logic gen_fence_done,
    input  logic fetch_fence_done,

    input  logic jobs_done,
    output logic busy
);

  typedef enum logic [3:0] {
    S_IDLE,
    S_START,
    S_FLUSH,
    S_FENCE,
    S_FENCE_GAP,
    S_FENCE_WAIT,
    S_RQ,
    S_RQ_JOBS,
    S_SQ,
    S_JOBS,
    S_END
  } state_e;

  // QUEUE
  // A QP is pushed once when it turns draining, so the queue never holds more than num_qp.
  logic q_valid;
  logic q_pop;
  qpn_t q_qpn;
  logic q_in_ready;
  // The level is not needed, since the queue has room for every QP.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(CFG.num_qp+2)-1:0] q_count;
  /* verilator lint_on UNUSEDSIGNAL */

  nv_ram_fifo #(
      .T    (qpn_t),
      .DEPTH(CFG.num_qp)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_valid),
      .in_ready (q_in_ready),
      .in_data  (push_qpn),
      .out_valid(q_valid),
      .out_ready(q_pop),
      .out_data (q_qpn),
      .count    (q_count)
  );

  // SEQUENCE
  state_e state;
  logic   mark_seen;
  logic   flush_seen;

  assign q_pop     = (state == S_IDLE) && q_valid;
  assign busy      = (state != S_IDLE);
  assign fence_req = (state == S_FENCE);

  always_comb begin
    op_valid = 1'b1;
    unique case (state)
      S_START: op = DR_START;
      S_SQ:    op = DR_SQ;
      S_RQ:    op = DR_RQ;
      S_END:   op = DR_END;
      default: begin
        op_valid = 1'b0;
        op       = DR_START;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state      <= S_IDLE;
      op_qpn     <= '0;
      mark_seen  <= 1'b0;
      flush_seen <= 1'b0;
    end else begin
      // Both acknowledgements may come in either order, flush_done as a single pulse
      if (state != S_IDLE) begin
        if (flush_mark_valid && (flush_mark_qpn == op_qpn)) begin
          mark_seen <= 1'b1;
        end
        if (flush_done_valid && (flush_done_qpn == op_qpn)) begin
          flush_seen <= 1'b1;
        end
      end

      unique case (state)
        S_IDLE: begin
          if (q_valid) begin
            op_qpn     <= q_qpn;
            mark_seen  <= 1'b0;
            flush_seen <= 1'b0;
            state      <= S_START;
          end
        end
        S_START: if (op_ready) state <= S_FLUSH;
        S_FLUSH: if (mark_seen && flush_seen) state <= S_FENCE;
        S_FENCE: state <= S_FENCE_GAP;
        S_FENCE_GAP: state <= S_FENCE_WAIT;
        S_FENCE_WAIT: begin
          if (pl_fence_done && gen_fence_done && fetch_fence_done) begin
            state <= S_RQ;
          end
        end
        // Send completions queued before the drain finish first, so that an error one of
        // them takes is known before the drain picks the status of the oldest send entry.
        S_RQ: if (op_ready) state <= S_RQ_JOBS;
        S_RQ_JOBS: if (jobs_done) state <= S_SQ;
        S_SQ: if (op_ready) state <= S_JOBS;
        S_JOBS: if (jobs_done) state <= S_END;
        S_END: if (op_ready) state <= S_IDLE;
        default: state <= S_IDLE;
      endcase
    end
  end

`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_queue_room :
  assert property (push_valid |-> q_in_ready);
  a_mark_for_active :
  assert property (flush_mark_valid |-> busy && (flush_mark_qpn == op_qpn));
  a_jobs_done_expected :
  assert property (jobs_done |-> (state == S_RQ_JOBS) || (state == S_JOBS));
`endif

endmodule
