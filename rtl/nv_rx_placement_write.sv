// Write bursts of accepted payloads, with their tracking entries and aligner commands
module nv_rx_placement_write
  import nv_pkg::*;
  import nv_rx_placement_pkg::*;
#(
    parameter type axi_a_t = nv_axi_a_t
) (
    input logic clk,
    input logic rst_n,

    // Work in packet order
    input  logic     work_valid,
    output logic     work_ready,
    input  pl_work_t work,

    // Tracking FIFO
    output logic      trk_valid,
    input  logic      trk_ready,
    output pl_track_t trk,

    // Beat aligner
    output logic      align_valid,
    input  logic      align_ready,
    output pl_align_t align,

    // AXI write address
    output logic   aw_valid,
    input  logic   aw_ready,
    output axi_a_t aw,

    // Write or marker item finished, for the fence
    output logic done_valid,
    output logic done_epoch
);

  localparam int unsigned AW_DEPTH = 4;
  localparam int unsigned BEAT_BYTES = 128;
  localparam int unsigned PAGE_W = 12;

  // BURST SPLIT
  // A payload takes one burst, or two when it crosses a 4 KB boundary.
  logic                 second;  // the first burst of the item has been issued
  logic                 two_bursts;
  logic                 burst_now;
  logic                 last_burst;
  logic                 need_align;
  logic                 need_trk;
  logic                 go;
  addr_t                base;
  logic   [BEATS_W-1:0] beats;
  logic                 aw_fifo_ready;
  axi_a_t               aw_next;

  assign two_bursts = work.first_beats != work.out_beats;
  assign burst_now = work.write;
  assign last_burst = !two_bursts || second;
  assign need_align = (work.write || work.discard) && !second;
  assign need_trk = work.write || work.marker;
  assign base = {work.addr[ADDR_W-1:LANE_W], LANE_W'(0)};
  assign beats = second ? (work.out_beats - work.first_beats) : work.first_beats;

  assign go = work_valid
           && (!burst_now || aw_fifo_ready)
           && (!need_trk || trk_ready)
           && (!need_align || align_ready);

  assign work_ready = go && (!burst_now || last_burst);
  assign done_valid = work_ready && (work.write || work.marker);
  assign done_epoch = work.epoch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second <= 1'b0;
    end else if (go && burst_now) begin
      second <= !last_burst;
    end
  end

  // TRACKING ENTRY
  // The marker rides on the item's last burst, so it follows every write of
  // the packet.
  always_comb begin
    trk        = '0;
    trk.qpn    = work.qpn;
    trk.epoch  = work.epoch;
    trk.burst  = burst_now;
    trk.marker = work.marker && (!burst_now || last_burst);
    trk.msn    = work.msn;
    trk.count  = work.count;
    trk.lenerr = work.lenerr;
  end

  assign trk_valid = go && need_trk;

  // ALIGNER COMMAND
  always_comb begin
    align             = '0;
    align.discard     = !work.write;
    align.lane        = work.addr[LANE_W-1:0];
    align.start       = work.start;
    align.len         = work.len;
    align.in_beats    = work.in_beats;
    align.out_beats   = work.out_beats;
    align.first_beats = work.first_beats;
  end

  assign align_valid = go && need_align;

  // WRITE ADDRESS
  // A second burst starts on the next 4 KB page. The page is counted up whether
  // or not it is needed, so the carry chain does not wait for the burst select.
  addr_t next_page;

  assign next_page = {work.addr[ADDR_W-1:PAGE_W] + 1'b1, PAGE_W'(0)};

  always_comb begin
    aw_next      = '0;
    aw_next.id   = AXI_ID_PLACEMENT;
    aw_next.addr = second ? next_page : base;
    aw_next.len  = 8'(beats) - 8'd1;
  end

  // Room is taken from in_ready, so the level is not needed.
  /* verilator lint_off PINCONNECTEMPTY */
  nv_fifo #(
      .T    (axi_a_t),
      .DEPTH(AW_DEPTH)
  ) u_aw_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (go && burst_now),
      .in_ready (aw_fifo_ready),
      .in_data  (aw_next),
      .out_valid(aw_valid),
      .out_ready(aw_ready),
      .out_data (aw),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

`ifndef SYNTHESIS
  a_work_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    work_valid |-> !(work.write && work.discard) && (work.write || work.discard || work.marker));
  a_burst_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    go && burst_now |-> beats != '0 && beats <= BEATS_W'(32));
  // Bursts never cross a 4 KB boundary.
  a_burst_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    go && burst_now |-> (13'(aw_next.addr[11:0]) + 13'(32'(beats) * BEAT_BYTES)) <= 13'h1000);
  a_second_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    second |-> aw_next.addr == base + ADDR_W'(32'(work.first_beats) * BEAT_BYTES));
  a_second_only_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    second |-> work_valid && work.write && two_bursts);
  a_work_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    work_valid && !work_ready |=> work_valid && $stable(
      work
  ));
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    aw_valid && !aw_ready |=> aw_valid && $stable(
      aw
  ));
`endif

endmodule
