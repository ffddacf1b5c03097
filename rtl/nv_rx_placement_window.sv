// Receive window resolution: new rcv_nxt, cleaned bitmaps, marker count and SACK map
module nv_rx_placement_window
  import nv_pkg::*;
  import nv_rx_placement_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Base state and the consumed packets after it (S1 output). The data is
    // taken whenever in_load is set, so a stall need only clear in_valid.
    input logic                 in_load,
    input logic                 in_valid,
    input psn_t                 in_rcv_nxt,
    input logic     [  WIN-1:0] in_rcvd,
    input logic     [  WIN-1:0] in_last,
    input logic     [SLOTS-1:0] in_lenerr,
    input msn_t                 in_cpl_msn,
    input pl_pend_t [   PEND:0] in_pend,     // entry PEND is the packet itself

    // Resolved state (S8)
    output psn_t              out_rcv_nxt,
    output logic  [  WIN-1:0] out_rcvd,
    output logic  [  WIN-1:0] out_last,
    output logic  [SLOTS-1:0] out_lenerr,    // not yet cleared of completed messages
    output msn_t              out_cpl_base,
    output msn_t              out_cpl_msn,
    output logic  [  WIN_W:0] out_count,     // messages completed since the base
    output sack_t             out_sack,
    output logic              out_empty      // no PSN received above rcv_nxt
);

  localparam int unsigned GROUPS = WIN / 16;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned PARTS = WIN / 32;
  localparam int unsigned SACK_SPAN = SACK_W + 16;

  typedef logic [WIN-1:0] win_t;

  // Set bits at and above a position, or below it
  function automatic win_t mask_from(input logic [WIN_W-1:0] pos);
    win_t mask;
    for (int i = 0; i < WIN; i++) begin
      mask[i] = (WIN_W'(i) >= pos);
    end
    return mask;
  endfunction

  // Lowest set bit isolated, then encoded
  function automatic logic [3:0] first_in_group(input logic [15:0] bits);
    logic [15:0] lowest;
    logic [ 3:0] index;
    lowest = bits & (~bits + 16'd1);
    index  = '0;
    for (int i = 0; i < 16; i++) begin
      index = index | (lowest[i] ? 4'(i) : 4'd0);
    end
    return index;
  endfunction

  function automatic logic [GROUP_W-1:0] first_group(input logic [GROUPS-1:0] bits);
    logic [ GROUPS-1:0] lowest;
    logic [GROUP_W-1:0] index;
    lowest = bits & (~bits + GROUPS'(1));
    index  = '0;
    for (int i = 0; i < GROUPS; i++) begin
      index = index | (lowest[i] ? GROUP_W'(i) : '0);
    end
    return index;
  endfunction

  // Adder tree over 32 bits
  function automatic logic [5:0] count_32(input logic [31:0] bits);
    logic [15:0][1:0] level1;
    logic [ 7:0][2:0] level2;
    logic [ 3:0][3:0] level3;
    logic [ 1:0][4:0] level4;
    for (int i = 0; i < 16; i++) begin
      level1[i] = 2'(bits[2*i]) + 2'(bits[2*i+1]);
    end
    for (int i = 0; i < 8; i++) begin
      level2[i] = 3'(level1[2*i]) + 3'(level1[2*i+1]);
    end
    for (int i = 0; i < 4; i++) begin
      level3[i] = 4'(level2[2*i]) + 4'(level2[2*i+1]);
    end
    for (int i = 0; i < 2; i++) begin
      level4[i] = 5'(level3[2*i]) + 5'(level3[2*i+1]);
    end
    return 6'(level4[0]) + 6'(level4[1]);
  endfunction

  // S2: MERGE PENDING PACKETS INTO THE BASE
  logic                 s2_valid;
  psn_t                 s2_rcv_nxt;
  win_t                 s2_rcvd;
  win_t                 s2_last;
  logic     [SLOTS-1:0] s2_lenerr;
  msn_t                 s2_cpl;
  pl_pend_t [   PEND:0] s2_pend;
  win_t                 s2_rcvd_set;
  win_t                 s2_last_set;
  logic     [SLOTS-1:0] s2_lenerr_set;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_load) begin
      s2_rcv_nxt <= in_rcv_nxt;
      s2_rcvd    <= in_rcvd;
      s2_last    <= in_last;
      s2_lenerr  <= in_lenerr;
      s2_cpl     <= in_cpl_msn;
      s2_pend    <= in_pend;
    end
  end

  always_comb begin
    s2_rcvd_set   = '0;
    s2_last_set   = '0;
    s2_lenerr_set = '0;
    for (int i = 0; i <= PEND; i++) begin
      if (s2_pend[i].valid) begin
        s2_rcvd_set[s2_pend[i].pos] = 1'b1;
        if (s2_pend[i].last) begin
          s2_last_set[s2_pend[i].pos] = 1'b1;
        end
        if (s2_pend[i].lenerr) begin
          s2_lenerr_set[s2_pend[i].slot] = 1'b1;
        end
      end
    end
  end

  // S3: FIRST ZERO, GROUP LEVEL
  logic                   s3_valid;
  psn_t                   s3_rcv_nxt;
  win_t                   s3_rcvd;
  win_t                   s3_last;
  logic [ SLOTS-1:0]      s3_lenerr;
  msn_t                   s3_cpl;
  win_t                   s3_zero;
  win_t                   s3_zero_above;
  logic [GROUPS-1:0]      s3_any;
  logic [GROUPS-1:0]      s3_any_above;
  logic [GROUPS-1:0][3:0] s3_index;
  logic [GROUPS-1:0][3:0] s3_index_above;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_rcv_nxt <= s2_rcv_nxt;
      s3_rcvd    <= s2_rcvd | s2_rcvd_set;
      s3_last    <= s2_last | s2_last_set;
      s3_lenerr  <= s2_lenerr | s2_lenerr_set;
      s3_cpl     <= s2_cpl;
    end
  end

  // Search from rcv_nxt upward first, then wrap to position 0.
  assign s3_zero       = ~s3_rcvd;
  assign s3_zero_above = s3_zero & mask_from(s3_rcv_nxt[WIN_W-1:0]);

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      s3_any[g]         = |s3_zero[16*g+:16];
      s3_any_above[g]   = |s3_zero_above[16*g+:16];
      s3_index[g]       = first_in_group(s3_zero[16*g+:16]);
      s3_index_above[g] = first_in_group(s3_zero_above[16*g+:16]);
    end
  end

  // S4: FIRST ZERO, POSITION
  logic                    s4_valid;
  psn_t                    s4_rcv_nxt;
  win_t                    s4_rcvd;
  win_t                    s4_last;
  logic [  SLOTS-1:0]      s4_lenerr;
  msn_t                    s4_cpl;
  logic [ GROUPS-1:0]      s4_any;
  logic [ GROUPS-1:0]      s4_any_above;
  logic [ GROUPS-1:0][3:0] s4_index;
  logic [ GROUPS-1:0][3:0] s4_index_above;
  logic [GROUP_W-1:0]      s4_group;
  logic [GROUP_W-1:0]      s4_group_above;
  logic [  WIN_W-1:0]      s4_zero_pos;
  logic                    s4_full;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
    end else begin
      s4_valid <= s3_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid) begin
      s4_rcv_nxt     <= s3_rcv_nxt;
      s4_rcvd        <= s3_rcvd;
      s4_last        <= s3_last;
      s4_lenerr      <= s3_lenerr;
      s4_cpl         <= s3_cpl;
      s4_any         <= s3_any;
      s4_any_above   <= s3_any_above;
      s4_index       <= s3_index;
      s4_index_above <= s3_index_above;
    end
  end

  assign s4_group = first_group(s4_any);
  assign s4_group_above = first_group(s4_any_above);
  assign s4_full = !(|s4_any);
  assign s4_zero_pos    = (|s4_any_above) ? {s4_group_above, s4_index_above[s4_group_above]}
                                          : {s4_group, s4_index[s4_group]};

  // S5: ADVANCE AND CLEAR MASK
  logic             s5_valid;
  psn_t             s5_rcv_nxt;
  win_t             s5_rcvd;
  win_t             s5_last;
  logic [SLOTS-1:0] s5_lenerr;
  msn_t             s5_cpl;
  logic [WIN_W-1:0] s5_zero_pos;
  logic             s5_full;
  logic [  WIN_W:0] s5_advance;
  win_t             s5_from_start;
  win_t             s5_below_zero;
  win_t             s5_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_valid <= 1'b0;
    end else begin
      s5_valid <= s4_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s4_valid) begin
      s5_rcv_nxt  <= s4_rcv_nxt;
      s5_rcvd     <= s4_rcvd;
      s5_last     <= s4_last;
      s5_lenerr   <= s4_lenerr;
      s5_cpl      <= s4_cpl;
      s5_zero_pos <= s4_zero_pos;
      s5_full     <= s4_full;
    end
  end

  assign s5_advance    = s5_full ? (WIN_W + 1)'(WIN)
                                 : {1'b0, s5_zero_pos - s5_rcv_nxt[WIN_W-1:0]};
  assign s5_from_start = mask_from(s5_rcv_nxt[WIN_W-1:0]);
  assign s5_below_zero = ~mask_from(s5_zero_pos);

  // Positions passed by rcv_nxt: [start, zero) on the circle.
  always_comb begin
    if (s5_full) begin
      s5_clear = '1;
    end else if (s5_zero_pos >= s5_rcv_nxt[WIN_W-1:0]) begin
      s5_clear = s5_from_start & s5_below_zero;
    end else begin
      s5_clear = s5_from_start | s5_below_zero;
    end
  end

  // S6: CLEAN AND COUNT, PART ONE
  logic                      s6_valid;
  psn_t                      s6_rcv_nxt;
  win_t                      s6_rcvd;
  win_t                      s6_last;
  logic [    SLOTS-1:0]      s6_lenerr;
  msn_t                      s6_cpl;
  win_t                      s6_clear;
  win_t                      s6_rcvd_clean;
  win_t                      s6_done;
  logic [    PARTS-1:0][5:0] s6_parts;
  logic [    WIN_W-1:0]      s6_sack_pos;
  logic [    2*WIN-1:0]      s6_twice;
  logic [SACK_SPAN-1:0]      s6_sack_span;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s6_valid <= 1'b0;
    end else begin
      s6_valid <= s5_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s5_valid) begin
      s6_rcv_nxt <= s5_rcv_nxt + PSN_W'(s5_advance);
      s6_rcvd    <= s5_rcvd;
      s6_last    <= s5_last;
      s6_lenerr  <= s5_lenerr;
      s6_cpl     <= s5_cpl;
      s6_clear   <= s5_clear;
    end
  end

  assign s6_rcvd_clean = s6_rcvd & ~s6_clear;
  assign s6_done       = s6_last & s6_clear;
  assign s6_sack_pos   = s6_rcv_nxt[WIN_W-1:0] + 1'b1;
  assign s6_twice      = {s6_rcvd_clean, s6_rcvd_clean};
  assign s6_sack_span  = SACK_SPAN'(s6_twice >> {s6_sack_pos[WIN_W-1:4], 4'b0000});

  always_comb begin
    for (int k = 0; k < PARTS; k++) begin
      s6_parts[k] = count_32(s6_done[32*k+:32]);
    end
  end

  // S7: CLEAN AND COUNT, PART TWO
  logic                      s7_valid;
  psn_t                      s7_rcv_nxt;
  win_t                      s7_rcvd;
  win_t                      s7_last;
  logic [    SLOTS-1:0]      s7_lenerr;
  msn_t                      s7_cpl;
  logic [    PARTS-1:0][5:0] s7_parts;
  logic [SACK_SPAN-1:0]      s7_sack_span;
  logic [          3:0]      s7_sack_shift;
  logic [      WIN_W:0]      s7_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s7_valid <= 1'b0;
    end else begin
      s7_valid <= s6_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s6_valid) begin
      s7_rcv_nxt    <= s6_rcv_nxt;
      s7_rcvd       <= s6_rcvd_clean;
      s7_last       <= s6_last & ~s6_clear;
      s7_lenerr     <= s6_lenerr;
      s7_cpl        <= s6_cpl;
      s7_parts      <= s6_parts;
      s7_sack_span  <= s6_sack_span;
      s7_sack_shift <= s6_sack_pos[3:0];
    end
  end

  // Adder tree over the eight partial counts
  always_comb begin
    logic [3:0][6:0] pairs;
    logic [1:0][7:0] quads;
    for (int k = 0; k < 4; k++) begin
      pairs[k] = 7'(s7_parts[2*k]) + 7'(s7_parts[2*k+1]);
    end
    for (int k = 0; k < 2; k++) begin
      quads[k] = 8'(pairs[2*k]) + 8'(pairs[2*k+1]);
    end
    s7_count = (WIN_W + 1)'(quads[0]) + (WIN_W + 1)'(quads[1]);
  end

  // S8: RESOLVED STATE
  always_ff @(posedge clk) begin
    if (s7_valid) begin
      out_rcv_nxt  <= s7_rcv_nxt;
      out_rcvd     <= s7_rcvd;
      out_last     <= s7_last;
      out_lenerr   <= s7_lenerr;
      out_cpl_base <= s7_cpl;
      out_cpl_msn  <= s7_cpl + MSN_W'(s7_count);
      out_count    <= s7_count;
      out_sack     <= SACK_W'(s7_sack_span >> s7_sack_shift);
      out_empty    <= !(|s7_rcvd);
    end
  end

`ifndef SYNTHESIS
  // A message end is marked only together with its received bit.
  a_last_within_rcvd :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid |-> ((s3_last & ~s3_rcvd) == '0));
`endif

endmodule
