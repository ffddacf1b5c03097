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
    output slot_t             out_cpl_base,  // slot of the base count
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

  // Base state carried down the stages
  typedef struct packed {
    psn_t             rcv_nxt;
    win_t             rcvd;
    win_t             last;
    logic [SLOTS-1:0] lenerr;
    msn_t             cpl;
  } base_t;

  // STAGE VALIDS
  logic s2_valid;
  logic s3_valid;
  logic s4_valid;
  logic s5_valid;
  logic s6_valid;
  logic s7_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      {s2_valid, s3_valid, s4_valid, s5_valid, s6_valid, s7_valid} <= '0;
    end else begin
      {s2_valid, s3_valid, s4_valid, s5_valid, s6_valid, s7_valid} <= {
        in_valid, s2_valid, s3_valid, s4_valid, s5_valid, s6_valid
      };
    end
  end

  // S2: MERGE PENDING PACKETS INTO THE BASE
  base_t                s2;
  pl_pend_t [   PEND:0] s2_pend;
  win_t                 s2_rcvd_set;
  win_t                 s2_last_set;
  logic     [SLOTS-1:0] s2_lenerr_set;

  always_ff @(posedge clk) begin
    if (in_load) begin
      s2 <= '{
          rcv_nxt: in_rcv_nxt,
          rcvd: in_rcvd,
          last: in_last,
          lenerr: in_lenerr,
          cpl: in_cpl_msn
      };
      s2_pend <= in_pend;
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
  base_t                   s3;
  win_t                    s3_zero;
  win_t                    s3_zero_above;
  logic  [GROUPS-1:0]      s3_any;
  logic  [GROUPS-1:0]      s3_any_above;
  logic  [GROUPS-1:0][3:0] s3_index;
  logic  [GROUPS-1:0][3:0] s3_index_above;

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3 <= '{
          rcv_nxt: s2.rcv_nxt,
          rcvd: s2.rcvd | s2_rcvd_set,
          last: s2.last | s2_last_set,
          lenerr: s2.lenerr | s2_lenerr_set,
          cpl: s2.cpl
      };
    end
  end

  // Search from rcv_nxt upward first, then wrap to position 0.
  assign s3_zero       = ~s3.rcvd;
  assign s3_zero_above = s3_zero & mask_from(s3.rcv_nxt[WIN_W-1:0]);

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      s3_any[g]         = |s3_zero[16*g+:16];
      s3_any_above[g]   = |s3_zero_above[16*g+:16];
      s3_index[g]       = first_in_group(s3_zero[16*g+:16]);
      s3_index_above[g] = first_in_group(s3_zero_above[16*g+:16]);
    end
  end

  // S4: FIRST ZERO, POSITION
  base_t                    s4;
  logic  [ GROUPS-1:0]      s4_any;
  logic  [ GROUPS-1:0]      s4_any_above;
  logic  [ GROUPS-1:0][3:0] s4_index;
  logic  [ GROUPS-1:0][3:0] s4_index_above;
  logic  [GROUP_W-1:0]      s4_group;
  logic  [GROUP_W-1:0]      s4_group_above;
  logic  [  WIN_W-1:0]      s4_zero_pos;
  logic                     s4_full;

  always_ff @(posedge clk) begin
    if (s3_valid) begin
      s4             <= s3;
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
  base_t             s5;
  logic  [WIN_W-1:0] s5_zero_pos;
  logic              s5_full;
  logic  [  WIN_W:0] s5_advance;
  win_t              s5_from_start;
  win_t              s5_below_zero;
  win_t              s5_clear;

  always_ff @(posedge clk) begin
    if (s4_valid) begin
      s5          <= s4;
      s5_zero_pos <= s4_zero_pos;
      s5_full     <= s4_full;
    end
  end

  assign s5_advance    = s5_full ? (WIN_W + 1)'(WIN)
                                 : {1'b0, s5_zero_pos - s5.rcv_nxt[WIN_W-1:0]};
  assign s5_from_start = mask_from(s5.rcv_nxt[WIN_W-1:0]);
  assign s5_below_zero = ~mask_from(s5_zero_pos);

  // Positions passed by rcv_nxt: [start, zero) on the circle.
  always_comb begin
    if (s5_full) begin
      s5_clear = '1;
    end else if (s5_zero_pos >= s5.rcv_nxt[WIN_W-1:0]) begin
      s5_clear = s5_from_start & s5_below_zero;
    end else begin
      s5_clear = s5_from_start | s5_below_zero;
    end
  end

  // S6: CLEAN AND COUNT, PART ONE
  base_t                      s6;
  win_t                       s6_clear;
  win_t                       s6_rcvd_clean;
  win_t                       s6_done;
  logic  [    PARTS-1:0][5:0] s6_parts;
  logic  [    WIN_W-1:0]      s6_sack_pos;
  logic  [    2*WIN-1:0]      s6_twice;
  logic  [SACK_SPAN-1:0]      s6_sack_span;

  always_ff @(posedge clk) begin
    if (s5_valid) begin
      s6         <= s5;
      s6.rcv_nxt <= s5.rcv_nxt + PSN_W'(s5_advance);
      s6_clear   <= s5_clear;
    end
  end

  assign s6_rcvd_clean = s6.rcvd & ~s6_clear;
  assign s6_done       = s6.last & s6_clear;
  assign s6_sack_pos   = s6.rcv_nxt[WIN_W-1:0] + 1'b1;
  assign s6_twice      = {s6_rcvd_clean, s6_rcvd_clean};
  assign s6_sack_span  = SACK_SPAN'(s6_twice >> {s6_sack_pos[WIN_W-1:4], 4'b0000});

  always_comb begin
    for (int k = 0; k < PARTS; k++) begin
      s6_parts[k] = count_32(s6_done[32*k+:32]);
    end
  end

  // S7: CLEAN AND COUNT, PART TWO
  base_t                      s7;
  logic  [    PARTS-1:0][5:0] s7_parts;
  logic  [SACK_SPAN-1:0]      s7_sack_span;
  logic  [          3:0]      s7_sack_shift;
  logic  [      WIN_W:0]      s7_count;

  always_ff @(posedge clk) begin
    if (s6_valid) begin
      s7            <= s6;
      s7.rcvd       <= s6_rcvd_clean;
      s7.last       <= s6.last & ~s6_clear;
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
      out_rcv_nxt  <= s7.rcv_nxt;
      out_rcvd     <= s7.rcvd;
      out_last     <= s7.last;
      out_lenerr   <= s7.lenerr;
      out_cpl_base <= s7.cpl[SLOT_W-1:0];
      out_cpl_msn  <= s7.cpl + MSN_W'(s7_count);
      out_count    <= s7_count;
      out_sack     <= SACK_W'(s7_sack_span >> s7_sack_shift);
      out_empty    <= !(|s7.rcvd);
    end
  end

`ifndef SYNTHESIS
  // A message end is marked only together with its received bit.
  a_last_within_rcvd :
  assert property (@(posedge clk) disable iff (!rst_n) s3_valid |-> ((s3.last & ~s3.rcvd) == '0));
`endif

endmodule
