// Payload beat aligner: frame beats rotated onto destination byte lanes
module nv_rx_placement_align
  import nv_pkg::*;
  import nv_rx_placement_pkg::*;
#(
    parameter type beat_t  = nv_rx_beat_t,
    parameter type axi_w_t = nv_axi_w_t
) (
    input logic clk,
    input logic rst_n,

    // One command a packet with payload beats, in packet order
    input  logic      cmd_valid,
    output logic      cmd_ready,
    input  pl_align_t cmd,

    input  logic  beat_valid,
    output logic  beat_ready,
    input  beat_t beat,

    output logic   w_valid,
    input  logic   w_ready,
    output axi_w_t w
);

  localparam int unsigned LANES = KEEP_W;
  localparam int unsigned W_DEPTH = 8;
  localparam int unsigned W_CW = $clog2(W_DEPTH + 2);

  typedef enum logic [1:0] {
    PH_TAKE,   // payload beats
    PH_FLUSH,  // last write beat, from the held beat alone
    PH_DRAIN   // beats after the payload, dropped
  } phase_e;

  // Write beat in the making
  typedef struct packed {
    logic              emit;     // gives a write beat
    logic              payload;  // carries a frame beat to hold for the next one
    logic              low_cur;  // lanes below the rotation come from this beat
    logic [LANE_W-1:0] rot;
    logic [LANE_W-1:0] lo;       // first strobed lane
    logic [LANE_W:0]   hi;       // lane after the last strobed one
    logic              wlast;
  } token_t;

  // A0: BEAT INTAKE
  phase_e               phase;
  logic   [BEATS_W-1:0] index;  // payload beat of the packet
  logic                 last_seen;  // the frame's last beat is in
  logic                 shift;  // payload starts later in the frame than in the beat
  logic   [ LANE_W-1:0] rot;
  logic                 flush;
  logic   [   LANE_W:0] end_lane;
  logic   [BEATS_W-1:0] out_index;
  logic                 emit;
  logic                 room;
  logic                 take;
  logic                 act;
  logic                 final_payload;
  logic                 pkt_done;
  token_t               token;
  logic   [        2:0] in_flight;
  logic                 w_fifo_ready;
  logic   [   W_CW-1:0] w_count;

  assign shift = cmd.start > cmd.lane;
  assign rot = cmd.lane - cmd.start;
  assign flush    = shift ? ((cmd.in_beats >= BEATS_W'(2)) && (cmd.out_beats == cmd.in_beats))
                          : (cmd.out_beats == cmd.in_beats + 1'b1);
  assign end_lane = (LANE_W + 1)'(LANE_W'(cmd.lane + LANE_W'(cmd.len) - 1'b1)) + 1'b1;

  // Write beat k is made when frame beat k (or k + 1 if shifted) arrives.
  always_comb begin
    if (phase == PH_FLUSH) begin
      out_index = cmd.out_beats - 1'b1;
      emit      = 1'b1;
    end else if (shift) begin
      out_index = (index == '0) ? '0 : index - 1'b1;
      emit      = (index != '0) || (cmd.in_beats == BEATS_W'(1));
    end else begin
      out_index = index;
      emit      = 1'b1;
    end
  end

  assign room          = (32'(w_count) + 32'(in_flight)) < (W_DEPTH - 1);
  assign final_payload = (index == cmd.in_beats - 1'b1);

  // The flush step takes no beat and the drain needs no write room.
  always_comb begin
    take = 1'b0;
    act  = 1'b0;
    if (cmd_valid) begin
      if (cmd.discard || (phase == PH_DRAIN)) begin
        take = beat_valid;
        act  = beat_valid;
      end else if (phase == PH_TAKE) begin
        take = beat_valid && room;
        act  = take;
      end else begin
        act = room;
      end
    end
  end

  always_comb begin
    pkt_done = 1'b0;
    if (act) begin
      if (cmd.discard || (phase == PH_DRAIN)) begin
        pkt_done = beat.last;
      end else if (phase == PH_TAKE) begin
        pkt_done = final_payload && !flush && beat.last;
      end else begin
        pkt_done = last_seen;
      end
    end
  end

  assign beat_ready = take;
  assign cmd_ready  = pkt_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase     <= PH_TAKE;
      index     <= '0;
      last_seen <= 1'b0;
    end else if (pkt_done) begin
      phase     <= PH_TAKE;
      index     <= '0;
      last_seen <= 1'b0;
    end else if (act && !cmd.discard) begin
      unique case (phase)
        PH_TAKE: begin
          index     <= index + 1'b1;
          last_seen <= beat.last;
          if (final_payload) begin
            phase <= flush ? PH_FLUSH : PH_DRAIN;
          end
        end
        PH_FLUSH: begin
          phase <= PH_DRAIN;
        end
        default: begin
        end
      endcase
    end
  end

  always_comb begin
    token         = '0;
    token.emit    = emit && !cmd.discard && (phase != PH_DRAIN);
    token.payload = !cmd.discard && (phase == PH_TAKE);
    token.low_cur = shift && (phase == PH_TAKE) && (index == '0);
    token.rot     = rot;
    token.lo      = (out_index == '0) ? cmd.lane : '0;
    token.hi      = (out_index == cmd.out_beats - 1'b1) ? end_lane : (LANE_W + 1)'(LANES);
    token.wlast   = (out_index == cmd.first_beats - 1'b1) || (out_index == cmd.out_beats - 1'b1);
  end

  // STAGE VALIDS
  logic a1_valid;
  logic a2_valid;
  logic a3_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      {a1_valid, a2_valid, a3_valid} <= '0;
    end else begin
      {a1_valid, a2_valid, a3_valid} <= {act && (token.emit || token.payload), a1_valid, a2_valid};
    end
  end

  // A1: COARSE ROTATION (16-byte steps)
  token_t              a1_token;
  logic   [DATA_W-1:0] a1_data;
  logic   [DATA_W-1:0] a1_coarse;

  always_ff @(posedge clk) begin
    if (act) begin
      a1_token <= token;
      a1_data  <= beat.data;
    end
  end

  // Lane j takes lane j - rot of the frame beat, modulo the beat.
  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      logic [LANE_W-1:0] source;
      source            = LANE_W'(j) - {a1_token.rot[LANE_W-1:4], 4'b0000};
      a1_coarse[8*j+:8] = a1_data[8*source+:8];
    end
  end

  // A2: FINE ROTATION (byte steps)
  token_t              a2_token;
  logic   [DATA_W-1:0] a2_coarse;
  logic   [DATA_W-1:0] a2_rotated;

  always_ff @(posedge clk) begin
    if (a1_valid) begin
      a2_token  <= a1_token;
      a2_coarse <= a1_coarse;
    end
  end

  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      logic [LANE_W-1:0] source;
      source             = LANE_W'(j) - {3'b000, a2_token.rot[3:0]};
      a2_rotated[8*j+:8] = a2_coarse[8*source+:8];
    end
  end

  // A3: MERGE WITH THE HELD BEAT AND STROBE
  token_t              a3_token;
  logic   [DATA_W-1:0] a3_cur;
  logic   [DATA_W-1:0] held;
  logic   [ LANES-1:0] a3_low;
  logic   [ LANES-1:0] a3_strb;
  axi_w_t              a3_beat;

  always_ff @(posedge clk) begin
    if (a2_valid) begin
      a3_token <= a2_token;
      a3_cur   <= a2_rotated;
    end
    if (a3_valid && a3_token.payload) begin
      held <= a3_cur;
    end
  end

  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      a3_low[j]  = (LANE_W'(j) < a3_token.rot);
      a3_strb[j] = (LANE_W'(j) >= a3_token.lo) && ((LANE_W + 1)'(j) < a3_token.hi);
    end
  end

  always_comb begin
    a3_beat = '0;
    for (int j = 0; j < LANES; j++) begin
      a3_beat.data[8*j+:8] = (a3_low[j] && !a3_token.low_cur) ? held[8*j+:8] : a3_cur[8*j+:8];
    end
    a3_beat.strb = a3_strb;
    a3_beat.last = a3_token.wlast;
  end

  // WRITE DATA QUEUE
  assign in_flight = 3'(a1_valid) + 3'(a2_valid) + 3'(a3_valid);

  nv_ram_fifo #(
      .T    (axi_w_t),
      .DEPTH(W_DEPTH)
  ) u_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (a3_valid && a3_token.emit),
      .in_ready (w_fifo_ready),
      .in_data  (a3_beat),
      .out_valid(w_valid),
      .out_ready(w_ready),
      .out_data (w),
      .count    (w_count)
  );

`ifndef SYNTHESIS
  a_w_room :
  assert property (@(posedge clk) disable iff (!rst_n) a3_valid && a3_token.emit |-> w_fifo_ready);
  // The frame carries at least the payload the header announces.
  a_frame_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    take && !cmd.discard && (phase == PH_TAKE) && beat.last |-> final_payload);
  a_write_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_valid && !cmd.discard |-> cmd.len != '0 && cmd.in_beats != '0 && cmd.out_beats != '0);
  a_strobe_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) a3_valid && a3_token.emit |-> a3_strb != '0);
  a_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_valid && !beat_ready |=> beat_valid && $stable(
      beat
  ));
  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd
  ));
`endif

endmodule
