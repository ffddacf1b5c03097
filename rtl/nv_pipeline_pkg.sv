// Context layout and stage records of the protocol pipeline
package nv_pipeline_pkg;

  import nv_pkg::*;

  // WIDTHS
  localparam int unsigned CTX_W = 512;
  localparam int unsigned SQ_SLOTS = 2 ** SLOT_W;
  localparam int unsigned SB_W = SACK_W;
  localparam int unsigned SB_LOG = $clog2(SB_W);
  localparam int unsigned OFF_W = SB_LOG + 1;  // scoreboard offset capped at SB_W
  localparam int unsigned STEP_W = SLOT_W + 1;  // 0 to SQ_SLOTS entries
  localparam int unsigned RETRY_W = 5;
  localparam int unsigned STALL_W = 2;
  localparam int unsigned ACK_CNT_W = 8;
  localparam int unsigned GROUP_W = 8;  // scoreboard bits a popcount group
  localparam int unsigned GROUPS = SB_W / GROUP_W;
  localparam int unsigned GROUP_CNT_W = $clog2(GROUP_W + 1);
  localparam int unsigned LOCAL_CNT_W = $clog2(GROUP_W);
  localparam int unsigned SB_CNT_W = $clog2(SB_W + 1);

  localparam tick_t RTO_MAX = 16'd32767;
  localparam int unsigned STALLS_GO_BACK = 2;

  typedef logic [SQ_SLOTS-1:0] slot_mask_t;
  typedef logic [STEP_W-1:0] step_t;
  typedef logic [OFF_W-1:0] off_t;

  // CONTEXT
  typedef enum logic [1:0] {
    QP_NOT_READY = 2'd0,
    QP_READY = 2'd1,
    QP_FAILED = 2'd2
  } nv_pp_state_e;

  localparam int unsigned CTX_USED_W = 2 + MTU_LOG_W + 3 * PSN_W + 2 * MSN_W + 2 * IDX_W + SQ_SLOTS
      + SB_W + 2 * (1 + PSN_W) + RETRY_W + STALL_W + TICK_W + GEN_W + 1 + ACK_CNT_W + 1 + PSN_W + 1;

  typedef struct packed {
    logic [CTX_W-CTX_USED_W-1:0] spare;
    nv_pp_state_e state;
    mtu_log_t mtu_log;
    psn_t snd_una;  // oldest unacknowledged PSN
    psn_t snd_nxt;  // granted limit
    psn_t snd_end;  // end of posted data
    msn_t msn_una;
    msn_t msn_next;
    idx_t sq_una;
    idx_t sq_next;
    slot_mask_t lenerr;  // by SQ slot: posted entries over the length limit
    sack_t scoreboard;  // bit j: snd_una + j acknowledged selectively
    logic rec_valid;
    psn_t rec_psn;
    logic burst_valid;
    psn_t burst_psn;
    logic [RETRY_W-1:0] retries;
    logic [STALL_W-1:0] stalls;
    tick_t rto;
    gen_t gen;
    logic timer_on;
    logic tx_quiet;  // nothing of the QP was left to send when the timer period began
    logic [ACK_CNT_W-1:0] ack_count;
    logic high_valid;
    psn_t rcv_high;  // highest PSN received, for the ACK
  } nv_pp_ctx_t;

  // CONTEXT KEPT BY A TIMEOUT THAT ONLY RESTARTS
  typedef struct packed {
    logic [RETRY_W-1:0] retries;
    logic [STALL_W-1:0] stalls;
    tick_t rto;
    logic rec_valid;
    logic burst_valid;
    psn_t burst_psn;
  } nv_pp_kept_t;

  // GENERATOR CHECKS LEFT TO S4
  typedef struct packed {
    logic quiet;  // clear tx_quiet when the generator holds returned data of the QP
    logic act;  // the timeout only restarts when the generator holds returned data of the QP
    nv_pp_kept_t kept;  // context for that restart
  } nv_pp_held_t;

  // COUNTER PULSES CARRIED DOWN THE STAGES
  typedef struct packed {
    logic not_ready;
    logic ack_ignored;
    logic stale_timeout;
    logic timeout;
  } nv_pp_cnt_t;

  // OUTPUTS BEING BUILT
  typedef struct packed {
    logic       valid;      // sent whatever the resend mask holds
    logic       on_resend;  // also sent when the resend mask is not empty
    nv_gen_op_e op;
    psn_t       psn_a;
    sack_t      mask;
    msn_t       msn;
    slot_t      slot;
  } nv_pp_gi_t;

  typedef struct packed {
    logic valid;
    nv_tmr_op_e op;
  } nv_pp_tc_t;

  typedef struct packed {
    logic valid;
    nv_cq_req_kind_e kind;
    slot_mask_t lenerr_mask;
    nv_status_e status;
  } nv_pp_cr_t;

  // S2 TO S3
  typedef struct packed {
    qpn_t qpn;
    logic last;
    logic ctx_we;
    nv_pp_ctx_t ctx;  // context with every update but those of S3 and S4
    nv_pp_gi_t gi;
    nv_pp_tc_t tc;
    nv_pp_cr_t cr;
    nv_pp_cnt_t cnt;
    nv_pp_held_t held;
    logic post_limit;  // grant the posted data up to the window
    logic hole_scan;  // select holes in the merged scoreboard
    logic go_back;  // resend every clear bit below hole_upper
    logic resend_una;  // resend snd_una alone
    off_t hole_upper;  // offsets below this are in flight
    logic rec_open;
    off_t rec_off;  // offsets at or below this were resent in the round
    logic burst_open;
    off_t burst_off;  // offsets below this are below burst_psn
    off_t high_off;  // offsets below this are below the receiver's highest PSN
    logic walk;  // complete SQ entries
    step_t walk_count;  // messages confirmed by the ACK
    slot_mask_t walk_flags;  // lenerr rotated to start at sq_una
    logic [SQ_SLOTS-1:0][STEP_W-1:0] walk_zeros;  // entries without lenerr up to each slot
  } nv_pp_s3_t;

  // S3 TO S4
  typedef struct packed {
    qpn_t qpn;
    logic last;
    logic ctx_we;
    nv_pp_ctx_t ctx;  // context without the new recovery round
    nv_pp_gi_t gi;  // mask holds the resend mask for GI_UPDATE
    nv_pp_tc_t tc;
    nv_pp_cr_t cr;
    nv_pp_cnt_t cnt;
    nv_pp_held_t held;
  } nv_pp_s4_t;

  // HELPERS
  // Bit j of the result is set when any bit above j is set.
  function automatic sack_t any_above(input sack_t value);
    sack_t smear;
    smear = value >> 1;
    for (int unsigned span = 1; span < SB_W; span = span * 2) begin
      smear = smear | (smear >> span);
    end
    return smear;
  endfunction

  function automatic logic [SB_LOG-1:0] highest_set(input sack_t value);
    sack_t              above;
    logic  [SB_LOG-1:0] index;
    above = any_above(value);
    index = '0;
    for (int unsigned j = 0; j < SB_W; j++) begin
      if (value[j] && !above[j]) begin
        index = index | SB_LOG'(j);
      end
    end
    return index;
  endfunction

  function automatic slot_mask_t rotate_right(input slot_mask_t value, input slot_t amount);
    slot_mask_t result;
    result = value;
    for (int unsigned k = 0; k < SLOT_W; k++) begin
      if (amount[k]) begin
        result = (result >> (2 ** k)) | (result << (SQ_SLOTS - 2 ** k));
      end
    end
    return result;
  endfunction

  function automatic slot_mask_t rotate_left(input slot_mask_t value, input slot_t amount);
    slot_mask_t result;
    result = value;
    for (int unsigned k = 0; k < SLOT_W; k++) begin
      if (amount[k]) begin
        result = (result << (2 ** k)) | (result >> (SQ_SLOTS - 2 ** k));
      end
    end
    return result;
  endfunction

endpackage
