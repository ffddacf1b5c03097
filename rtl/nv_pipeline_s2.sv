// Protocol pipeline stage 2: decide the event against the QP context
module nv_pipeline_s2
  import nv_pkg::*;
  import nv_pipeline_pkg::*;
#(
    parameter nv_cfg_t CFG = NV_CFG_DEFAULT,
    parameter type event_t = nv_event_t
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  tick_t                      timeout_base,
    input  logic       [          3:0] retry_limit,
    input  logic       [ACK_CNT_W-1:0] ack_coalesce,
    input  logic                       in_valid,
    input  event_t                     in_ev,
    input  logic                       in_last,
    input  nv_pp_ctx_t                 ctx,
    input  psn_t                       txn_psn,
    output logic                       out_valid,
    output nv_pp_s3_t                  out
);

  localparam psn_t WINDOW = PSN_W'(CFG.window);
  localparam len_t MAX_LEN = MAX_MSG_LEN;

  function automatic off_t cap_offset(input psn_t gap);
    return (gap >= PSN_W'(SB_W)) ? off_t'(SB_W) : gap[OFF_W-1:0];
  endfunction

  // EVENT BODIES
  nv_ev_rx_data_t     rx_data;
  nv_ev_rx_complete_t rx_complete;
  nv_ev_rx_ack_t      rx_ack;
  nv_ev_send_wqe_t    send_wqe;
  nv_ev_timeout_t     timeout;
  nv_ev_qp_cmd_t      qp_cmd;

  assign rx_data     = in_ev.body.rx_data;
  assign rx_complete = in_ev.body.rx_complete;
  assign rx_ack      = in_ev.body.rx_ack;
  assign send_wqe    = in_ev.body.send_wqe;
  assign timeout     = in_ev.body.timeout;
  assign qp_cmd      = in_ev.body.qp_cmd;

  logic ready;
  gen_t gen_next;
  psn_t flight;

  assign ready    = (ctx.state == QP_READY);
  assign gen_next = ctx.gen + 1'b1;
  assign flight   = ctx.snd_nxt - ctx.snd_una;

  // ACK RANGE AND GRANT
  psn_t ack_advance;
  psn_t ack_end_gap;
  psn_t ack_limit;
  psn_t ack_flight_next;
  logic ack_in_range;
  logic ack_moved;

  assign ack_advance     = rx_ack.cum_psn - ctx.snd_una;
  assign ack_in_range    = (ack_advance <= flight);
  assign ack_moved       = (ack_advance != '0);
  assign ack_end_gap     = ctx.snd_end - rx_ack.cum_psn;
  assign ack_limit       = (ack_end_gap <= WINDOW) ? ctx.snd_end : rx_ack.cum_psn + WINDOW;
  assign ack_flight_next = (ack_end_gap <= WINDOW) ? ack_end_gap : WINDOW;

  // SCOREBOARD SHIFT AND SACK MERGE
  sack_t ack_shifted;
  sack_t ack_scoreboard;

  assign ack_shifted    = (ack_advance >= PSN_W'(SB_W)) ? '0 :
      (ctx.scoreboard >> ack_advance[SB_LOG-1:0]);
  // Bit 0 is cleared because the cumulative PSN itself has not arrived, even
  // where an earlier SACK from an inconsistent peer claimed it.
  assign ack_scoreboard = (ack_shifted | {rx_ack.sack[SB_W-2:0], 1'b0}) & ~sack_t'(1);

  // RECOVERY WINDOWS AFTER THE ACK
  psn_t rec_gap;
  psn_t burst_gap;
  logic rec_open;
  logic burst_open;

  psn_t high_gap;
  off_t high_off;

  assign rec_gap    = ctx.rec_psn - rx_ack.cum_psn;
  assign burst_gap  = ctx.burst_psn - rx_ack.cum_psn;
  assign high_gap   = rx_ack.high_psn - rx_ack.cum_psn;
  assign high_off   = psn_lt(rx_ack.high_psn, rx_ack.cum_psn) ? '0 : cap_offset(high_gap);
  assign rec_open   = ctx.rec_valid && !psn_lt(ctx.rec_psn, rx_ack.cum_psn);
  assign burst_open = ctx.burst_valid && psn_lt(rx_ack.cum_psn, ctx.burst_psn);

  // CONFIRMED COUNT
  msn_t conf_count;
  msn_t conf_pending;
  msn_t msn_una_next;
  logic conf_moved;
  logic unconf_after;
  logic progress;

  assign conf_count   = rx_ack.conf_msn - ctx.msn_una;
  assign conf_pending = ctx.msn_next - ctx.msn_una;
  assign conf_moved   = (conf_count <= conf_pending) && (conf_count != '0);
  assign msn_una_next = conf_moved ? rx_ack.conf_msn : ctx.msn_una;
  assign unconf_after = (msn_una_next != ctx.msn_next);
  assign progress     = ack_moved || conf_moved;

  // SEND STATE AT A TIMER START
  // Every granted PSN is issued, and the ACK grants nothing new. Returned data that the
  // generator still holds is checked in S4.
  logic issued_all;
  logic ack_quiet;

  assign issued_all = (txn_psn == ctx.snd_nxt);
  assign ack_quiet  = issued_all && (ack_limit == ctx.snd_nxt);

  // LENERR WALK PREFIX COUNTS
  // Entries are rotated so that slot 0 is sq_una. S3 compares the counts
  // against the confirmed messages.
  slot_mask_t                            walk_flags;
  logic       [SQ_SLOTS-1:0][STEP_W-1:0] walk_zeros;

  assign walk_flags = rotate_right(ctx.lenerr, ctx.sq_una[SLOT_W-1:0]);

  always_comb begin
    logic [SQ_SLOTS-1:0][STEP_W-1:0] sum;
    for (int unsigned i = 0; i < SQ_SLOTS; i++) begin
      sum[i] = STEP_W'(!walk_flags[i]);
    end
    for (int unsigned span = 1; span < SQ_SLOTS; span = span * 2) begin
      for (int unsigned i = SQ_SLOTS - 1; i >= span; i--) begin
        sum[i] = sum[i] + sum[i-span];
      end
    end
    walk_zeros = sum;
  end

  // POST LENGTH IN PSNS
  len_t       post_whole;
  logic       post_partial;
  len_t       post_psns;
  psn_t       post_end;
  logic       post_too_long;
  logic       post_at_una;
  slot_t      post_slot;
  slot_mask_t post_slot_bit;

  assign post_whole    = send_wqe.length >> ctx.mtu_log;
  assign post_partial  = |(send_wqe.length & ~(~len_t'(0) << ctx.mtu_log));
  assign post_psns     = (send_wqe.length == '0) ? len_t'(1) : post_whole + len_t'(post_partial);
  assign post_end      = ctx.snd_end + post_psns[PSN_W-1:0];
  assign post_too_long = (send_wqe.length > MAX_LEN);
  assign post_at_una   = (ctx.sq_una == ctx.sq_next);
  assign post_slot     = send_wqe.sq_idx[SLOT_W-1:0];
  assign post_slot_bit = slot_mask_t'(1) << post_slot;

  // TIMEOUT
  logic                tmo_current;
  logic                tmo_flight;
  logic                tmo_waiting;
  logic                tmo_fatal;
  logic                tmo_go_back;
  logic                tmo_tail;
  logic  [RETRY_W-1:0] retries_next;
  logic  [STALL_W-1:0] stalls_next;
  tick_t               rto_double;

  assign tmo_current  = (timeout.gen == ctx.gen) && ctx.timer_on;
  assign tmo_flight   = (flight != '0);
  assign tmo_waiting  = tmo_flight && !(issued_all && ctx.tx_quiet);
  assign retries_next = ctx.retries + 1'b1;
  assign tmo_fatal    = (retries_next > RETRY_W'(retry_limit));
  assign stalls_next  = ctx.stalls + 1'b1;
  assign tmo_go_back  = (stalls_next >= STALL_W'(STALLS_GO_BACK));
  assign tmo_tail     = !tmo_go_back && (ctx.scoreboard == '0);
  assign rto_double   = (ctx.rto > (RTO_MAX >> 1)) ? RTO_MAX : (ctx.rto << 1);

  // RECEIVER ACK COALESCING
  // A merged RX_DATA stands for its own packet and the accepted ones folded into it.
  logic [  ACK_CNT_W:0] rx_count;
  logic [  ACK_CNT_W:0] ack_count_sum;
  logic [ACK_CNT_W-1:0] ack_count_next;
  logic                 rx_accepted;
  logic                 rx_counts;
  logic                 rx_send;

  assign rx_accepted = (rx_data.outcome == RXO_ACCEPTED);
  assign rx_count = (ACK_CNT_W + 1)'(rx_data.folded) + (ACK_CNT_W + 1)'(rx_accepted);
  assign rx_counts = (rx_count != '0);
  assign ack_count_sum = (ACK_CNT_W + 1)'(ctx.ack_count) + rx_count;
  assign ack_count_next = ack_count_sum[ACK_CNT_W-1:0];
  assign rx_send        = rx_data.ack_now ||
      (rx_counts && (ack_count_sum >= (ACK_CNT_W + 1)'(ack_coalesce)));

  // RECEIVER HIGHEST PSN
  // The event carries bits 8:0 of the packet's PSN. A placed PSN lies at most
  // 255 above the new rcv_nxt or at most 256 below it, so the 9-bit difference
  // tells the two apart.
  logic [8:0] rx_offset;
  logic       rx_placed;
  logic       rx_above;
  psn_t       rx_candidate;
  psn_t       rx_high;
  psn_t       cpl_candidate;
  psn_t       cpl_high;

  assign rx_offset = rx_data.psn_low - rx_data.rcv_nxt[8:0];
  assign rx_placed = rx_accepted || (rx_data.outcome == RXO_LENGTH_ERROR) || rx_data.kept;
  assign rx_above = rx_placed && !rx_offset[8] && (rx_offset != '0);
  assign rx_candidate = rx_above ? rx_data.rcv_nxt + PSN_W'(rx_offset) : rx_data.rcv_nxt - 1'b1;
  assign rx_high = (ctx.high_valid && psn_lt(
      rx_candidate, ctx.rcv_high
  )) ? ctx.rcv_high : rx_candidate;
  assign cpl_candidate = rx_complete.rcv_nxt - 1'b1;
  assign cpl_high = (ctx.high_valid && psn_lt(
      cpl_candidate, ctx.rcv_high
  )) ? ctx.rcv_high : cpl_candidate;

  // UNUSED FIELDS
  logic unused_fields;

  assign unused_fields = ^{rx_data.spare, rx_complete.spare, send_wqe.spare,
                           send_wqe.sq_idx[IDX_W-1:SLOT_W], timeout.spare, qp_cmd.spare,
                           post_psns[LEN_W-1:PSN_W]};

  // DECISION
  nv_pp_s3_t next;

  always_comb begin
    next                       = '0;
    next.qpn                   = in_ev.qpn;
    next.last                  = in_last;
    next.ctx                   = ctx;
    next.ctx_we                = 1'b1;
    next.hole_upper            = cap_offset(flight);
    next.rec_off               = cap_offset(rec_gap);
    next.burst_off             = cap_offset(burst_gap);
    next.high_off              = high_off;
    next.walk_count            = conf_count[STEP_W-1:0];
    next.walk_flags            = walk_flags;
    next.walk_zeros            = walk_zeros;

    next.held.kept.retries     = ctx.retries;
    next.held.kept.stalls      = ctx.stalls;
    next.held.kept.rto         = ctx.rto;
    next.held.kept.rec_valid   = ctx.rec_valid;
    next.held.kept.burst_valid = ctx.burst_valid;
    next.held.kept.burst_psn   = ctx.burst_psn;

    if (in_ev.kind != EV_QP_CMD && !ready) begin
      next.ctx_we        = 1'b0;
      next.cnt.not_ready = 1'b1;
    end else begin
      unique case (in_ev.kind)
        // OPEN AND FLUSH
        EV_QP_CMD: begin
          if (qp_cmd.op == QPC_OPEN) begin
            next.ctx.state       = QP_READY;
            next.ctx.mtu_log     = qp_cmd.mtu_log;
            next.ctx.snd_una     = qp_cmd.snd_psn;
            next.ctx.snd_nxt     = qp_cmd.snd_psn;
            next.ctx.snd_end     = qp_cmd.snd_psn;
            next.ctx.msn_una     = '0;
            next.ctx.msn_next    = '0;
            next.ctx.sq_una      = '0;
            next.ctx.sq_next     = '0;
            next.ctx.lenerr      = '0;
            next.ctx.scoreboard  = '0;
            next.ctx.rec_valid   = 1'b0;
            next.ctx.rec_psn     = '0;
            next.ctx.burst_valid = 1'b0;
            next.ctx.burst_psn   = '0;
            next.ctx.retries     = '0;
            next.ctx.stalls      = '0;
            next.ctx.rto         = timeout_base;
            next.ctx.ack_count   = '0;
            next.ctx.high_valid  = 1'b0;
            next.ctx.tx_quiet    = 1'b0;
            next.gi.op           = GI_OPEN;
            next.gi.psn_a        = qp_cmd.snd_psn;
            next.cr.kind         = CR_OPEN_DONE;
          end else begin
            next.ctx.state = QP_NOT_READY;
            next.gi.op     = GI_FLUSH;
            next.cr.kind   = CR_FLUSH_MARK;
          end
          next.ctx.gen      = gen_next;
          next.ctx.timer_on = 1'b0;
          next.gi.valid     = 1'b1;
          next.tc.valid     = 1'b1;
          next.tc.op        = TC_CANCEL;
          next.cr.valid     = 1'b1;
        end

        // POST
        EV_SEND_WQE: begin
          next.ctx.sq_next = ctx.sq_next + 1'b1;
          if (post_too_long) begin
            if (post_at_una) begin
              next.ctx.sq_una     = ctx.sq_una + 1'b1;
              next.cr.valid       = 1'b1;
              next.cr.kind        = CR_SEND_DONE;
              next.cr.lenerr_mask = post_slot_bit;
              // Every send-done goes with a confirmation through the generator, because the
              // completion buffer releases a send-done only against the generator's answers.
              next.gi.valid       = 1'b1;
              next.gi.op          = GI_UPDATE;
              next.gi.psn_a       = ctx.snd_una;
            end else begin
              next.ctx.lenerr = ctx.lenerr | post_slot_bit;
            end
          end else begin
            next.ctx.snd_end  = post_end;
            next.ctx.msn_next = ctx.msn_next + 1'b1;
            // A post that starts the timer lets the first expiry act, so a lone message is
            // resent one timeout after its post.
            next.ctx.tx_quiet = !ctx.timer_on;
            next.post_limit   = 1'b1;
            next.gi.valid     = 1'b1;
            next.gi.op        = GI_POST;
            next.gi.psn_a     = ctx.snd_end;
            next.gi.msn       = ctx.msn_next;
            next.gi.slot      = post_slot;
            if (!ctx.timer_on) begin
              next.ctx.gen      = gen_next;
              next.ctx.timer_on = 1'b1;
              next.tc.valid     = 1'b1;
              next.tc.op        = TC_START;
            end
          end
        end

        // ACK
        EV_RX_ACK: begin
          if (!ack_in_range) begin
            next.ctx_we          = 1'b0;
            next.cnt.ack_ignored = 1'b1;
          end else begin
            next.ctx.snd_una     = rx_ack.cum_psn;
            next.ctx.snd_nxt     = ack_limit;
            next.ctx.scoreboard  = ack_scoreboard;
            next.ctx.msn_una     = msn_una_next;
            next.ctx.rec_valid   = rec_open;
            next.ctx.burst_valid = burst_open;
            next.hole_scan       = 1'b1;
            next.hole_upper      = cap_offset(ack_flight_next);
            next.rec_open        = rec_open;
            next.burst_open      = burst_open;
            next.walk            = conf_moved;
            next.cr.valid        = conf_moved;
            next.cr.kind         = CR_SEND_DONE;
            next.gi.valid        = ack_moved || (ack_limit != ctx.snd_nxt) || conf_moved;
            next.gi.on_resend    = 1'b1;
            next.gi.op           = GI_UPDATE;
            next.gi.psn_a        = rx_ack.cum_psn;
            if (progress) begin
              next.ctx.retries = '0;
              next.ctx.stalls  = '0;
              next.ctx.rto     = timeout_base;
            end
            if (unconf_after && progress) begin
              next.ctx.gen      = gen_next;
              next.ctx.timer_on = 1'b1;
              next.ctx.tx_quiet = ack_quiet;
              next.held.quiet   = 1'b1;
              next.tc.valid     = 1'b1;
              next.tc.op        = TC_START;
            end else if (!unconf_after && ctx.timer_on) begin
              next.ctx.gen      = gen_next;
              next.ctx.timer_on = 1'b0;
              next.tc.valid     = 1'b1;
              next.tc.op        = TC_CANCEL;
            end
          end
        end

        // TIMEOUT
        EV_TIMEOUT: begin
          if (!tmo_current) begin
            next.ctx_we            = 1'b0;
            next.cnt.stale_timeout = 1'b1;
          end else begin
            next.ctx.gen      = gen_next;
            next.ctx.tx_quiet = issued_all;
            next.held.quiet   = 1'b1;
            next.tc.valid     = 1'b1;
            next.tc.op        = TC_START;
            // A timeout acts only when the QP's last packet left the generator before this
            // timer period began. Otherwise the timer restarts, because the QP's packets and
            // ACKs are waiting behind other QPs' traffic, late, not lost. S4 turns an action
            // back into a restart when the generator still holds returned data of the QP.
            if (!tmo_waiting) begin
              next.held.quiet   = 1'b0;
              next.held.act     = tmo_flight;
              next.ctx.tx_quiet = 1'b1;
              next.cnt.timeout  = 1'b1;
              next.ctx.retries  = retries_next;
              if (tmo_fatal) begin
                next.ctx.state    = QP_FAILED;
                next.ctx.timer_on = 1'b0;
                next.tc.op        = TC_CANCEL;
                next.cr.valid     = 1'b1;
                next.cr.kind      = CR_FATAL;
                next.cr.status    = ST_RETRY_EXCEEDED;
              end else if (tmo_flight) begin
                next.ctx.rto         = rto_double;
                next.ctx.stalls      = tmo_go_back ? '0 : stalls_next;
                next.ctx.rec_valid   = 1'b0;
                next.ctx.burst_valid = 1'b1;
                next.ctx.burst_psn   = txn_psn;
                next.go_back         = tmo_go_back;
                next.resend_una      = !tmo_go_back && !tmo_tail;
                next.gi.valid        = 1'b1;
                next.gi.op           = GI_UPDATE;
                next.gi.psn_a        = ctx.snd_una;
                // Nothing is known above snd_una, so the last PSN sent goes
                // instead: its ACK carries the receiver's highest PSN.
                if (tmo_tail) begin
                  next.gi.op    = GI_PROBE;
                  next.gi.psn_a = txn_psn - 1'b1;
                  next.gi.mask  = sack_t'(1);
                end
              end else begin
                next.ctx.rto  = rto_double;
                next.gi.valid = 1'b1;
                next.gi.op    = GI_PROBE;
                next.gi.psn_a = ctx.snd_nxt - 1'b1;
                next.gi.mask  = sack_t'(1);
              end
            end
          end
        end

        // RECEIVER
        EV_RX_DATA: begin
          next.ctx.high_valid = 1'b1;
          next.ctx.rcv_high   = rx_high;
          if (rx_send) begin
            next.ctx.ack_count = '0;
            next.gi.valid      = 1'b1;
            next.gi.op         = GI_ACK;
            next.gi.psn_a      = rx_data.rcv_nxt;
            next.gi.mask       = rx_data.sack;
            next.gi.msn        = rx_data.conf_msn;
          end else if (rx_counts) begin
            next.ctx.ack_count = ack_count_next;
          end
        end

        EV_RX_COMPLETE: begin
          next.ctx.high_valid = 1'b1;
          next.ctx.rcv_high   = cpl_high;
          next.ctx.ack_count  = '0;
          next.gi.valid       = 1'b1;
          next.gi.op          = GI_ACK;
          next.gi.psn_a       = rx_complete.rcv_nxt;
          next.gi.mask        = rx_complete.sack;
          next.gi.msn         = rx_complete.conf_msn;
        end

        default: begin
          next.ctx_we = 1'b0;
        end
      endcase
    end
  end

  // STAGE REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      out <= next;
    end
  end

`ifndef SYNTHESIS
  a_kind_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> in_ev.kind inside {EV_RX_DATA, EV_RX_COMPLETE, EV_RX_ACK, EV_SEND_WQE,
                                    EV_TIMEOUT, EV_QP_CMD});
  a_cmd_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && in_ev.kind == EV_QP_CMD |-> qp_cmd.op inside {QPC_OPEN, QPC_FLUSH});
  a_state_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> ctx.state inside {QP_NOT_READY, QP_READY, QP_FAILED});
  a_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && ready |-> (ctx.snd_nxt - ctx.snd_una) <= WINDOW);
  a_grant_below_end :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && ready |-> psn_le(
      ctx.snd_nxt, ctx.snd_end
  ));
  a_sq_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && ready |-> (ctx.sq_next - ctx.sq_una) <= IDX_W'(SQ_SLOTS));
  // A running timer means an unconfirmed message, which the timeout and ACK
  // decisions above rely on.
  a_timer_follows_messages :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && ready |-> ctx.timer_on == (ctx.msn_una != ctx.msn_next));
  a_round_in_reach :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && ready && ctx.rec_valid |-> psn_lt(
      ctx.rec_psn, ctx.snd_una + PSN_W'(SB_W)
  ));
`endif

endmodule
