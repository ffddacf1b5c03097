// Proof harness of the scheduler with a five-cycle pipeline returning every QP
module nv_scheduler_formal
  import nv_pkg::*;
(
    input logic clk,
    input logic notice_valid,
    input qpn_t notice_qpn,
    input logic dispatch_last,  // last flag of the event a dispatch takes
    input logic disp_ok
);

  localparam nv_cfg_t CFG = '{
      num_qp: 4,
      num_cq: 1,
      ev_entries: 16,
      ev_reserved: 2,
      ev_cap_default: 4,
      wqe_slots: 16,
      window: 256,
      max_reads: 1,
      retx_slots: 1,
      rx_fifo_beats: 4
  };
  localparam int unsigned NUM_QP = CFG.num_qp;
  localparam int unsigned QP_AW = $clog2(NUM_QP);
  localparam int unsigned PIPE = 5;  // dispatch to return

  // Cycles with disp_ok high that a queued QP may wait for its dispatch
  localparam int unsigned BOUND = 2 * NUM_QP - 1;

  typedef logic [QP_AW-1:0] qp_index_t;

  // RESET IN THE FIRST CYCLE
  logic started = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // DUT
  logic ret_valid;
  qpn_t ret_qpn;
  logic ret_last;
  logic deq_valid;
  qpn_t deq_qpn;

  nv_scheduler #(
      .CFG(CFG)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .notice_valid(notice_valid),
      .notice_qpn  (notice_qpn),
      .ret_valid   (ret_valid),
      .ret_qpn     (ret_qpn),
      .ret_last    (ret_last),
      .disp_ok     (disp_ok),
      .deq_valid   (deq_valid),
      .deq_qpn     (deq_qpn)
  );

  always_comb begin
    assume (32'(notice_qpn) < NUM_QP);
  end

  // PIPELINE
  logic      pipe_valid[PIPE];
  qp_index_t pipe_idx  [PIPE];
  logic      pipe_last [PIPE];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < PIPE; i++) begin
        pipe_valid[i] <= 1'b0;
        pipe_idx[i]   <= '0;
        pipe_last[i]  <= 1'b0;
      end
    end else begin
      pipe_valid[0] <= deq_valid;
      pipe_idx[0]   <= qp_index_t'(deq_qpn);
      pipe_last[0]  <= dispatch_last;
      for (int i = 1; i < PIPE; i++) begin
        pipe_valid[i] <= pipe_valid[i-1];
        pipe_idx[i]   <= pipe_idx[i-1];
        pipe_last[i]  <= pipe_last[i-1];
      end
    end
  end

  assign ret_valid = pipe_valid[PIPE-1];
  assign ret_qpn   = qpn_t'(pipe_idx[PIPE-1]);
  assign ret_last  = pipe_last[PIPE-1];

  // return as seen by the scheduler's input register
  logic      ret_seen_valid;
  qp_index_t ret_seen_idx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ret_seen_valid <= 1'b0;
      ret_seen_idx   <= '0;
    end else begin
      ret_seen_valid <= ret_valid;
      ret_seen_idx   <= pipe_idx[PIPE-1];
    end
  end

  // QUEUED QPS AND THEIR WAIT
  logic            queued     [NUM_QP];
  logic      [7:0] waited     [NUM_QP];
  qp_index_t       deq_idx;
  logic            in_pipeline[NUM_QP];

  assign deq_idx = qp_index_t'(deq_qpn);

  always_comb begin
    for (int q = 0; q < NUM_QP; q++) begin
      in_pipeline[q] = 1'b0;
      for (int i = 0; i < PIPE; i++) begin
        if (pipe_valid[i] && (pipe_idx[i] == qp_index_t'(q))) begin
          in_pipeline[q] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < NUM_QP; q++) begin
        queued[q] <= 1'b0;
        waited[q] <= '0;
      end
    end else begin
      for (int q = 0; q < NUM_QP; q++) begin
        if (deq_valid && (deq_idx == qp_index_t'(q))) begin
          queued[q] <= 1'b0;
          waited[q] <= '0;
        end else if (queued[q] && disp_ok) begin
          waited[q] <= waited[q] + 1'b1;
        end
      end
      if (u_dut.ret_push) begin
        queued[u_dut.in_ret_idx] <= 1'b1;
      end
      if (u_dut.new_push) begin
        queued[u_dut.in_notice_idx] <= 1'b1;
      end
    end
  end

  // QUEUE CONTENTS
  // Every queued QP sits in exactly one slot of the two queues: a head slot,
  // the RAM word on its way to the head, or a RAM slot. These are the
  // induction invariants of the proof.
  localparam int unsigned HEAD = 4;
  localparam int unsigned SLOTS = 2 * (HEAD + 1 + NUM_QP);

  logic [ SLOTS-1:0]            slot_valid;
  logic [ SLOTS-1:0][QP_AW-1:0] slot_idx;
  logic [NUM_QP-1:0][      4:0] copies;

  for (genvar i = 0; i < HEAD; i++) begin : g_head_slot
    assign slot_valid[i] = 3'(2'(i - u_dut.u_new_queue.u_head.rd_ptr)) <
                           u_dut.u_new_queue.u_head.count;
    assign slot_idx[i] = u_dut.u_new_queue.u_head.mem[i];
    assign slot_valid[HEAD+i] = 3'(2'(i - u_dut.u_ret_queue.u_head.rd_ptr)) <
                                u_dut.u_ret_queue.u_head.count;
    assign slot_idx[HEAD+i] = u_dut.u_ret_queue.u_head.mem[i];
  end

  assign slot_valid[2*HEAD]   = u_dut.u_new_queue.read_pending;
  assign slot_idx[2*HEAD]     = u_dut.u_new_queue.ram_rdata;
  assign slot_valid[2*HEAD+1] = u_dut.u_ret_queue.read_pending;
  assign slot_idx[2*HEAD+1]   = u_dut.u_ret_queue.ram_rdata;

  for (genvar i = 0; i < NUM_QP; i++) begin : g_ram_slot
    assign slot_valid[2*HEAD+2+i] = (QP_AW + 1)'(QP_AW'(i - u_dut.u_new_queue.read_ptr)) <
                                    u_dut.u_new_queue.ram_count;
    assign slot_idx[2*HEAD+2+i] = u_dut.u_new_queue.u_ram.g_flops.mem[i];
    assign slot_valid[2*HEAD+2+NUM_QP+i] = (QP_AW + 1)'(QP_AW'(i - u_dut.u_ret_queue.read_ptr)) <
                                           u_dut.u_ret_queue.ram_count;
    assign slot_idx[2*HEAD+2+NUM_QP+i] = u_dut.u_ret_queue.u_ram.g_flops.mem[i];
  end

  logic [NUM_QP-1:0][SLOTS-1:0] holds;

  for (genvar q = 0; q < NUM_QP; q++) begin : g_copies
    for (genvar i = 0; i < SLOTS; i++) begin : g_slot
      assign holds[q][i] = slot_valid[i] && (slot_idx[i] == qp_index_t'(q));
    end

    assign copies[q] = 5'($countones(holds[q]));
  end

  // Place of each queued QP in its queue, and whether the other queue has
  // the next turn. Each dispatch cycle either moves the QP up one place or
  // hands the turn back to its queue, so waited + 2 * place + other turn
  // never grows.
  logic [NUM_QP-1:0][4:0] place;
  logic [NUM_QP-1:0]      in_ret_queue;

  always_comb begin
    for (int q = 0; q < NUM_QP; q++) begin
      place[q] = '0;
      in_ret_queue[q] = 1'b0;
      for (int i = 0; i < HEAD; i++) begin
        if (holds[q][i]) begin
          place[q] = 5'(2'(i - u_dut.u_new_queue.u_head.rd_ptr));
        end
        if (holds[q][HEAD+i]) begin
          place[q] = 5'(2'(i - u_dut.u_ret_queue.u_head.rd_ptr));
          in_ret_queue[q] = 1'b1;
        end
      end
      if (holds[q][2*HEAD]) begin
        place[q] = 5'(u_dut.u_new_queue.u_head.count);
      end
      if (holds[q][2*HEAD+1]) begin
        place[q] = 5'(u_dut.u_ret_queue.u_head.count);
        in_ret_queue[q] = 1'b1;
      end
      for (int i = 0; i < NUM_QP; i++) begin
        if (holds[q][2*HEAD+2+i]) begin
          place[q] = 5'(u_dut.u_new_queue.u_head.count) + 5'(u_dut.u_new_queue.read_pending)
                   + 5'(QP_AW'(i - u_dut.u_new_queue.read_ptr));
        end
        if (holds[q][2*HEAD+2+NUM_QP+i]) begin
          place[q] = 5'(u_dut.u_ret_queue.u_head.count) + 5'(u_dut.u_ret_queue.read_pending)
                   + 5'(QP_AW'(i - u_dut.u_ret_queue.read_ptr));
          in_ret_queue[q] = 1'b1;
        end
      end
    end
  end

  // PROPERTIES
  always @(posedge clk) begin
    if (rst_n) begin
      // a QP is never dispatched while in the pipeline
      if (deq_valid) begin
        assert (!in_pipeline[deq_idx]);
        assert (queued[deq_idx]);
        assert (disp_ok);
      end

      // a QP enters a queue once, never from the pipeline
      if (u_dut.ret_push) begin
        assert (!queued[u_dut.in_ret_idx] && !in_pipeline[u_dut.in_ret_idx]);
      end
      if (u_dut.new_push) begin
        assert (!queued[u_dut.in_notice_idx] && !in_pipeline[u_dut.in_notice_idx]);
      end
      if (u_dut.ret_push && u_dut.new_push) begin
        assert (u_dut.in_ret_idx != u_dut.in_notice_idx);
      end

      // the queues never overflow
      assert (!(u_dut.u_new_queue.ram_we && (32'(u_dut.u_new_queue.ram_count) == NUM_QP)));
      assert (!(u_dut.u_ret_queue.ram_we && (32'(u_dut.u_ret_queue.ram_count) == NUM_QP)));
      assert (!(u_dut.u_new_queue.head_push && !u_dut.u_new_queue.head_in_ready));
      assert (!(u_dut.u_ret_queue.head_push && !u_dut.u_ret_queue.head_in_ready));

      // induction invariants: queue contents, table and pointers agree
      for (int q = 0; q < NUM_QP; q++) begin
        assert (copies[q] == 5'(queued[q]));
        assert (u_dut.is_active[q] == (queued[q] || in_pipeline[q] ||
                                       (u_dut.in_ret_valid && u_dut.in_ret_idx == qp_index_t'(q))));
        assert (32'(queued[q]) + 32'(in_pipeline[q]) +
                32'(u_dut.in_ret_valid && u_dut.in_ret_idx == qp_index_t'(q)) <= 1);
        assert (!u_dut.has_new_events[q] || u_dut.is_active[q]);
      end
      for (int i = 0; i < PIPE; i++) begin
        for (int j = i + 1; j < PIPE; j++) begin
          assert (!(pipe_valid[i] && pipe_valid[j] && pipe_idx[i] == pipe_idx[j]));
        end
        if (pipe_valid[i]) assert (!(u_dut.in_ret_valid && u_dut.in_ret_idx == pipe_idx[i]));
      end
      assert (u_dut.in_ret_valid == ret_seen_valid);
      if (ret_seen_valid) assert (u_dut.in_ret_idx == ret_seen_idx);
      assert (32'(u_dut.u_new_queue.u_head.count) + 32'(u_dut.u_new_queue.read_pending) <= HEAD);
      assert (32'(u_dut.u_ret_queue.u_head.count) + 32'(u_dut.u_ret_queue.read_pending) <= HEAD);
      assert (u_dut.u_new_queue.u_head.wr_ptr ==
              2'(u_dut.u_new_queue.u_head.rd_ptr + u_dut.u_new_queue.u_head.count));
      assert (u_dut.u_ret_queue.u_head.wr_ptr ==
              2'(u_dut.u_ret_queue.u_head.rd_ptr + u_dut.u_ret_queue.u_head.count));
      assert (32'(u_dut.u_new_queue.ram_count) <= NUM_QP);
      assert (32'(u_dut.u_ret_queue.ram_count) <= NUM_QP);
      assert (u_dut.u_new_queue.write_ptr ==
              QP_AW'(u_dut.u_new_queue.read_ptr + u_dut.u_new_queue.ram_count));
      assert (u_dut.u_ret_queue.write_ptr ==
              QP_AW'(u_dut.u_ret_queue.read_ptr + u_dut.u_ret_queue.ram_count));

      // every queued QP is dispatched within the bound
`ifndef SAFETY_ONLY
      // with no more QPs than head slots the RAM rings stay empty
      if (NUM_QP <= HEAD) begin
        assert (u_dut.u_new_queue.ram_count == '0 && !u_dut.u_new_queue.read_pending);
        assert (u_dut.u_ret_queue.ram_count == '0 && !u_dut.u_ret_queue.read_pending);
      end
      for (int q = 0; q < NUM_QP; q++) begin
        if (queued[q]) begin
          assert (32'(waited[q]) + 2 * 32'(place[q]) + 32'(in_ret_queue[q] != u_dut.turn_ret)
                  <= BOUND);
        end else begin
          assert (waited[q] == '0);
        end
        assert (32'(waited[q]) <= BOUND);
      end
`endif
    end
  end

  // CONCURRENT FORM
  // The same properties as sampled assertions, for simulation runs of this harness. The
  // solver reads only the immediate form above.
`ifndef SYNTHESIS
  default clocking cb @(posedge clk);
  endclocking
  // Checks start one cycle after reset, when the harness registers hold known values.
  logic checking = 1'b0;

  always_ff @(posedge clk) begin
    checking <= rst_n;
  end

  default disable iff (!checking);

  a_dispatch_free: assert property (deq_valid |-> !in_pipeline[deq_idx] && queued[deq_idx] && disp_ok);
  a_return_once: assert property (u_dut.ret_push |->
                                  !queued[u_dut.in_ret_idx] && !in_pipeline[u_dut.in_ret_idx]);
  a_notice_once: assert property (u_dut.new_push |->
                                  !queued[u_dut.in_notice_idx] && !in_pipeline[u_dut.in_notice_idx]);
  a_same_cycle: assert property (u_dut.ret_push && u_dut.new_push |->
                                 u_dut.in_ret_idx != u_dut.in_notice_idx);
  a_new_ring: assert property (!(u_dut.u_new_queue.ram_we && (32'(u_dut.u_new_queue.ram_count) == NUM_QP)));
  a_ret_ring: assert property (!(u_dut.u_ret_queue.ram_we && (32'(u_dut.u_ret_queue.ram_count) == NUM_QP)));
  a_new_head: assert property (!(u_dut.u_new_queue.head_push && !u_dut.u_new_queue.head_in_ready));
  a_ret_head: assert property (!(u_dut.u_ret_queue.head_push && !u_dut.u_ret_queue.head_in_ready));
  a_return_seen: assert property (u_dut.in_ret_valid == ret_seen_valid &&
                                  (!ret_seen_valid || u_dut.in_ret_idx == ret_seen_idx));

  for (genvar q = 0; q < NUM_QP; q++) begin : g_qp_sva
    a_one_copy: assert property (copies[q] == 5'(queued[q]));
    a_active: assert property (u_dut.is_active[q] == (queued[q] || in_pipeline[q] ||
                               (u_dut.in_ret_valid && u_dut.in_ret_idx == qp_index_t'(q))));
    a_one_place: assert property (32'(queued[q]) + 32'(in_pipeline[q]) +
                                  32'(u_dut.in_ret_valid && u_dut.in_ret_idx == qp_index_t'(q)) <= 1);
    a_new_events: assert property (!u_dut.has_new_events[q] || u_dut.is_active[q]);
`ifndef SAFETY_ONLY
    a_bound: assert property (queued[q] |->
                              32'(waited[q]) + 2 * 32'(place[q]) + 32'(in_ret_queue[q] != u_dut.turn_ret)
                              <= BOUND);
    a_wait: assert property (32'(waited[q]) <= BOUND);
`endif
  end

  for (genvar i = 0; i < PIPE; i++) begin : g_pipe_sva
    for (genvar j = i + 1; j < PIPE; j++) begin : g_other
      a_unique: assert property (!(pipe_valid[i] && pipe_valid[j] && pipe_idx[i] == pipe_idx[j]));
    end
    a_not_returning: assert property (pipe_valid[i] |->
                                      !(u_dut.in_ret_valid && u_dut.in_ret_idx == pipe_idx[i]));
  end

  c_same_cycle: cover property (u_dut.in_notice_valid && u_dut.in_ret_valid &&
                                u_dut.in_notice_idx == u_dut.in_ret_idx);
`endif

endmodule
