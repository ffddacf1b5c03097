// Receive state pipeline: classification, window resolution and write-back
module nv_rx_placement_state
  import nv_pkg::*;
  import nv_rx_placement_pkg::*;
#(
    parameter nv_cfg_t CFG = NV_CFG_DEFAULT,
    localparam int unsigned QA = (CFG.num_qp > 1) ? $clog2(CFG.num_qp) : 1
) (
    input logic clk,
    input logic rst_n,

    // Operation selected by the front in this cycle
    input  logic   op_valid,
    input  pl_op_t op,
    output logic   op_exit,

    // Stalled packet and the operation read behind it, in the cycle after the stall
    output logic   replay,
    output pl_op_t replay_op,
    output pl_op_t replay_next,

    // RQ cache write, one bank a slot
    input logic    [SLOTS-1:0] rqc_we,
    input logic    [   QA-1:0] rqc_waddr,
    input pl_rqc_t             rqc_wdata,

    // Confirmed count, read in S7
    output logic     conf_re,
    output qpn_t     conf_raddr,
    // RX_DATA carries the count only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  pl_conf_t conf_rdata,
    /* verilator lint_on UNUSEDSIGNAL */

    // Results in S8
    output logic                        ev_valid,
    output pl_rx_data_t                 ev,
    output logic                        work_valid,
    output pl_work_t                    work,
    output logic                        ack_we,
    output logic        [       QA-1:0] ack_waddr,
    output pl_ack_t                     ack,
    output logic                        len_we,
    output logic        [QA+SLOT_W-1:0] len_waddr,
    output len_t                        len_wdata,
    output logic                        init_valid,
    output qpn_t                        init_qpn,
    output logic                        retire_valid,  // left with no write or marker to follow
    output logic                        retire_epoch,
    output nv_cnt_vec_t                 cnt_inc
);

  localparam int unsigned BEAT_BYTES = 128;
  localparam int unsigned PAGE_BEATS = 32;
  localparam int unsigned HALF_W = ADDR_W / 2;  // the offset fits the low half

  typedef struct packed {
    pl_op_t             op;
    nv_rx_outcome_e     outcome;
    logic               consumed;
    logic               lenerr;
    logic               open;
    addr_t              addr;          // buffer address, destination from S4
    logic               carry;         // carry of the low half of the destination
    psn_t               pred_rcv_nxt;  // state after the previous operation of the QP
    msn_t               pred_cpl;
    logic [BEATS_W-1:0] in_beats;
    logic [BEATS_W-1:0] out_beats;
    logic [BEATS_W-1:0] first_beats;
  } stage_t;

  // S1: RAM READ AND CLASSIFICATION
  logic                       s1_valid;
  pl_op_t                     s1_op;
  pl_rcv_t                    ram_state;
  pl_rqc_t                    ram_rqc;
  pl_rqc_t        [SLOTS-1:0] rqc_rdata;
  logic                       stall;
  nv_rx_outcome_e             s1_outcome;
  logic                       s1_consumed;
  logic                       s1_lenerr;
  logic                       s1_open;
  // The open flag of the base is replaced by the one classification forwards.
  /* verilator lint_off UNUSEDSIGNAL */
  pl_rcv_t                    s1_base;
  /* verilator lint_on UNUSEDSIGNAL */
  pl_pend_t       [   PEND:0] s1_pend;
  pl_tag_t        [ PEND-1:0] tags;

  stage_t                     st          [2:8];
  logic           [      8:2] st_valid;
  logic                       s9_valid;
  qpn_t                       s9_qpn;
  pl_rcv_t                    s9_state;
  pl_rcv_t                    s8_state;

  nv_ram_1r1w #(
      .DEPTH(CFG.num_qp),
      .WIDTH($bits(pl_rcv_t))
  ) u_rcv_ram (
      .clk  (clk),
      .we   (st_valid[8]),
      .waddr(st[8].op.qpn[QA-1:0]),
      .wdata(s8_state),
      .re   (op_valid),
      .raddr(op.qpn[QA-1:0]),
      .rdata(ram_state)
  );

  // An open clears all banks of its QP in one cycle, so a fill needs no pipeline slot.
  for (genvar g = 0; g < SLOTS; g++) begin : g_rqc_bank
    nv_ram_1r1w #(
        .DEPTH(CFG.num_qp),
        .WIDTH($bits(pl_rqc_t))
    ) u_rqc_ram (
        .clk  (clk),
        .we   (rqc_we[g]),
        .waddr(rqc_waddr),
        .wdata(rqc_wdata),
        .re   (op_valid && (op.kind == PL_OP_PKT) && (op.slot == slot_t'(g))),
        .raddr(op.qpn[QA-1:0]),
        .rdata(rqc_rdata[g])
    );
  end

  assign ram_rqc = rqc_rdata[s1_op.slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= op_valid && !stall;
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid) begin
      s1_op <= op;
    end
  end

  always_comb begin
    for (int i = 0; i < PEND; i++) begin
      tags[i].valid    = st_valid[i+2];
      tags[i].qpn      = st[i+2].op.qpn;
      tags[i].kind     = st[i+2].op.kind;
      tags[i].psn      = st[i+2].op.psn;
      tags[i].last     = st[i+2].op.last;
      tags[i].slot     = st[i+2].op.slot;
      tags[i].consumed = st[i+2].consumed;
      tags[i].lenerr   = st[i+2].lenerr;
      tags[i].open     = st[i+2].open;
    end
  end

  nv_rx_placement_classify u_classify (
      .clk       (clk),
      .rst_n     (rst_n),
      .op_valid  (s1_valid),
      .op        (s1_op),
      .ram_state (ram_state),
      .ram_rqc   (ram_rqc),
      .tags      (tags),
      .s8_valid  (st_valid[8]),
      .s8_qpn    (st[8].op.qpn),
      .s8_state  (s8_state),
      .s9_valid  (s9_valid),
      .s9_qpn    (s9_qpn),
      .s9_state  (s9_state),
      .stall     (stall),
      .outcome   (s1_outcome),
      .consumed  (s1_consumed),
      .own_lenerr(s1_lenerr),
      .open      (s1_open),
      .base      (s1_base),
      .pend      (s1_pend)
  );

  // REPLAY
  // The stalled packet and the operation read behind it go round again. The
  // front learns of it a cycle late, so the stall drives a few flops only.
  // By then the S2 register holds the stalled packet and the S1 register the
  // operation behind it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay <= 1'b0;
    end else begin
      replay <= stall;
    end
  end

  assign replay_op   = st[2].op;
  assign replay_next = s1_op;

  // S2 TO S8: WINDOW RESOLUTION
  psn_t              win_rcv_nxt;
  logic  [  WIN-1:0] win_rcvd;
  logic  [  WIN-1:0] win_last;
  logic  [SLOTS-1:0] win_lenerr;
  slot_t             win_cpl_base;
  msn_t              win_cpl_msn;
  logic  [  WIN_W:0] win_count;
  sack_t             win_sack;
  logic              win_empty;

  nv_rx_placement_window u_window (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_load     (s1_valid),
      .in_valid    (s1_valid && !stall),
      .in_rcv_nxt  (s1_base.rcv_nxt),
      .in_rcvd     (s1_base.rcvd),
      .in_last     (s1_base.last),
      .in_lenerr   (s1_base.lenerr),
      .in_cpl_msn  (s1_base.cpl_msn),
      .in_pend     (s1_pend),
      .out_rcv_nxt (win_rcv_nxt),
      .out_rcvd    (win_rcvd),
      .out_last    (win_last),
      .out_lenerr  (win_lenerr),
      .out_cpl_base(win_cpl_base),
      .out_cpl_msn (win_cpl_msn),
      .out_count   (win_count),
      .out_sack    (win_sack),
      .out_empty   (win_empty)
  );

  // STAGE REGISTERS
  // An operation takes the resolved rcv_nxt and count of each older
  // operation of its QP passing S8, so it ends with those of the one just
  // before it. An open or sweep starts from its own base instead, and must
  // keep it, or its marker span would be the older count negated.
  stage_t                   s2_next;
  stage_t                   s3_next;
  stage_t                   s4_next;
  stage_t [            7:2] captured;
  logic   [LANE_W+PLEN_W:0] in_span;
  logic   [LANE_W+PLEN_W:0] out_span;
  logic   [    BEATS_W-1:0] page_room;

  always_comb begin
    for (int i = 2; i <= 7; i++) begin
      captured[i] = st[i];
      if (st_valid[8] && (st[8].op.qpn == st[i].op.qpn) && (st[i].op.kind != PL_OP_OPEN)
          && (st[i].op.kind != PL_OP_CLEAR)) begin
        captured[i].pred_rcv_nxt = win_rcv_nxt;
        captured[i].pred_cpl     = win_cpl_msn;
      end
    end
  end

  always_comb begin
    s2_next              = '0;
    s2_next.op           = s1_op;
    s2_next.outcome      = s1_outcome;
    s2_next.consumed     = s1_consumed;
    s2_next.lenerr       = s1_lenerr;
    s2_next.open         = s1_open;
    s2_next.addr         = ram_rqc.addr;
    s2_next.pred_rcv_nxt = s1_base.rcv_nxt;
    s2_next.pred_cpl     = s1_base.cpl_msn;
  end

  // Destination address, low half in S2 and high half in S3
  always_comb begin
    s3_next = captured[2];
    {s3_next.carry, s3_next.addr[HALF_W-1:0]} = {1'b0, st[2].addr[HALF_W-1:0]} + {1'b0, st[2].op.offset};
  end

  // Beats of the frame and of the write, split at the 4 KB boundary
  assign in_span   = (LANE_W + PLEN_W + 1)'(st[3].op.payload_start) + (LANE_W + PLEN_W + 1)'(st[3].op.payload_len)
                   + (LANE_W + PLEN_W + 1)'(BEAT_BYTES - 1);
  assign out_span  = (LANE_W + PLEN_W + 1)'(st[3].addr[LANE_W-1:0]) + (LANE_W + PLEN_W + 1)'(st[3].op.payload_len)
                   + (LANE_W + PLEN_W + 1)'(BEAT_BYTES - 1);
  assign page_room = BEATS_W'(PAGE_BEATS) - BEATS_W'(st[3].addr[11:LANE_W]);

  always_comb begin
    s4_next = captured[3];
    s4_next.addr[ADDR_W-1:HALF_W] = st[3].addr[ADDR_W-1:HALF_W] + HALF_W'(st[3].carry);
    s4_next.in_beats = BEATS_W'(in_span >> LANE_W);
    s4_next.out_beats = BEATS_W'(out_span >> LANE_W);
    s4_next.first_beats = (BEATS_W'(out_span >> LANE_W) > page_room) ? page_room
                                                                    : BEATS_W'(out_span >> LANE_W);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_valid <= '0;
      s9_valid <= 1'b0;
    end else begin
      st_valid <= {st_valid[7:2], s1_valid && !stall};
      s9_valid <= st_valid[8];
    end
  end

  // S2 data is taken without the stall, which only clears its valid bit.
  always_ff @(posedge clk) begin
    if (s1_valid) begin
      st[2] <= s2_next;
    end
    if (st_valid[2]) begin
      st[3] <= s3_next;
    end
    if (st_valid[3]) begin
      st[4] <= s4_next;
    end
    for (int i = 5; i <= 8; i++) begin
      if (st_valid[i-1]) begin
        st[i] <= captured[i-1];
      end
    end
  end

  // S8: MARKERS AND WRITE-BACK
  // The LENGTH_ERROR flag of s8 is read by classification only.
  /* verilator lint_off UNUSEDSIGNAL */
  stage_t               s8;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                 s8_pkt;
  msn_t                 marker_span;
  logic   [COUNT_W-1:0] marker_count;
  logic   [  SLOTS-1:0] marker_lenerr;
  logic   [  SLOTS-1:0] lenerr_done;
  logic   [  SLOTS-1:0] lenerr_rotated;
  logic                 write;
  logic                 ack_now;

  assign s8           = st[8];
  assign s8_pkt       = st_valid[8] && (s8.op.kind == PL_OP_PKT);

  // Messages whose markers this packet makes: [pred_cpl, cpl_msn)
  assign marker_span  = win_cpl_msn - s8.pred_cpl;
  assign marker_count = COUNT_W'(marker_span);

  always_comb begin
    lenerr_rotated = SLOTS'({win_lenerr, win_lenerr} >> s8.pred_cpl[SLOT_W-1:0]);
    for (int j = 0; j < SLOTS; j++) begin
      marker_lenerr[j] = lenerr_rotated[j] && (MSN_W'(j) < marker_span);
    end
  end

  // Slots of messages completed since the base are free for the next message.
  always_comb begin
    for (int j = 0; j < SLOTS; j++) begin
      lenerr_done[j] = ((WIN_W + 1)'(SLOT_W'(SLOT_W'(j) - win_cpl_base)) < win_count);
    end
  end

  always_comb begin
    s8_state         = '0;
    s8_state.open    = s8.open;
    s8_state.rcv_nxt = win_rcv_nxt;
    s8_state.rcvd    = win_rcvd;
    s8_state.last    = win_last;
    s8_state.lenerr  = win_lenerr & ~lenerr_done;
    s8_state.cpl_msn = win_cpl_msn;
  end

  assign ack_now = !((s8.outcome == RXO_ACCEPTED) && (win_rcv_nxt == s8.pred_rcv_nxt + 1'b1)
                     && win_empty && !s8.op.last);
  assign write = (s8.outcome == RXO_ACCEPTED) && s8.op.has_beats && (s8.op.payload_len != '0);

  always_comb begin
    ev.qpn     = s8.op.qpn;
    ev.outcome = s8.outcome;
    ev.ack_now = ack_now;
    ev.conf    = conf_rdata.acked;
    ev.psn_low = s8.op.psn[8:0];
    ev.rcv_nxt = win_rcv_nxt;
    ev.sack    = win_sack;
  end

  always_comb begin
    work             = '0;
    work.qpn         = s8.op.qpn;
    work.epoch       = s8.op.epoch;
    work.write       = write;
    work.discard     = s8.op.has_beats && !write;
    work.addr        = s8.addr;
    work.len         = s8.op.payload_len;
    work.start       = s8.op.payload_start;
    work.in_beats    = s8.in_beats;
    work.out_beats   = s8.out_beats;
    work.first_beats = s8.first_beats;
    work.marker      = (marker_span != '0);
    work.msn         = s8.pred_cpl;
    work.count       = marker_count;
    work.lenerr      = marker_lenerr;
  end

  assign ev_valid     = s8_pkt;
  assign work_valid   = s8_pkt && (work.write || work.discard || work.marker);
  assign op_exit      = st_valid[8];
  assign retire_valid = st_valid[8] && !(work_valid && (work.write || work.marker));
  assign retire_epoch = s8.op.epoch;

  assign ack_we       = st_valid[8];
  assign ack_waddr    = s8.op.qpn[QA-1:0];
  assign ack.rcv_nxt  = win_rcv_nxt;
  assign ack.sack     = win_sack;

  assign len_we       = s8_pkt && s8.consumed && s8.op.last;
  assign len_waddr    = {s8.op.qpn[QA-1:0], s8.op.msn[SLOT_W-1:0]};
  assign len_wdata    = s8.op.offset + len_t'(s8.op.payload_len);

  assign init_valid   = st_valid[8] && ((s8.op.kind == PL_OP_OPEN) || (s8.op.kind == PL_OP_CLEAR));
  assign init_qpn     = s8.op.qpn;

  // The read address has its own register, so the row decode does not load the S7 QPN.
  always_ff @(posedge clk) begin
    if (st_valid[6]) begin
      conf_raddr <= st[6].op.qpn;
    end
  end

  assign conf_re = st_valid[7];

  // S9: WRITTEN STATE, NOT YET VISIBLE TO A READ
  always_ff @(posedge clk) begin
    if (st_valid[8]) begin
      s9_qpn   <= s8.op.qpn;
      s9_state <= s8_state;
    end
  end

  // COUNTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_inc <= '0;
    end else begin
      cnt_inc                       <= '0;
      cnt_inc[CNT_PL_ACCEPTED]      <= s8_pkt && (s8.outcome == RXO_ACCEPTED);
      cnt_inc[CNT_PL_DUPLICATE]     <= s8_pkt && (s8.outcome == RXO_DUPLICATE);
      cnt_inc[CNT_PL_OUT_OF_WINDOW] <= s8_pkt && (s8.outcome == RXO_OUT_OF_WINDOW);
      cnt_inc[CNT_PL_NO_BUFFER]     <= s8_pkt && (s8.outcome == RXO_NO_BUFFER);
      cnt_inc[CNT_PL_LENGTH_ERROR]  <= s8_pkt && (s8.outcome == RXO_LENGTH_ERROR);
    end
  end

`ifndef SYNTHESIS
  // RQ slots bound the messages between the marker count and the newest consumed packet.
  a_marker_count :
  assert property (@(posedge clk) disable iff (!rst_n) s8_pkt |-> marker_span <= MSN_W'(SLOTS));
  a_marker_only_pkt :
  assert property (@(posedge clk) disable iff (!rst_n)
    st_valid[8] && (s8.op.kind != PL_OP_PKT) |-> marker_span == '0);
  a_window_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    st_valid[8] |-> win_count <= (WIN_W + 1)'(WIN));
  a_write_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
    work_valid && work.write |-> work.out_beats != '0 && work.first_beats != '0
                                 && work.first_beats <= work.out_beats);
  a_stall_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
    stall |-> s1_valid && (s1_op.kind == PL_OP_PKT));
`endif

endmodule
