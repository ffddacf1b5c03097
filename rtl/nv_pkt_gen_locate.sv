// PSN to SQ slot, SQ cache and chunk size, from T2 to T7 of the table pipeline
module nv_pkt_gen_locate
  import nv_pkg::*;
  import nv_pkt_gen_pkg::*;
#(
    parameter nv_cfg_t CFG = NV_CFG_DEFAULT,
    parameter type sq_fill_t = nv_sq_fill_t,
    localparam int unsigned QW = $clog2(CFG.num_qp)
) (
    input logic clk,
    input logic rst_n,

    // SQ cache writes
    input logic     sq_fill_valid,
    input sq_fill_t sq_fill,

    // T2
    input logic                    in_valid,
    input logic        [   QW-1:0] in_qpn,
    input psn_t                    in_psn,
    input nv_pg_lane_t [LANES-1:0] in_lanes,
    input mtu_log_t                in_mtu_log,
    input logic                    in_data,
    input psn_t                    in_tx_limit,

    // T7
    output logic     found,
    output msn_t     msn,
    output len_t     offset,
    output len_t     msg_len,
    output addr_t    addr,
    output npkt_t    npkts,
    output logic     split,
    output pkt_len_t bytes
);

  localparam int unsigned DIFF_W = 16;  // a 16 MB message at MTU 256 spans 2^16 PSNs
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned PAGE_BYTES = 1 << PAGE_LOG;
  localparam int unsigned PKTS_W = DIFF_W + 1;
  localparam int unsigned MAX_CHUNK_PKTS = PAGE_BYTES >> 8;

  typedef logic [DIFF_W-1:0] diff_t;
  typedef logic [PKTS_W-1:0] pkts_t;
  typedef logic [PAGE_LOG:0] room_t;

  typedef struct packed {
    addr_t addr;
    len_t  length;
  } sq_entry_t;

  // Two slots share a length word, so its table is half as deep as the address table
  localparam int unsigned SQ_LENGTH_DEPTH = CFG.num_qp * LANES / 2;

  typedef struct packed {
    mtu_log_t mtu_log;
    npkt_t    limit;   // packets up to tx_limit, at most a page of them
  } common_t;

  // T2 SUBTRACTS
  diff_t [LANES-1:0] t2_diff;
  logic  [LANES-1:0] t2_cand;
  psn_t              t2_room;
  npkt_t             t2_limit;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      psn_t distance;
      distance      = in_psn - in_lanes[lane].start;
      t2_diff[lane] = distance[DIFF_W-1:0];
      t2_cand[lane] = in_lanes[lane].valid && (distance[PSN_W-1:DIFF_W] == '0);
    end
  end

  assign t2_room = in_tx_limit - in_psn;
  assign t2_limit = !in_data ? npkt_t'(1) :
      ((t2_room > psn_t'(MAX_CHUNK_PKTS)) ? npkt_t'(MAX_CHUNK_PKTS) : npkt_t'(t2_room));

  // T3 MINIMUM
  logic                t3_valid;
  common_t             t3;
  logic    [   QW-1:0] t3_qpn;
  diff_t   [LANES-1:0] t3_diff;
  logic    [LANES-1:0] t3_cand;
  msn_t    [LANES-1:0] t3_msn;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t3_valid <= 1'b0;
    end else begin
      t3_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    t3_qpn     <= in_qpn;
    t3.mtu_log <= in_mtu_log;
    t3.limit   <= t2_limit;
    t3_diff    <= t2_diff;
    t3_cand    <= t2_cand;
    for (int lane = 0; lane < LANES; lane++) begin
      t3_msn[lane] <= in_lanes[lane].msn;
    end
  end

  // The valid lane with the nearest start at or below the PSN, lowest lane on a tie, and
  // lane 0 when none is valid. Every lane is compared with every other at once, which
  // keeps four compare-and-select levels in a row off the path to T4.
  logic               t3_found;
  logic  [ LANES-1:0] t3_win;
  logic  [LANE_W-1:0] t3_slot;
  diff_t              t3_best;
  msn_t               t3_best_msn;

  assign t3_found = |t3_cand;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      t3_win[lane] = t3_cand[lane];
      for (int other = 0; other < LANES; other++) begin
        if ((other < lane) && t3_cand[other] && (t3_diff[other] <= t3_diff[lane])) begin
          t3_win[lane] = 1'b0;
        end
        if ((other > lane) && t3_cand[other] && (t3_diff[other] < t3_diff[lane])) begin
          t3_win[lane] = 1'b0;
        end
      end
    end
    t3_win[0] = t3_win[0] || !t3_found;
  end

  always_comb begin
    t3_slot     = '0;
    t3_best     = '0;
    t3_best_msn = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (t3_win[lane]) begin
        t3_slot     = t3_slot | LANE_W'(lane);
        t3_best     = t3_best | t3_diff[lane];
        t3_best_msn = t3_best_msn | t3_msn[lane];
      end
    end
  end

  // T4 SQ READ
  logic                   t4_valid;
  common_t                t4;
  logic      [    QW-1:0] t4_qpn;
  logic                   t4_found;
  logic      [LANE_W-1:0] t4_slot;
  diff_t                  t4_diff;
  msn_t                   t4_msn;
  sq_entry_t              sq_rdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t4_valid <= 1'b0;
    end else begin
      t4_valid <= t3_valid;
    end
  end

  always_ff @(posedge clk) begin
    t4       <= t3;
    t4_qpn   <= t3_qpn;
    t4_found <= t3_found;
    t4_slot  <= t3_slot;
    t4_diff  <= t3_best;
    t4_msn   <= t3_best_msn;
  end

  logic [2*LEN_W-1:0] sq_length_pair;
  logic               t5_odd_slot;

  nv_ram_1r1w #(
      .DEPTH(CFG.num_qp * LANES),
      .WIDTH(ADDR_W)
  ) u_sq_addr (
      .clk  (clk),
      .we   (sq_fill_valid),
      .waddr({sq_fill.qpn[QW-1:0], sq_fill.slot}),
      .wdata(sq_fill.addr),
      .re   (t4_valid),
      .raddr({t4_qpn, t4_slot}),
      .rdata(sq_rdata.addr)
  );

  nv_ram_1r1w #(
      .DEPTH     (SQ_LENGTH_DEPTH),
      .WIDTH     (2 * LEN_W),
      .WRITE_MASK(1'b1)
  ) u_sq_length (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (sq_fill_valid),
      .waddr({sq_fill.qpn[QW-1:0], sq_fill.slot[LANE_W-1:1]}),
      .wdata({sq_fill.length, sq_fill.length}),
      .wmask(sq_fill.slot[0] ? {{LEN_W{1'b1}}, {LEN_W{1'b0}}} : {{LEN_W{1'b0}}, {LEN_W{1'b1}}}),
      .re   (t4_valid),
      .raddr({t4_qpn, t4_slot[LANE_W-1:1]}),
      .rdata(sq_length_pair)
  );

  assign sq_rdata.length = t5_odd_slot ? sq_length_pair[2*LEN_W-1:LEN_W] : sq_length_pair[LEN_W-1:0];

  // T5 OFFSET AND ADDRESS LOW HALF
  common_t t5;
  logic    t5_found;
  diff_t   t5_diff;
  msn_t    t5_msn;
  len_t    t5_offset;
  len_t    t5_rem;
  len_t    t5_length;
  logic [31:0] t5_addr_high;
  logic [32:0] t5_addr_low;
  room_t   t5_room;
  pkts_t   t5_total;
  len_t    mtu_mask;

  always_ff @(posedge clk) begin
    t5          <= t4;
    t5_found    <= t4_found;
    t5_diff     <= t4_diff;
    t5_msn      <= t4_msn;
    t5_odd_slot <= t4_slot[0];
  end

  assign t5_offset = len_t'(t5_diff) << t5.mtu_log;
  assign t5_length = sq_rdata.length;
  assign t5_rem = t5_length - t5_offset;
  assign t5_addr_low = {1'b0, sq_rdata.addr[31:0]} + {1'b0, t5_offset};
  assign t5_addr_high = sq_rdata.addr[63:32];
  assign t5_room = room_t'(PAGE_BYTES) - room_t'(t5_addr_low[PAGE_LOG-1:0]);
  assign mtu_mask = (len_t'(1) << t5.mtu_log) - 1'b1;
  assign t5_total = (t5_length == '0) ? pkts_t'(1) : pkts_t'((t5_length + mtu_mask) >> t5.mtu_log);

  // T6 CHUNK SIZE
  common_t        t6;
  logic           t6_found;
  diff_t          t6_diff;
  msn_t           t6_msn;
  len_t           t6_offset;
  len_t           t6_rem;
  len_t           t6_length;
  logic    [31:0] t6_addr_high;
  logic    [32:0] t6_addr_low;
  room_t          t6_room;
  pkts_t          t6_total;

  always_ff @(posedge clk) begin
    t6           <= t5;
    t6_found     <= t5_found;
    t6_diff      <= t5_diff;
    t6_msn       <= t5_msn;
    t6_offset    <= t5_offset;
    t6_rem       <= t5_rem;
    t6_length    <= t5_length;
    t6_addr_high <= t5_addr_high;
    t6_addr_low  <= t5_addr_low;
    t6_room      <= t5_room;
    t6_total     <= t5_total;
  end

  pkts_t    left_pkts;
  pkts_t    page_pkts;
  logic     fits;
  logic     t6_split;
  npkt_t    t6_npkts;
  pkt_len_t t6_bytes;
  len_t     mtu_bytes;
  npkt_t    page_limited;

  assign mtu_bytes    = len_t'(1) << t6.mtu_log;
  assign left_pkts    = t6_total - pkts_t'(t6_diff);
  assign page_pkts    = pkts_t'(t6_room) >> t6.mtu_log;
  assign fits         = (t6_rem <= len_t'(t6_room));
  assign t6_split     = !fits && (page_pkts == '0);
  assign page_limited = (page_pkts < pkts_t'(t6.limit)) ? npkt_t'(page_pkts) : t6.limit;

  always_comb begin
    if (t6_split) begin
      t6_npkts = npkt_t'(1);
      t6_bytes = pkt_len_t'((t6_rem < mtu_bytes) ? t6_rem : mtu_bytes);
    end else if (fits) begin
      if (pkts_t'(t6.limit) >= left_pkts) begin
        t6_npkts = npkt_t'(left_pkts);
        t6_bytes = pkt_len_t'(t6_rem);
      end else begin
        t6_npkts = t6.limit;
        t6_bytes = pkt_len_t'(len_t'(t6.limit) << t6.mtu_log);
      end
    end else begin
      t6_npkts = page_limited;
      t6_bytes = pkt_len_t'(len_t'(page_limited) << t6.mtu_log);
    end
  end

  // T7 OUTPUTS
  always_ff @(posedge clk) begin
    found   <= t6_found;
    msn     <= t6_msn;
    offset  <= t6_offset;
    msg_len <= t6_length;
    addr    <= {t6_addr_high + 32'(t6_addr_low[32]), t6_addr_low[31:0]};
    npkts   <= t6_npkts;
    split   <= t6_split;
    bytes   <= t6_bytes;
  end

`ifndef SYNTHESIS
  a_one_winner :
  assert property (@(posedge clk) disable iff (!rst_n) t3_valid |-> $onehot(t3_win));
  a_sq_fill_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    sq_fill_valid |-> (32'(sq_fill.qpn) < CFG.num_qp));
  a_limit_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> (t2_limit != '0));
`endif

endmodule
