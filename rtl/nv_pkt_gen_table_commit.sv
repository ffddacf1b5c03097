// Shadow stages T3 to T7 of the table pipeline, the chunk commit and the data ring
module nv_pkt_gen_table_commit
  import nv_pkg::*;
  import nv_pkt_gen_pkg::*;
#(
    parameter nv_cfg_t CFG = NV_CFG_DEFAULT,
    localparam int unsigned QW = $clog2(CFG.num_qp)
) (
    input logic clk,
    input logic rst_n,

    // Op leaving T2
    input logic                 t2_valid,
    input nv_pg_op_e            t2_kind,
    input logic        [QW-1:0] t2_qpn,
    input logic                 t2_issue,
    input logic                 t2_retx,
    input logic                 t2_probe,
    input psn_t                 t2_psn,
    input nv_pg_ctl_t           t2_ctl,
    input nv_pg_next_t          t2_next,
    input psn_t                 t2_open_psn,
    input cq_tag_t              t2_tag,
    input logic                 t2_has_id,
    input read_id_t             t2_read_id,

    // Locate answer at T7
    input logic     loc_found,
    input msn_t     loc_msn,
    input len_t     loc_offset,
    input len_t     loc_msg_len,
    input addr_t    loc_addr,
    input npkt_t    loc_npkts,
    input logic     loc_split,
    input pkt_len_t loc_bytes,

    // T7 write of the next word
    output logic                 t7_write,
    output logic        [QW-1:0] t7_qpn,
    output nv_pg_next_t          t7_next,

    // Data ring
    output logic          data_ring_valid,
    output logic [QW-1:0] data_ring_qpn,
    input  logic          pop_data,

    // Chunk commit
    output logic         commit_valid,
    output nv_pg_chunk_t commit,
    output logic         id_release,
    output read_id_t     id_release_slot,
    output logic         flush_mark_valid,
    output qpn_t         flush_mark_qpn,
    output logic         confirm_mark_valid,
    output qpn_t         confirm_mark_qpn,
    output psn_t         confirm_mark_una,
    output cq_tag_t      confirm_mark_tag,
    output logic         retx_dropped
);

  localparam int unsigned NQ = CFG.num_qp;
  localparam int unsigned FIRST_SHADOW = 3;
  localparam int unsigned LAST_STAGE = 7;

  typedef logic [QW-1:0] qidx_t;

  typedef struct packed {
    nv_pg_op_e   kind;
    qidx_t       qpn;
    logic        issue;     // a chunk is expected from the locate datapath
    logic        retx;
    logic        probe;     // exempt from the lower bound until a confirmation passes T2
    logic        killed;    // a later OPEN or FLUSH of the QP passed T2
    psn_t        psn;
    nv_pg_ctl_t  ctl;       // una follows later writes
    nv_pg_next_t next;      // follows every earlier T7 write
    psn_t        open_psn;
    cq_tag_t     tag;       // GI_CONFIRM: completion buffer entry of its send-done
    logic        has_id;
    read_id_t    read_id;
  } shadow_t;

  logic    stage_valid    [FIRST_SHADOW:LAST_STAGE];
  shadow_t stage          [FIRST_SHADOW:LAST_STAGE];
  logic    data_ring_push;

  // SHADOW STAGES T3 TO T7
  // Each stage follows T7 writes of the next word, and the una, OPEN and FLUSH of later ops at T2.
  shadow_t t3_in;

  always_comb begin
    t3_in.kind     = t2_kind;
    t3_in.qpn      = t2_qpn;
    t3_in.issue    = t2_issue;
    t3_in.retx     = t2_retx;
    t3_in.probe    = t2_probe;
    t3_in.killed   = 1'b0;
    t3_in.psn      = t2_psn;
    t3_in.ctl      = t2_ctl;
    t3_in.next     = (t7_write && (t7_qpn == t2_qpn)) ? t7_next : t2_next;
    t3_in.open_psn = t2_open_psn;
    t3_in.tag      = t2_tag;
    t3_in.has_id   = t2_has_id;
    t3_in.read_id  = t2_read_id;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = FIRST_SHADOW; s <= LAST_STAGE; s++) begin
        stage_valid[s] <= 1'b0;
      end
    end else begin
      stage_valid[FIRST_SHADOW] <= t2_valid;
      for (int s = FIRST_SHADOW + 1; s <= LAST_STAGE; s++) begin
        stage_valid[s] <= stage_valid[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    stage[FIRST_SHADOW] <= t3_in;
    for (int s = FIRST_SHADOW + 1; s <= LAST_STAGE; s++) begin
      stage[s] <= stage[s-1];
      if (t2_valid && (t2_qpn == stage[s-1].qpn)) begin
        stage[s].ctl.una <= t2_ctl.una;
        if ((t2_kind == OPK_OPEN) || (t2_kind == OPK_FLUSH)) begin
          stage[s].killed <= 1'b1;
        end
        if (t2_kind == OPK_CONFIRM) begin
          stage[s].probe <= 1'b0;
        end
      end
      if (t7_write && (t7_qpn == stage[s-1].qpn)) begin
        stage[s].next <= t7_next;
      end
    end
  end

  // T7 COMMIT
  shadow_t                 s7;
  logic                    s7_valid;
  logic                    s7_data;
  logic                    data_ok;
  logic                    retx_live;
  logic                    retx_in_bounds;
  logic                    retx_ok;
  psn_t                    new_tx_next;
  logic                    eligible;
  logic      [ LINE_LOG:0] line_sum_low;
  logic      [PKT_LEN_W:0] line_span;
  line_cnt_t               lines_total;
  line_cnt_t               lines_to_page;

  assign s7 = stage[LAST_STAGE];
  assign s7_valid = stage_valid[LAST_STAGE];
  assign s7_data = s7_valid && (s7.kind == OPK_DATA_TURN);
  assign data_ok = s7_data && s7.issue && !s7.killed && loc_found && (s7.psn == s7.next.tx_next);

  assign retx_live = s7_valid && s7.retx && s7.issue && !s7.killed;
  assign retx_in_bounds = loc_found && (s7.probe || !psn_lt(
      s7.psn, s7.ctl.una
  )) && psn_lt(
      s7.psn, s7.next.tx_next
  );
  assign retx_ok = retx_live && retx_in_bounds;
  assign retx_dropped = retx_live && !retx_in_bounds;

  always_comb begin
    if (data_ok) begin
      new_tx_next = s7.psn + psn_t'(loc_npkts);
    end else if (s7.kind == OPK_OPEN) begin
      new_tx_next = s7.open_psn;
    end else begin
      new_tx_next = s7.next.tx_next;
    end
  end

  assign eligible = s7.ctl.enabled && !s7.killed && psn_lt(new_tx_next, s7.ctl.tx_limit);

  // A data turn owns its ring entry. Any other op adds the QP only when it is off the ring.
  always_comb begin
    t7_write        = s7_valid;
    t7_qpn          = s7.qpn;
    t7_next.tx_next = new_tx_next;
    if (s7_data) begin
      t7_next.on_ring = eligible;
      data_ring_push  = eligible;
    end else begin
      data_ring_push  = s7_valid && !s7.next.on_ring && eligible;
      t7_next.on_ring = s7.next.on_ring || data_ring_push;
    end
  end

  nv_pkt_gen_ramq #(
      .T       (qidx_t),
      .DEPTH   (NQ),
      .LATE_POP(1'b1)
  ) u_data_ring (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (data_ring_push),
      .in_data  (s7.qpn),
      .out_valid(data_ring_valid),
      .out_ready(pop_data),
      .out_data (data_ring_qpn)
  );

  // Chunk lines
  assign line_sum_low       = {1'b0, loc_addr[LINE_LOG-1:0]} + (LINE_LOG + 1)'(LINE_BYTES - 1);
  assign line_span          = (PKT_LEN_W + 1)'(loc_bytes) + (PKT_LEN_W + 1)'(line_sum_low);
  assign lines_total        = (loc_bytes == '0) ? '0 : line_cnt_t'(line_span >> LINE_LOG);
  assign lines_to_page      = line_cnt_t'(PAGE_LINES) - line_cnt_t'(loc_addr[PAGE_LOG-1:LINE_LOG]);

  assign commit_valid       = data_ok || retx_ok;
  assign commit.retx        = !data_ok;
  assign commit.id          = s7.read_id;
  assign commit.qpn         = qpn_t'(s7.qpn);
  assign commit.psn         = s7.psn;
  assign commit.msn         = loc_msn;
  assign commit.offset      = loc_offset;
  assign commit.msg_len     = loc_msg_len;
  assign commit.mtu_log     = s7.ctl.mtu_log;
  assign commit.npkts       = loc_npkts;
  assign commit.align       = loc_addr[LINE_LOG-1:0];
  assign commit.line_addr   = loc_addr[ADDR_W-1:LINE_LOG];
  assign commit.split       = loc_split;
  assign commit.lines1      = loc_split ? lines_to_page : lines_total;
  assign commit.lines       = lines_total;

  assign id_release         = s7_valid && s7.has_id && !commit_valid;
  assign id_release_slot    = s7.read_id;
  assign flush_mark_valid   = s7_valid && (s7.kind == OPK_FLUSH);
  assign flush_mark_qpn     = qpn_t'(s7.qpn);

  // Every op of the QP ahead of a confirmation has committed its chunk or given up its ID by
  // the time the confirmation leaves T7, and every op behind it sees the new bound.
  assign confirm_mark_valid = s7_valid && (s7.kind == OPK_CONFIRM);
  assign confirm_mark_qpn   = qpn_t'(s7.qpn);
  assign confirm_mark_una   = s7.ctl.una;
  assign confirm_mark_tag   = s7.tag;

`ifndef SYNTHESIS
  a_data_lane_found :
  assert property (@(posedge clk) disable iff (!rst_n)
    s7_data && s7.issue && !s7.killed && (s7.psn == s7.next.tx_next) |-> loc_found);
  a_turn_has_id :
  assert property (@(posedge clk) disable iff (!rst_n) (retx_live || s7_data) |-> s7.has_id);
`endif

endmodule
