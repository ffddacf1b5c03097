// Transmit output: beat buffer, and frames of stopped QPs dropped before their first beat
module nv_pkt_gen_out
  import nv_pkg::*;
  import nv_pkt_gen_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Frames taken by the emitter, in order
    input logic        start_valid,
    input qpn_t        start_qpn,
    input nv_pg_kind_e start_kind,

    // Beats from the framer
    input  logic        beat_valid,
    output logic        beat_ready,
    input  nv_pg_beat_t beat,

    // QP that stops now
    input logic stop_valid,
    input qpn_t stop_qpn,

    // Transmit stream
    output logic              tx_tvalid,
    input  logic              tx_tready,
    output logic [DATA_W-1:0] tx_tdata,
    output logic [KEEP_W-1:0] tx_tkeep,
    output logic              tx_tlast,

    // Frame whose first beat is offered or whose last beat is not yet taken, one cycle late
    output logic stream_held,
    output qpn_t stream_qpn,

    // New-data frame of held_qpn taken and its last beat not yet taken
    input  qpn_t held_qpn,
    output logic held_frame,

    // Frame events
    output logic frame_drop,  // first beat dropped
    output logic cnt_data,
    output logic cnt_retx,
    output logic cnt_ack
);

  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned FRAME_DEPTH = 8;  // the emitter and five beats hold at most six frames

  // BEAT BUFFER
  logic        out_valid;
  logic        out_ready;
  nv_pg_beat_t out_head;

  // The level of the buffer is not needed.
  /* verilator lint_off PINCONNECTEMPTY */
  nv_fifo #(
      .T    (nv_pg_beat_t),
      .DEPTH(OUT_DEPTH)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_valid),
      .in_ready (beat_ready),
      .in_data  (beat),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // FRAMES NOT YET ON THE WIRE
  // One entry a frame from its take to its first beat, marked when its QP stops.
  logic frame_valid;
  logic frame_ready;
  logic frame_in_ready;
  logic frame_stop;
  qpn_t frame_qpn;

  /* verilator lint_off PINCONNECTEMPTY */
  nv_pkt_gen_stopq #(
      .T    (logic),
      .DEPTH(FRAME_DEPTH)
  ) u_frames (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (start_valid),
      .in_ready  (frame_in_ready),
      .in_qpn    (start_qpn),
      .in_data   (1'b0),
      .out_valid (frame_valid),
      .out_ready (frame_ready),
      .out_data  (),
      .out_qpn   (frame_qpn),
      .out_stop  (frame_stop),
      .stop_valid(stop_valid),
      .stop_qpn  (stop_qpn)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // DROP
  // A first beat that has been offered stays on the stream until it is taken, as AXI4-Stream
  // requires, so its frame leaves even when its QP stops meanwhile.
  logic offered;
  logic dropping;
  logic head_first;
  logic drop_beat;

  assign head_first  = out_valid && out_head.first;
  assign frame_drop  = head_first && frame_stop && !offered;
  assign drop_beat   = out_valid && (dropping || frame_drop);
  assign out_ready   = drop_beat || tx_tready;
  assign frame_ready = frame_drop || (head_first && tx_tready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offered  <= 1'b0;
      dropping <= 1'b0;
    end else begin
      offered <= tx_tvalid && !tx_tready;
      if (drop_beat) begin
        dropping <= !out_head.last;
      end
    end
  end

  // STREAM
  assign tx_tvalid = out_valid && !drop_beat;
  assign tx_tdata  = out_head.data;
  assign tx_tkeep  = out_head.keep;
  assign tx_tlast  = out_head.last;

  assign cnt_data  = tx_tvalid && tx_tready && tx_tlast && (out_head.kind == PK_DATA);
  assign cnt_retx  = tx_tvalid && tx_tready && tx_tlast && (out_head.kind == PK_RETX);
  assign cnt_ack   = tx_tvalid && tx_tready && tx_tlast && (out_head.kind == PK_ACK);

  // FRAME ON THE STREAM
  // A flush of the QP waits on this, so a frame once offered is followed to its last beat.
  logic sending;
  qpn_t sending_qpn;
  logic offer_first;

  assign offer_first = tx_tvalid && out_head.first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sending     <= 1'b0;
      stream_held <= 1'b0;
    end else begin
      if (tx_tvalid && tx_tready) begin
        sending <= !tx_tlast;
      end
      stream_held <= sending || offer_first;
    end
  end

  always_ff @(posedge clk) begin
    if (offer_first && tx_tready) begin
      sending_qpn <= frame_qpn;
    end
    stream_qpn <= sending ? sending_qpn : frame_qpn;
  end

  // FRAMES NOT YET FINISHED
  // One entry a frame from its take until its last beat is taken or dropped, marked for the held
  // read when it carries new data. A chunk's ID is freed when its last beat leaves the emitter,
  // so from then on the held read relies on this entry.
  localparam int unsigned OPEN_AW = $clog2(FRAME_DEPTH);

  qpn_t                   open_qpn   [FRAME_DEPTH];
  logic [FRAME_DEPTH-1:0] open_held;
  logic [    OPEN_AW-1:0] open_wr;
  logic [    OPEN_AW-1:0] open_rd;
  logic [      OPEN_AW:0] open_count;
  logic                   open_end;
  logic [FRAME_DEPTH-1:0] open_match;

  assign open_end = out_valid && out_ready && out_head.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_wr    <= '0;
      open_rd    <= '0;
      open_count <= '0;
      open_held  <= '0;
    end else begin
      open_wr    <= open_wr + OPEN_AW'(start_valid);
      open_rd    <= open_rd + OPEN_AW'(open_end);
      open_count <= open_count + (OPEN_AW + 1)'(start_valid) - (OPEN_AW + 1)'(open_end);
      if (open_end) begin
        open_held[open_rd] <= 1'b0;
      end
      if (start_valid) begin
        open_held[open_wr] <= (start_kind == PK_DATA);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start_valid) begin
      open_qpn[open_wr] <= start_qpn;
    end
  end

  always_comb begin
    for (int entry = 0; entry < FRAME_DEPTH; entry++) begin
      open_match[entry] = open_held[entry] && (open_qpn[entry] == held_qpn);
    end
  end

  assign held_frame = (open_match != '0);

`ifndef SYNTHESIS
  qpn_t head_qpn;

  assign head_qpn = out_head.first ? frame_qpn : sending_qpn;

  a_open_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    start_valid |-> (open_count < (OPEN_AW + 1)'(FRAME_DEPTH)));
  a_open_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_first |-> (open_count != '0) && (open_qpn[open_rd] == frame_qpn));
  a_held_on_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
    tx_tvalid && (out_head.kind == PK_DATA) && (head_qpn == held_qpn) |-> held_frame);
  a_frame_room :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |-> frame_in_ready);
  a_frame_known :
  assert property (@(posedge clk) disable iff (!rst_n) head_first |-> frame_valid);
  a_sending_head :
  assert property (@(posedge clk) disable iff (!rst_n) sending |-> !offer_first);
  a_drop_whole :
  assert property (@(posedge clk) disable iff (!rst_n) dropping && out_valid |-> !out_head.first);
  a_tx_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    tx_tvalid && !tx_tready |=> tx_tvalid && $stable(
      tx_tdata
  ) && $stable(
      tx_tkeep
  ) && $stable(
      tx_tlast
  ));
`endif

endmodule
