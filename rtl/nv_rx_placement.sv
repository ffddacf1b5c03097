// Receive placement: receive state, payload writes and receive completions
module nv_rx_placement
  import nv_pkg::*;
  import nv_rx_placement_pkg::*;
#(
    parameter nv_cfg_t CFG = NV_CFG_DEFAULT,
    parameter type pkt_t = nv_rx_pkt_t,
    parameter type beat_t = nv_rx_beat_t,
    parameter type rcv_init_t = nv_rcv_init_t,
    parameter type rq_fill_t = nv_rq_fill_t,
    parameter type rx_event_t = nv_rx_event_t,
    parameter type rcq_req_t = nv_rcq_req_t,
    parameter type axi_a_t = nv_axi_a_t,
    parameter type axi_w_t = nv_axi_w_t,
    parameter type axi_b_t = nv_axi_b_t
) (
    input  logic        clk,
    input  logic        rst_n,
    // No register setting reaches placement.
    /* verilator lint_off UNUSEDSIGNAL */
    input  nv_csr_cfg_t csr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        init_done,

    // Data packets from the parser
    input  logic  pkt_valid,
    output logic  pkt_ready,
    input  pkt_t  pkt,
    input  logic  beat_valid,
    output logic  beat_ready,
    input  beat_t beat,

    // Host interface writes
    input logic      rcv_init_valid,
    input rcv_init_t rcv_init,
    input logic      rq_fill_valid,
    input rq_fill_t  rq_fill,

    // Events
    output logic      rx_ev_valid,
    input  logic      rx_ev_ready,
    output rx_event_t rx_ev,

    // Receive completions
    output logic     rcq_req_valid,
    input  logic     rcq_req_ready,
    output rcq_req_t rcq_req,

    // AXI4 write master, ID 0
    output logic   aw_valid,
    input  logic   aw_ready,
    output axi_a_t aw,
    output logic   w_valid,
    input  logic   w_ready,
    output axi_w_t w,
    input  logic   b_valid,
    output logic   b_ready,
    input  axi_b_t b,

    input  logic        fence_req,
    output logic        fence_done,
    output nv_cnt_vec_t cnt_inc
);

  localparam int unsigned QA = (CFG.num_qp > 1) ? $clog2(CFG.num_qp) : 1;
  localparam int unsigned EV_DEPTH = 16;
  localparam int unsigned WORK_DEPTH = 16;
  localparam int unsigned TRACK_DEPTH = 512;
  localparam int unsigned CPL_SLOTS = 128;
  localparam int unsigned EV_CW = $clog2(EV_DEPTH + 2);
  localparam int unsigned WORK_CW = $clog2(WORK_DEPTH + 2);
  localparam int unsigned CPL_CW = $clog2(CPL_SLOTS + 1);
  localparam int unsigned FENCE_W = 12;

  if (CFG.window != WIN) begin : g_window_check
    $error("placement keeps a %0d-bit receive bitmap, CFG.window is %0d", WIN, CFG.window);
  end
  if (CFG.wqe_slots != SLOTS) begin : g_slots_check
    $error("placement keeps %0d RQ slots a QP, CFG.wqe_slots is %0d", SLOTS, CFG.wqe_slots);
  end

  // FRONT
  logic                  op_valid;
  pl_op_t                op;
  logic                  replay;
  pl_op_t                replay_op;
  pl_op_t                replay_next;
  logic                  op_exit;
  logic    [  SLOTS-1:0] rqc_we;
  logic    [     QA-1:0] rqc_waddr;
  pl_rqc_t               rqc_wdata;
  logic    [  EV_CW-1:0] ev_count;
  logic    [WORK_CW-1:0] work_count;
  logic                  epoch;
  logic                  sweep_done;
  logic                  front_idle;
  logic                  issue_op;

  nv_rx_placement_front #(
      .CFG       (CFG),
      .pkt_t     (pkt_t),
      .rcv_init_t(rcv_init_t),
      .rq_fill_t (rq_fill_t),
      .EV_DEPTH  (EV_DEPTH),
      .WORK_DEPTH(WORK_DEPTH)
  ) u_front (
      .clk           (clk),
      .rst_n         (rst_n),
      .pkt_valid     (pkt_valid),
      .pkt_ready     (pkt_ready),
      .pkt           (pkt),
      .rcv_init_valid(rcv_init_valid),
      .rcv_init      (rcv_init),
      .rq_fill_valid (rq_fill_valid),
      .rq_fill       (rq_fill),
      .rqc_we        (rqc_we),
      .rqc_waddr     (rqc_waddr),
      .rqc_wdata     (rqc_wdata),
      .op_valid      (op_valid),
      .op            (op),
      .replay        (replay),
      .replay_op     (replay_op),
      .replay_next   (replay_next),
      .op_exit       (op_exit),
      .ev_count      (ev_count),
      .work_count    (work_count),
      .epoch         (epoch),
      .init_done     (init_done),
      .issue         (issue_op),
      .sweep_done    (sweep_done),
      .idle          (front_idle)
  );

  // RECEIVE STATE
  logic                        conf_re;
  qpn_t                        conf_raddr;
  pl_conf_t                    conf_rdata;
  logic                        data_valid;
  pl_rx_data_t                 data;
  logic                        work_in_valid;
  pl_work_t                    work_in;
  logic                        ack_we;
  logic        [       QA-1:0] ack_waddr;
  pl_ack_t                     ack;
  logic                        len_we;
  logic        [QA+SLOT_W-1:0] len_waddr;
  len_t                        len_wdata;
  logic                        init_valid;
  qpn_t                        init_qpn;
  logic                        retire_valid;
  logic                        retire_epoch;

  nv_cnt_vec_t                 state_cnt;

  nv_rx_placement_state #(
      .CFG(CFG)
  ) u_state (
      .clk         (clk),
      .rst_n       (rst_n),
      .op_valid    (op_valid),
      .op          (op),
      .replay      (replay),
      .replay_op   (replay_op),
      .replay_next (replay_next),
      .op_exit     (op_exit),
      .rqc_we      (rqc_we),
      .rqc_waddr   (rqc_waddr),
      .rqc_wdata   (rqc_wdata),
      .conf_re     (conf_re),
      .conf_raddr  (conf_raddr),
      .conf_rdata  (conf_rdata),
      .ev_valid    (data_valid),
      .ev          (data),
      .work_valid  (work_in_valid),
      .work        (work_in),
      .ack_we      (ack_we),
      .ack_waddr   (ack_waddr),
      .ack         (ack),
      .len_we      (len_we),
      .len_waddr   (len_waddr),
      .len_wdata   (len_wdata),
      .init_valid  (init_valid),
      .init_qpn    (init_qpn),
      .retire_valid(retire_valid),
      .retire_epoch(retire_epoch),
      .cnt_inc     (state_cnt)
  );

  // Write error responses count with the host interface's AXI errors
  always_comb begin
    cnt_inc                   = state_cnt;
    cnt_inc[CNT_HI_AXI_ERROR] = b_valid && b_ready && (b.resp != AXI_OKAY);
  end

  // WORK QUEUE
  logic     work_in_ready;
  logic     work_valid;
  logic     work_ready;
  pl_work_t work;

  nv_ram_fifo #(
      .T    (pl_work_t),
      .DEPTH(WORK_DEPTH)
  ) u_work_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (work_in_valid),
      .in_ready (work_in_ready),
      .in_data  (work_in),
      .out_valid(work_valid),
      .out_ready(work_ready),
      .out_data (work),
      .count    (work_count)
  );

  // WRITE BURSTS
  logic      trk_valid;
  logic      trk_ready;
  pl_track_t trk;
  logic      align_valid;
  logic      align_ready;
  pl_align_t align;
  logic      align_cmd_valid;
  logic      align_cmd_ready;
  pl_align_t align_cmd;
  logic      done_valid;
  logic      done_epoch;

  nv_rx_placement_write #(
      .axi_a_t(axi_a_t)
  ) u_write (
      .clk        (clk),
      .rst_n      (rst_n),
      .work_valid (work_valid),
      .work_ready (work_ready),
      .work       (work),
      .trk_valid  (trk_valid),
      .trk_ready  (trk_ready),
      .trk        (trk),
      .align_valid(align_valid),
      .align_ready(align_ready),
      .align      (align),
      .aw_valid   (aw_valid),
      .aw_ready   (aw_ready),
      .aw         (aw),
      .done_valid (done_valid),
      .done_epoch (done_epoch)
  );

  // Room is taken from in_ready, so the level is not needed.
  /* verilator lint_off PINCONNECTEMPTY */
  nv_fifo #(
      .T    (pl_align_t),
      .DEPTH(4)
  ) u_align_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (align_valid),
      .in_ready (align_ready),
      .in_data  (align),
      .out_valid(align_cmd_valid),
      .out_ready(align_cmd_ready),
      .out_data (align_cmd),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  nv_rx_placement_align #(
      .beat_t (beat_t),
      .axi_w_t(axi_w_t)
  ) u_align (
      .clk       (clk),
      .rst_n     (rst_n),
      .cmd_valid (align_cmd_valid),
      .cmd_ready (align_cmd_ready),
      .cmd       (align_cmd),
      .beat_valid(beat_valid),
      .beat_ready(beat_ready),
      .beat      (beat),
      .w_valid   (w_valid),
      .w_ready   (w_ready),
      .w         (w)
  );

  // TRACKING AND COMPLETIONS
  logic              cpl_ev_valid;
  qpn_t              cpl_ev_qpn;
  msn_t              cpl_ev_conf;
  logic [CPL_CW-1:0] cpl_used;
  qpn_t              cpl_probe_qpn;
  logic              cpl_probe_hit;
  logic              pop_valid;
  logic              pop_epoch;
  logic              issue_valid;
  logic              issue_epoch;
  logic              rcq_done_valid;
  logic              rcq_done_epoch;
  logic              track_busy;

  nv_rx_placement_track #(
      .CFG        (CFG),
      .rcq_req_t  (rcq_req_t),
      .axi_b_t    (axi_b_t),
      .TRACK_DEPTH(TRACK_DEPTH),
      .CPL_SLOTS  (CPL_SLOTS)
  ) u_track (
      .clk           (clk),
      .rst_n         (rst_n),
      .trk_valid     (trk_valid),
      .trk_ready     (trk_ready),
      .trk           (trk),
      .b_valid       (b_valid),
      .b_ready       (b_ready),
      .b             (b),
      .init_valid    (init_valid),
      .init_qpn      (init_qpn),
      .len_we        (len_we),
      .len_waddr     (len_waddr),
      .len_wdata     (len_wdata),
      .conf_re       (conf_re),
      .conf_raddr    (conf_raddr),
      .conf_rdata    (conf_rdata),
      .rcq_req_valid (rcq_req_valid),
      .rcq_req_ready (rcq_req_ready),
      .rcq_req       (rcq_req),
      .cpl_ev_valid  (cpl_ev_valid),
      .cpl_ev_qpn    (cpl_ev_qpn),
      .cpl_ev_conf   (cpl_ev_conf),
      .cpl_ev_used   (cpl_used),
      .cpl_probe_qpn (cpl_probe_qpn),
      .cpl_probe_hit (cpl_probe_hit),
      .pop_valid     (pop_valid),
      .pop_epoch     (pop_epoch),
      .issue_valid   (issue_valid),
      .issue_epoch   (issue_epoch),
      .rcq_done_valid(rcq_done_valid),
      .rcq_done_epoch(rcq_done_epoch),
      .busy          (track_busy)
  );

  // EVENTS
  nv_rx_placement_event #(
      .CFG       (CFG),
      .rx_event_t(rx_event_t),
      .EV_DEPTH  (EV_DEPTH),
      .CPL_SLOTS (CPL_SLOTS)
  ) u_event (
      .clk        (clk),
      .rst_n      (rst_n),
      .data_valid (data_valid),
      .data       (data),
      .data_count (ev_count),
      .ack_we     (ack_we),
      .ack_waddr  (ack_waddr),
      .ack        (ack),
      .cpl_valid  (cpl_ev_valid),
      .cpl_qpn    (cpl_ev_qpn),
      .cpl_conf   (cpl_ev_conf),
      .cpl_used   (cpl_used),
      .probe_qpn  (cpl_probe_qpn),
      .probe_hit  (cpl_probe_hit),
      .rx_ev_valid(rx_ev_valid),
      .rx_ev_ready(rx_ev_ready),
      .rx_ev      (rx_ev)
  );

  // FENCE
  // Everything carries the epoch it entered in. A count per epoch follows it
  // from the front through the work queue and the tracking FIFO to the
  // completion request taken by the host interface.
  logic [1:0][FENCE_W-1:0] outstanding;
  logic [1:0][        2:0] rise;
  logic [1:0][        2:0] fall;
  logic                    fence_busy;
  logic                    fence_again;
  logic                    old_clear;
  logic                    trk_push;
  logic                    track_issue;
  logic                    track_issue_epoch;
  logic                    track_pop;
  logic                    track_pop_epoch;
  logic                    track_done;
  logic                    track_done_epoch;

  assign trk_push  = trk_valid && trk_ready;
  assign old_clear = (outstanding[!epoch] == '0);

  // Counts from the tracking FIFO and the completion queue are taken a cycle
  // late, which keeps the head's decision off the counter adders. The count can
  // only run high then: a completion request is issued while its entry is
  // still counted, and the two are delayed alike when the entry leaves.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_issue <= 1'b0;
      track_pop   <= 1'b0;
      track_done  <= 1'b0;
    end else begin
      track_issue <= issue_valid;
      track_pop   <= pop_valid;
      track_done  <= rcq_done_valid;
    end
  end

  always_ff @(posedge clk) begin
    track_issue_epoch <= issue_epoch;
    track_pop_epoch   <= pop_epoch;
    track_done_epoch  <= rcq_done_epoch;
  end

  always_comb begin
    for (int e = 0; e < 2; e++) begin
      rise[e] = 3'(issue_op && (epoch == 1'(e)))
              + 3'(trk_push && (trk.epoch == 1'(e)))
              + 3'(track_issue && (track_issue_epoch == 1'(e)));
      fall[e] = 3'(retire_valid && (retire_epoch == 1'(e)))
              + 3'(done_valid && (done_epoch == 1'(e)))
              + 3'(track_pop && (track_pop_epoch == 1'(e)))
              + 3'(track_done && (track_done_epoch == 1'(e)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
      epoch       <= 1'b0;
      fence_busy  <= 1'b0;
      fence_again <= 1'b0;
    end else begin
      for (int e = 0; e < 2; e++) begin
        outstanding[e] <= outstanding[e] + FENCE_W'(rise[e]) - FENCE_W'(fall[e]);
      end
      // A pulse during a fence starts another epoch once the current one drains.
      if (fence_busy && old_clear) begin
        if (fence_again || fence_req) begin
          epoch       <= !epoch;
          fence_again <= 1'b0;
        end else begin
          fence_busy <= 1'b0;
        end
      end else if (fence_req) begin
        if (fence_busy) begin
          fence_again <= 1'b1;
        end else begin
          epoch      <= !epoch;
          fence_busy <= 1'b1;
        end
      end
    end
  end

  assign fence_done = !fence_busy;

  // INIT DONE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done <= 1'b0;
    end else if (sweep_done && front_idle && !track_busy && !init_valid) begin
      init_done <= 1'b1;
    end
  end

`ifndef SYNTHESIS
  a_work_room :
  assert property (@(posedge clk) disable iff (!rst_n) work_in_valid |-> work_in_ready);
  a_b_ready :
  assert property (@(posedge clk) disable iff (!rst_n) b_ready);
  a_fence_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    outstanding[0] < FENCE_W'(1024) && outstanding[1] < FENCE_W'(1024));
  a_no_pkt_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !pkt_ready);
  a_fence_low :
  assert property (@(posedge clk) disable iff (!rst_n) fence_req |=> !fence_done);
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) w_valid && !w_ready |=> w_valid && $stable(
      w
  ));
`endif

endmodule
