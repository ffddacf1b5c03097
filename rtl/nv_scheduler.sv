// Flow-consistent scheduler: information table and new and returning QP queues
module nv_scheduler
  import nv_pkg::*;
#(
    parameter nv_cfg_t CFG = NV_CFG_DEFAULT,
    localparam int unsigned NUM_QP = CFG.num_qp,
    localparam int unsigned QP_AW = $clog2(NUM_QP)
) (
    input  logic clk,
    input  logic rst_n,
    input  logic notice_valid,
    input  qpn_t notice_qpn,
    input  logic ret_valid,
    input  qpn_t ret_qpn,
    input  logic ret_last,
    input  logic disp_ok,
    output logic deq_valid,
    output qpn_t deq_qpn
);

  typedef logic [QP_AW-1:0] qp_index_t;

  // INPUT REGISTERS
  logic      in_notice_valid;
  qp_index_t in_notice_idx;
  logic      in_ret_valid;
  qp_index_t in_ret_idx;
  logic      in_ret_last;
  logic      in_ret_has_new;
  logic      ret_has_new_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_notice_valid <= 1'b0;
      in_notice_idx   <= '0;
      in_ret_valid    <= 1'b0;
      in_ret_idx      <= '0;
      in_ret_last     <= 1'b0;
      in_ret_has_new  <= 1'b0;
    end else begin
      in_notice_valid <= notice_valid;
      in_notice_idx   <= qp_index_t'(notice_qpn);
      in_ret_valid    <= ret_valid;
      in_ret_idx      <= qp_index_t'(ret_qpn);
      in_ret_last     <= ret_last;
      in_ret_has_new  <= ret_has_new_next;
    end
  end

  // INFORMATION TABLE
  logic [NUM_QP-1:0] is_active;
  logic [NUM_QP-1:0] has_new_events;
  logic              notice_active;
  logic              ret_has_new;
  logic              same_qp;
  logic              requeue;
  logic              ret_push;
  logic              new_push;

  assign notice_active = is_active[in_notice_idx];
  assign ret_has_new   = in_ret_has_new;
  assign same_qp       = in_notice_valid && in_ret_valid && (in_notice_idx == in_ret_idx);

  // A notice that meets the return of its own QP counts as applied after it:
  // the QP is requeued once and hasNewEvents ends clear, because the next
  // dequeue of the QP comes after that enqueue and sees its event.
  assign requeue       = ret_has_new || !in_ret_last || same_qp;
  assign ret_push      = in_ret_valid && requeue;
  assign new_push      = in_notice_valid && !same_qp && !notice_active;

  // The returning QP's hasNewEvents is read as it enters, a cycle ahead, so that the read of the
  // whole table stays off the path into the queues. The writes of that cycle are forwarded.
  always_comb begin
    ret_has_new_next = has_new_events[qp_index_t'(ret_qpn)];
    if (in_ret_valid && (in_ret_idx == qp_index_t'(ret_qpn))) begin
      ret_has_new_next = 1'b0;
    end
    if (in_notice_valid && !same_qp && (in_notice_idx == qp_index_t'(ret_qpn))) begin
      ret_has_new_next = notice_active;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      is_active      <= '0;
      has_new_events <= '0;
    end else begin
      if (in_ret_valid) begin
        is_active[in_ret_idx]      <= requeue;
        has_new_events[in_ret_idx] <= 1'b0;
      end
      if (in_notice_valid && !same_qp) begin
        is_active[in_notice_idx]      <= 1'b1;
        has_new_events[in_notice_idx] <= notice_active;
      end
    end
  end

  // SAFE QP QUEUES
  logic      new_head_valid;
  qp_index_t new_head;
  logic      new_pop;
  logic      ret_head_valid;
  qp_index_t ret_head;
  logic      ret_pop;

  // Four head slots keep one pop a cycle going while a RAM read is in flight. The levels are
  // not needed, since a QP is queued at most once and each queue has room for every QP.
  /* verilator lint_off PINCONNECTEMPTY */
  nv_ram_queue #(
      .DEPTH     (NUM_QP),
      .WIDTH     (QP_AW),
      .HEAD_DEPTH(4)
  ) u_new_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(new_push),
      .push_data (in_notice_idx),
      .head_valid(new_head_valid),
      .head_pop  (new_pop),
      .head_data (new_head),
      .count     ()
  );

  nv_ram_queue #(
      .DEPTH     (NUM_QP),
      .WIDTH     (QP_AW),
      .HEAD_DEPTH(4)
  ) u_ret_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(ret_push),
      .push_data (in_ret_idx),
      .head_valid(ret_head_valid),
      .head_pop  (ret_pop),
      .head_data (ret_head),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // SELECTION
  logic turn_ret;  // returning queue has the next turn
  logic pick_ret;

  assign pick_ret  = ret_head_valid && (turn_ret || !new_head_valid);
  assign deq_valid = (new_head_valid || ret_head_valid) && disp_ok;
  assign deq_qpn   = pick_ret ? qpn_t'(ret_head) : qpn_t'(new_head);
  assign new_pop   = deq_valid && !pick_ret;
  assign ret_pop   = deq_valid && pick_ret;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_ret <= 1'b0;
    end else if (deq_valid) begin
      turn_ret <= !pick_ret;
    end
  end

`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Shadow state for the exclusivity checks
  logic [NUM_QP-1:0] in_pipeline;
  logic [NUM_QP-1:0] in_queue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_pipeline <= '0;
      in_queue    <= '0;
    end else begin
      if (ret_valid) begin
        in_pipeline[qp_index_t'(ret_qpn)] <= 1'b0;
      end
      if (deq_valid) begin
        in_pipeline[qp_index_t'(deq_qpn)] <= 1'b1;
        in_queue[qp_index_t'(deq_qpn)]    <= 1'b0;
      end
      if (ret_push) begin
        in_queue[in_ret_idx] <= 1'b1;
      end
      if (new_push) begin
        in_queue[in_notice_idx] <= 1'b1;
      end
    end
  end

  a_notice_range :
  assert property (notice_valid |-> (32'(notice_qpn) < NUM_QP));
  a_ret_range :
  assert property (ret_valid |-> (32'(ret_qpn) < NUM_QP));
  a_ret_from_pipeline :
  assert property (ret_valid |-> in_pipeline[qp_index_t'(ret_qpn)]);
  a_dispatch_exclusive :
  assert property (deq_valid |-> !in_pipeline[qp_index_t'(deq_qpn)]);
  a_ret_push_once :
  assert property (ret_push |-> !in_queue[in_ret_idx] && !in_pipeline[in_ret_idx]);
  a_new_push_once :
  assert property (new_push |-> !in_queue[in_notice_idx] && !in_pipeline[in_notice_idx]);
  a_pushes_distinct :
  assert property (ret_push && new_push |-> in_ret_idx != in_notice_idx);
  a_queued_active :
  assert property (deq_valid |-> is_active[qp_index_t'(deq_qpn)]);
  a_ret_has_new :
  assert property (in_ret_valid |-> ret_has_new == has_new_events[in_ret_idx]);
`endif

endmodule
