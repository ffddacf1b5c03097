// Protocol pipeline: four stages over the per-QP transport context
module nv_pipeline
  import nv_pkg::*;
  import nv_pipeline_pkg::*;
#(
    parameter nv_cfg_t CFG = NV_CFG_DEFAULT,
    parameter type csr_t = nv_csr_cfg_t,
    parameter type ev_t = nv_deq_event_t,
    parameter type instr_t = nv_gen_instr_t,
    parameter type tmr_cmd_t = nv_tmr_cmd_t,
    parameter type cq_req_t = nv_cq_req_t,
    localparam int unsigned QP_AW = (CFG.num_qp > 1) ? $clog2(CFG.num_qp) : 1
) (
    input  logic        clk,
    input  logic        rst_n,
    input  csr_t        csr,
    output logic        init_done,
    input  logic        ev_valid,
    input  ev_t         ev,
    output logic        ret_valid,
    output qpn_t        ret_qpn,
    output logic        ret_last,
    output logic        disp_ok,
    output logic        txn_rd_valid,
    output qpn_t        txn_rd_qpn,
    input  psn_t        txn_rd_psn,
    output qpn_t        held_qpn,
    input  logic        held,
    output logic        gen_instr_valid,
    input  logic        gen_instr_ready,
    output instr_t      gen_instr,
    output logic        tmr_cmd_valid,
    input  logic        tmr_cmd_ready,
    output tmr_cmd_t    tmr_cmd,
    output logic        cq_req_valid,
    input  logic        cq_req_ready,
    output cq_req_t     cq_req,
    input  logic        confirm_done_valid,
    input  nv_confirm_t confirm_done,
    output nv_cnt_vec_t cnt_inc
);

  // Events that can lie between the dispatch decision and their FIFO push: the
  // dispatch register, two cycles of event read and four stages, with one spare.
  localparam int unsigned DISP_SLACK = 8;
  localparam int unsigned FIFO_DEPTH = 16;
  localparam int unsigned FIFO_CW = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned CQ_DEPTH = CQ_REQ_DEPTH;
  localparam int unsigned CQ_CW = $clog2(CQ_DEPTH + 1);

  // A send-done waits only for a payload read of its own QP, so no more of them wait than
  // reads are in flight. Those alone must never close dispatch.
  if (CQ_DEPTH - DISP_SLACK <= CFG.max_reads + CFG.retx_slots) begin : g_cq_depth_check
    $error(
        "completion buffer of %0d entries closes dispatch at %0d waiting send-dones",
        CQ_DEPTH,
        CQ_DEPTH - DISP_SLACK
    );
  end

  // CONTEXT SWEEP
  logic             sweep_busy;
  logic [QP_AW-1:0] sweep_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_busy <= 1'b1;
      sweep_addr <= '0;
      init_done  <= 1'b0;
    end else if (sweep_busy) begin
      sweep_addr <= sweep_addr + 1'b1;
      if (sweep_addr == QP_AW'(CFG.num_qp - 1)) begin
        sweep_busy <= 1'b0;
        init_done  <= 1'b1;
      end
    end
  end

  // CONTEXT RAM
  logic             ram_we;
  logic [QP_AW-1:0] ram_waddr;
  logic [CTX_W-1:0] ram_wdata;
  logic [QP_AW-1:0] ram_raddr;
  logic [CTX_W-1:0] ram_rdata;

  nv_ram_1r1w #(
      .DEPTH(CFG.num_qp),
      .WIDTH(CTX_W)
  ) u_ctx_ram (
      .clk  (clk),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata),
      .re   (ev_valid),
      .raddr(ram_raddr),
      .rdata(ram_rdata)
  );

  // S1: CONTEXT AND TX_NEXT READS
  logic      s2_valid;
  nv_event_t s2_ev;
  logic      s2_last;

  assign ram_raddr    = ev.ev.qpn[QP_AW-1:0];
  assign txn_rd_valid = ev_valid;
  assign txn_rd_qpn   = ev.ev.qpn;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= ev_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (ev_valid) begin
      s2_ev   <= ev.ev;
      s2_last <= ev.last;
    end
  end

  // S2: DECIDE
  logic      s3_valid;
  nv_pp_s3_t s3;

  nv_pipeline_s2 #(
      .CFG    (CFG),
      .event_t(nv_event_t)
  ) u_s2 (
      .clk         (clk),
      .rst_n       (rst_n),
      .timeout_base(csr.timeout_base),
      .retry_limit (csr.retry_limit),
      .ack_coalesce(csr.ack_coalesce),
      .in_valid    (s2_valid),
      .in_ev       (s2_ev),
      .in_last     (s2_last),
      .ctx         (nv_pp_ctx_t'(ram_rdata)),
      .txn_psn     (txn_rd_psn),
      .out_valid   (s3_valid),
      .out         (s3)
  );

  // S3: RESEND SELECTION AND COMPLETION WALK
  logic      s4_valid;
  nv_pp_s4_t s4;

  // The generator answers for the QP in S3 one cycle later, from registers on both sides.
  assign held_qpn = s3.qpn;

  nv_pipeline_s3 #(
      .CFG(CFG)
  ) u_s3 (
      .clk       (clk),
      .rst_n     (rst_n),
      .dup_thresh(csr.dup_thresh),
      .in_valid  (s3_valid),
      .in        (s3),
      .out_valid (s4_valid),
      .out       (s4)
  );

  // S4: RECOVERY ROUND AND HELD DATA
  logic                    withhold;
  logic                    resend_any;
  logic       [SB_LOG-1:0] resend_top;
  nv_pp_ctx_t              ctx_out;

  assign withhold   = s4.held.act && held;
  assign resend_any = (s4.gi.op == GI_UPDATE) && (s4.gi.mask != '0) && !withhold;
  assign resend_top = highest_set(s4.gi.mask);

  // Resends drawn by an ACK leave during the timer period that is running, so the next
  // expiry must find them sent before the timeout can act.
  always_comb begin
    ctx_out = s4.ctx;
    if (resend_any) begin
      ctx_out.rec_valid = 1'b1;
      ctx_out.rec_psn   = s4.ctx.snd_una + PSN_W'(resend_top);
    end
    if ((resend_any && s4.gi.on_resend) || (s4.held.quiet && held)) begin
      ctx_out.tx_quiet = 1'b0;
    end

    // Held data turns the timeout into a restart
    if (withhold) begin
      ctx_out.state       = QP_READY;
      ctx_out.timer_on    = 1'b1;
      ctx_out.tx_quiet    = 1'b0;
      ctx_out.retries     = s4.held.kept.retries;
      ctx_out.stalls      = s4.held.kept.stalls;
      ctx_out.rto         = s4.held.kept.rto;
      ctx_out.rec_valid   = s4.held.kept.rec_valid;
      ctx_out.burst_valid = s4.held.kept.burst_valid;
      ctx_out.burst_psn   = s4.held.kept.burst_psn;
    end
  end

  // S4: CONTEXT WRITE
  assign ram_we    = sweep_busy || (s4_valid && s4.ctx_we);
  assign ram_waddr = sweep_busy ? sweep_addr : s4.qpn[QP_AW-1:0];
  assign ram_wdata = sweep_busy ? '0 : CTX_W'(ctx_out);

  // S4: RETURN TO THE SCHEDULER
  assign ret_valid = s4_valid;
  assign ret_qpn   = s4.qpn;
  assign ret_last  = s4.last;

  // S4: OUTPUT ENTRIES
  logic     gi_push;
  logic     tc_push;
  logic     cr_push;
  logic     confirm;
  instr_t   gi_entry;
  tmr_cmd_t tc_entry;
  cq_req_t  cr_entry;
  cq_tag_t  cr_tag;

  assign gi_push = s4_valid && !withhold && (s4.gi.valid || (s4.gi.on_resend && resend_any));
  assign tc_push = s4_valid && s4.tc.valid;
  assign cr_push = s4_valid && s4.cr.valid && !withhold;
  assign confirm = cr_push && (s4.cr.kind == CR_SEND_DONE);

  always_comb begin
    gi_entry             = '0;
    gi_entry.op          = confirm ? GI_CONFIRM : s4.gi.op;
    gi_entry.qpn         = s4.qpn;
    gi_entry.psn_a       = s4.gi.psn_a;
    gi_entry.psn_b       = (s4.gi.op == GI_ACK) ? s4.ctx.rcv_high : s4.ctx.snd_nxt;
    gi_entry.psn_c       = s4.ctx.snd_una;
    gi_entry.mask        = s4.gi.mask;
    gi_entry.msn         = s4.gi.msn;
    gi_entry.slot        = s4.gi.slot;
    gi_entry.mtu_log     = s4.ctx.mtu_log;
    gi_entry.tag         = confirm ? cr_tag : '0;

    tc_entry             = '0;
    tc_entry.op          = withhold ? TC_START : s4.tc.op;
    tc_entry.qpn         = s4.qpn;
    tc_entry.gen         = s4.ctx.gen;
    tc_entry.delay       = ctx_out.rto;

    cr_entry             = '0;
    cr_entry.kind        = s4.cr.kind;
    cr_entry.qpn         = s4.qpn;
    cr_entry.upto_idx    = s4.ctx.sq_una;
    cr_entry.lenerr_mask = s4.cr.lenerr_mask;
    cr_entry.status      = s4.cr.status;
  end

  // OUTPUT FIFOS
  logic               gi_in_ready;
  logic               tc_in_ready;
  logic [FIFO_CW-1:0] gi_count;
  logic [FIFO_CW-1:0] tc_count;
  logic [  CQ_CW-1:0] cr_count;

  nv_fifo #(
      .T    (instr_t),
      .DEPTH(FIFO_DEPTH)
  ) u_gen_instr_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (gi_push),
      .in_ready (gi_in_ready),
      .in_data  (gi_entry),
      .out_valid(gen_instr_valid),
      .out_ready(gen_instr_ready),
      .out_data (gen_instr),
      .count    (gi_count)
  );

  nv_fifo #(
      .T    (tmr_cmd_t),
      .DEPTH(FIFO_DEPTH)
  ) u_tmr_cmd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tc_push),
      .in_ready (tc_in_ready),
      .in_data  (tc_entry),
      .out_valid(tmr_cmd_valid),
      .out_ready(tmr_cmd_ready),
      .out_data (tmr_cmd),
      .count    (tc_count)
  );

  // COMPLETION REQUEST BUFFER
  nv_pipeline_cq #(
      .DEPTH(CQ_DEPTH)
  ) u_cq (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (cr_push),
      .in_req       (cr_entry),
      .in_tag       (cr_tag),
      .confirm_valid(confirm_done_valid),
      .confirm      (confirm_done),
      .out_valid    (cq_req_valid),
      .out_ready    (cq_req_ready),
      .out_req      (cq_req),
      .count        (cr_count)
  );

  // DISPATCH PERMISSION
  localparam logic [FIFO_CW-1:0] COUNT_LIMIT = FIFO_CW'(FIFO_DEPTH - DISP_SLACK);
  localparam logic [CQ_CW-1:0] CQ_COUNT_LIMIT = CQ_CW'(CQ_DEPTH - DISP_SLACK);

  assign disp_ok = init_done && (gi_count <= COUNT_LIMIT) && (tc_count <= COUNT_LIMIT)
      && (cr_count <= CQ_COUNT_LIMIT);

  // COUNTERS
  // The pulses are registered, because they depend on the generator's held answer and would
  // otherwise carry it into the host interface's counters in the same cycle.
  nv_cnt_vec_t cnt_next;

  always_comb begin
    cnt_next                       = '0;
    cnt_next[CNT_PP_EVENTS]        = s4_valid;
    cnt_next[CNT_PP_ACK_IGNORED]   = s4_valid && s4.cnt.ack_ignored;
    cnt_next[CNT_PP_STALE_TIMEOUT] = s4_valid && s4.cnt.stale_timeout;
    cnt_next[CNT_PP_NOT_READY]     = s4_valid && s4.cnt.not_ready;
    cnt_next[CNT_PP_TIMEOUTS]      = s4_valid && s4.cnt.timeout && !withhold;
    cnt_next[CNT_PP_RETX_REQ]      = gi_push && ((s4.gi.op == GI_PROBE) || resend_any);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_inc <= '0;
    end else begin
      cnt_inc <= cnt_next;
    end
  end

  // UNUSED INPUTS
  // QPN bits above the RAM address are unused when num_qp is below 4,096.
  logic unused_csr;
  logic unused_qpn;

  assign unused_csr = ^{csr.local_mac, csr.gw_mac, csr.local_ip, csr.udp_port, csr.timer_div,
                        csr.qp_cap};
  assign unused_qpn = ^{ev.ev.qpn, s4.qpn};

`ifndef SYNTHESIS
  a_ev_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) ev_valid |-> init_done);
  a_ev_qpn_range :
  assert property (@(posedge clk) disable iff (!rst_n) ev_valid |-> 32'(ev.ev.qpn) < CFG.num_qp);
  a_qp_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    ev_valid |-> !(s2_valid && s2_ev.qpn == ev.ev.qpn) && !(s3_valid && s3.qpn == ev.ev.qpn)
                 && !(s4_valid && s4.qpn == ev.ev.qpn));
  a_sweep_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    sweep_busy |-> !s2_valid && !s3_valid && !s4_valid);
  a_gi_room :
  assert property (@(posedge clk) disable iff (!rst_n) gi_push |-> gi_in_ready);
  a_tc_room :
  assert property (@(posedge clk) disable iff (!rst_n) tc_push |-> tc_in_ready);
  a_gi_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    gen_instr_valid && !gen_instr_ready |=> gen_instr_valid && $stable(
      gen_instr
  ));
  a_tc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    tmr_cmd_valid && !tmr_cmd_ready |=> tmr_cmd_valid && $stable(
      tmr_cmd
  ));
  a_cr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    cq_req_valid && !cq_req_ready |=> cq_req_valid && $stable(
      cq_req
  ));
  a_start_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
    tc_push && tc_entry.op == TC_START |-> tc_entry.delay != '0);
  a_confirm_with_send_done :
  assert property (@(posedge clk) disable iff (!rst_n) confirm |-> gi_push);
  a_round_from_resend :
  assert property (@(posedge clk) disable iff (!rst_n) s4_valid && resend_any |-> gi_push);
`endif

endmodule
