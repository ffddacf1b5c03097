// Protocol pipeline stage 3: resend selection, send completion and grant
module nv_pipeline_s3
  import nv_pkg::*;
  import nv_pipeline_pkg::*;
#(
    parameter nv_cfg_t CFG = NV_CFG_DEFAULT
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic      [6:0] dup_thresh,
    input  logic            in_valid,
    input  nv_pp_s3_t       in,
    output logic            out_valid,
    output nv_pp_s4_t       out
);

  localparam psn_t WINDOW = PSN_W'(CFG.window);

  typedef logic [SB_CNT_W-1:0] sb_count_t;

  sack_t scoreboard;

  assign scoreboard = in.ctx.scoreboard;

  // GROUP POPCOUNTS
  // The count of set bits above bit j is split into the bits above j in its
  // own group of eight and the bits in every higher group.
  logic      [GROUPS-1:0][GROUP_W-1:0][LOCAL_CNT_W-1:0] local_above;
  sb_count_t [GROUPS-1:0]                               group_count;
  sb_count_t [GROUPS-1:0]                               group_above;

  always_comb begin
    logic [GROUP_W-1:0][GROUP_CNT_W-1:0] from_bit;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      for (int unsigned i = 0; i < GROUP_W; i++) begin
        from_bit[i] = GROUP_CNT_W'(scoreboard[g*GROUP_W+i]);
      end
      for (int unsigned span = 1; span < GROUP_W; span = span * 2) begin
        for (int unsigned i = 0; i + span < GROUP_W; i++) begin
          from_bit[i] = from_bit[i] + from_bit[i+span];
        end
      end
      for (int unsigned i = 0; i < GROUP_W; i++) begin
        local_above[g][i] = (i + 1 < GROUP_W) ? LOCAL_CNT_W'(from_bit[i+1]) : '0;
      end
      group_count[g] = SB_CNT_W'(from_bit[0]);
    end
  end

  always_comb begin
    sb_count_t [GROUPS-1:0] from_group;
    from_group = group_count;
    for (int unsigned span = 1; span < GROUPS; span = span * 2) begin
      for (int unsigned g = 0; g + span < GROUPS; g++) begin
        from_group[g] = from_group[g] + from_group[g+span];
      end
    end
    for (int unsigned g = 0; g < GROUPS; g++) begin
      group_above[g] = (g + 1 < GROUPS) ? from_group[g+1] : '0;
    end
  end

  // THRESHOLD PER BIT
  sack_t thresh_hit;

  always_comb begin
    sb_count_t thresh;
    sb_count_t need;
    thresh = SB_CNT_W'(dup_thresh);
    for (int unsigned g = 0; g < GROUPS; g++) begin
      need = thresh - group_above[g];
      for (int unsigned i = 0; i < GROUP_W; i++) begin
        if (group_above[g] >= thresh) begin
          thresh_hit[g*GROUP_W+i] = 1'b1;
        end else if (need >= SB_CNT_W'(GROUP_W)) begin
          thresh_hit[g*GROUP_W+i] = 1'b0;
        end else begin
          thresh_hit[g*GROUP_W+i] = (local_above[g][i] >= need[LOCAL_CNT_W-1:0]);
        end
      end
    end
  end

  // RESEND MASK
  sack_t in_flight;
  sack_t after_round;
  sack_t before_burst;
  sack_t below_high;
  sack_t holes;
  sack_t resend;

  always_comb begin
    for (int unsigned j = 0; j < SB_W; j++) begin
      in_flight[j]    = (OFF_W'(j) < in.hole_upper);
      after_round[j]  = !in.rec_open || (OFF_W'(j) > in.rec_off);
      before_burst[j] = in.burst_open && (OFF_W'(j) < in.burst_off);
      below_high[j]   = (OFF_W'(j) < in.high_off);
    end
  end

  assign holes = ~scoreboard & in_flight & after_round & (thresh_hit | (before_burst & below_high));

  always_comb begin
    if (in.hole_scan) begin
      resend = holes;
    end else if (in.go_back) begin
      resend = ~scoreboard & in_flight;
    end else if (in.resend_una) begin
      resend = sack_t'(1);
    end else begin
      resend = '0;
    end
  end

  // SEND COMPLETION WALK
  // Slot i is passed when at most walk_count entries without lenerr lie at or
  // below it, so the passed slots form a run from slot 0.
  slot_mask_t passed;
  step_t      walk_step;
  slot_mask_t walk_done;

  always_comb begin
    for (int unsigned i = 0; i < SQ_SLOTS; i++) begin
      passed[i] = (in.walk_zeros[i] <= in.walk_count);
    end
    walk_step = '0;
    for (int unsigned i = 0; i < SQ_SLOTS; i++) begin
      if (passed[i] && ((i + 1 == SQ_SLOTS) || !passed[(i+1)%SQ_SLOTS])) begin
        walk_step = walk_step | STEP_W'(i + 1);
      end
    end
  end

  assign walk_done = rotate_left(in.walk_flags & passed, in.ctx.sq_una[SLOT_W-1:0]);

  // POST GRANT
  psn_t post_gap;
  psn_t post_limit;

  assign post_gap   = in.ctx.snd_end - in.ctx.snd_una;
  assign post_limit = (post_gap <= WINDOW) ? in.ctx.snd_end : in.ctx.snd_una + WINDOW;

  // RECORD
  nv_pp_s4_t next;

  always_comb begin
    next        = '0;
    next.qpn    = in.qpn;
    next.last   = in.last;
    next.ctx_we = in.ctx_we;
    next.ctx    = in.ctx;
    next.gi     = in.gi;
    next.tc     = in.tc;
    next.cr     = in.cr;
    next.cnt    = in.cnt;
    next.held   = in.held;
    if (in.gi.op == GI_UPDATE) begin
      next.gi.mask = resend;
    end
    if (in.walk) begin
      next.ctx.sq_una     = in.ctx.sq_una + IDX_W'(walk_step);
      next.ctx.lenerr     = in.ctx.lenerr & ~walk_done;
      next.cr.lenerr_mask = walk_done;
    end
    if (in.post_limit) begin
      next.ctx.snd_nxt = post_limit;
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
  a_passed_run :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && in.walk |-> ((passed + 1'b1) & passed) == '0);
  a_walk_moves :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in.walk |-> walk_step != '0);
  a_one_resend_kind :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> $onehot0(
      {in.hole_scan, in.go_back, in.resend_una}
  ));
  a_resend_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> (resend & ~in_flight) == '0);
`endif

endmodule
