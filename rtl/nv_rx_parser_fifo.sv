// Receive frame FIFO: beats written ahead of the verdict, committed or rolled back per frame
module nv_rx_parser_fifo
  import nv_pkg::*;
#(
    parameter nv_cfg_t CFG = NV_CFG_DEFAULT
) (
    input logic clk,
    input logic rst_n,

    // Write side, in frame order
    input logic              wr_valid,
    input logic [DATA_W-1:0] wr_data,
    input logic              wr_last,   // last beat placement needs
    input logic              commit,    // frame accepted, including this cycle's write
    input logic              rollback,  // frame dropped, including this cycle's write

    // Read side
    output logic        rd_free,     // a beat has left the RAM
    output logic        beat_valid,
    input  logic        beat_ready,
    output nv_rx_beat_t beat
);

  localparam int unsigned DEPTH = CFG.rx_fifo_beats;
  localparam int unsigned AW = $clog2(DEPTH);
  localparam int unsigned CW = $clog2(DEPTH + 1);
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned OCW = $clog2(OUT_DEPTH + 1);

  typedef logic [AW-1:0] ptr_t;

  function automatic ptr_t ptr_inc(input ptr_t ptr);
    return (ptr == ptr_t'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  ptr_t                  wr_ptr;
  ptr_t                  commit_ptr;
  ptr_t                  rd_ptr;
  logic        [ CW-1:0] pending;  // beats written since the last frame boundary
  logic        [ CW-1:0] avail;  // committed beats not yet read
  ptr_t                  wr_ptr_next;
  logic        [ CW-1:0] pending_next;
  logic                  rd_en;
  logic                  rd_inflight;
  logic        [OCW-1:0] out_count;
  logic                  out_pop;
  logic                  out_in_ready;
  nv_rx_beat_t           ram_beat;
  nv_rx_beat_t           wr_beat;

  // WRITE AND COMMIT
  assign wr_ptr_next = wr_valid ? ptr_inc(wr_ptr) : wr_ptr;
  assign pending_next = pending + CW'(wr_valid);

  assign wr_beat = '{data: wr_data, last: wr_last};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr     <= '0;
      commit_ptr <= '0;
      pending    <= '0;
      avail      <= '0;
    end else begin
      if (rollback) begin
        wr_ptr  <= commit_ptr;
        pending <= '0;
      end else if (commit) begin
        wr_ptr     <= wr_ptr_next;
        commit_ptr <= wr_ptr_next;
        pending    <= '0;
      end else begin
        wr_ptr  <= wr_ptr_next;
        pending <= pending_next;
      end
      avail <= avail + (commit ? pending_next : '0) - CW'(rd_en);
    end
  end

  // READ
  // A read is issued while the two-entry output FIFO will have room for it
  // when its data returns.
  assign out_pop = beat_valid && beat_ready;
  assign rd_en = (avail != '0) && ((32'(out_count) + 32'(rd_inflight) - 32'(out_pop)) < OUT_DEPTH);
  assign rd_free = rd_en;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr      <= '0;
      rd_inflight <= 1'b0;
    end else begin
      rd_inflight <= rd_en;
      if (rd_en) begin
        rd_ptr <= ptr_inc(rd_ptr);
      end
    end
  end

  nv_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(nv_rx_beat_t))
  ) u_ram (
      .clk  (clk),
      .we   (wr_valid),
      .waddr(wr_ptr),
      .wdata(wr_beat),
      .re   (rd_en),
      .raddr(rd_ptr),
      .rdata(ram_beat)
  );

  nv_fifo #(
      .T    (nv_rx_beat_t),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_inflight),
      .in_ready (out_in_ready),
      .in_data  (ram_beat),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data (beat),
      .count    (out_count)
  );

`ifndef SYNTHESIS
  a_commit_or_rollback :
  assert property (@(posedge clk) disable iff (!rst_n) !(commit && rollback));
  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(avail) + 32'(pending) <= DEPTH);
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) rd_inflight |-> out_in_ready);
  a_read_committed :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> (avail != '0));
`endif

endmodule
