// Completion writer tracker: job order, wr_id reads and entry build
module nv_host_cmpl_entry
  import nv_pkg::*;
  import nv_host_cmpl_pkg::*;
#(
    parameter type a_t = nv_axi_a_t,
    parameter type r_t = nv_axi_r_t
) (
    input logic clk,
    input logic rst_n,

    // Allocated entries
    input logic      s2_valid,
    input logic      s2_drop,
    input logic      s2_read_back,
    input wqe_line_t s2_wqe_line,
    input trk_cqe_t  s2_cqe,

    // Tracker ends
    output trk_ptr_t tail,
    input  trk_ptr_t head,
    output logic     head_drop, // the entry at head was dropped

    // wr_id read
    output logic cpl_ar_valid,
    input  logic cpl_ar_ready,
    output a_t   cpl_ar,
    input  logic cpl_r_valid,
    output logic cpl_r_ready,
    input  r_t   cpl_r,

    // Built entries
    output logic               aw_issue,
    output logic               build_valid,
    input  logic               build_load,
    output logic  [TRK_AW-1:0] build_ptr,
    output logic               build_err,
    output cqe_t               build_cqe,
    output line_t              build_line,
    output lane_t              build_lane,
    output cqn_t               build_cqn,
    output logic               build_rewrite,
    output idx_t               build_ring_idx
);

  localparam int unsigned WQE_BITS = 512;
  localparam int unsigned WQE_LEN_BIT = 128;  // bytes 16 to 19 of the work entry

  typedef struct packed {
    logic              err;
    len_t              length;
    logic [WRID_W-1:0] wr_id;
  } rd_result_t;

  // TRACKER
  // Every job holds one entry from S2 until its done. Dropped entries are
  // skipped by the read and write walkers, and entries with wr_id on chip by
  // the read walker.
  logic dropped[TRK_DEPTH];
  logic no_read[TRK_DEPTH];  // dropped, or wr_id already known
  wqe_line_t line_rdata;
  trk_cqe_t cqe_rdata;
  trk_ptr_t ar_ptr;
  trk_ptr_t aw_ptr;
  logic ar_issue;
  logic aw_read;  // the entry at aw_ptr takes a read result

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail <= '0;
    end else if (s2_valid) begin
      tail <= tail + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      dropped[tail[TRK_AW-1:0]] <= s2_drop;
      no_read[tail[TRK_AW-1:0]] <= s2_drop || !s2_read_back;
    end
  end

  assign head_drop = dropped[head[TRK_AW-1:0]];

  nv_ram_1r1w #(
      .DEPTH(TRK_DEPTH),
      .WIDTH(WQE_ADDR_W)
  ) u_trk_line (
      .clk  (clk),
      .we   (s2_valid),
      .waddr(tail[TRK_AW-1:0]),
      .wdata(s2_wqe_line),
      .re   (ar_issue),
      .raddr(ar_ptr[TRK_AW-1:0]),
      .rdata(line_rdata)
  );

  nv_ram_1r1w #(
      .DEPTH(TRK_DEPTH),
      .WIDTH($bits(trk_cqe_t))
  ) u_trk_cqe (
      .clk  (clk),
      .we   (s2_valid),
      .waddr(tail[TRK_AW-1:0]),
      .wdata(s2_cqe),
      .re   (aw_issue),
      .raddr(aw_ptr[TRK_AW-1:0]),
      .rdata(cqe_rdata)
  );

  // WR_ID READ ADDRESS
  // Only drain jobs read their work entry back.
  logic ar_pending;
  logic ar_skip;
  logic ar_free;
  logic ar_out_valid;
  trk_ptr_t rd_issued;  // reads accepted by the bus
  logic rd_half[TRK_DEPTH];  // work entry in the upper half of its line

  assign ar_pending = (ar_ptr != tail);
  assign ar_skip    = no_read[ar_ptr[TRK_AW-1:0]];
  assign ar_free    = !ar_out_valid || cpl_ar_ready;
  assign ar_issue   = ar_pending && !ar_skip && ar_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_ptr       <= '0;
      ar_out_valid <= 1'b0;
      rd_issued    <= '0;
    end else begin
      if (ar_pending && (ar_skip || ar_free)) begin
        ar_ptr <= ar_ptr + 1'b1;
      end
      if (ar_free) begin
        ar_out_valid <= ar_issue;
      end
      if (cpl_ar_valid && cpl_ar_ready) begin
        rd_issued <= rd_issued + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cpl_ar_valid && cpl_ar_ready) begin
      rd_half[rd_issued[TRK_AW-1:0]] <= line_rdata[0];
    end
  end

  always_comb begin
    cpl_ar      = '0;
    cpl_ar.id   = AXI_ID_WRID_READ;
    cpl_ar.addr = {line_rdata[WQE_ADDR_W-1:1], BEAT_LOG'(0)};
    cpl_ar.len  = 8'd0;
  end

  assign cpl_ar_valid = ar_out_valid;

  // WR_ID READ DATA
  // Reads on one ID return in order, so results are kept in arrival order
  // and consumed in order by the write walker. Every read owns a tracker
  // entry, so the result store never overflows and R is never stalled.
  logic       r_half;
  rd_result_t r_result;
  rd_result_t result_rdata;
  trk_ptr_t   rd_returned;
  trk_ptr_t   rd_used;

  assign cpl_r_ready     = 1'b1;
  assign r_half          = rd_half[rd_returned[TRK_AW-1:0]];
  assign r_result.err    = (cpl_r.resp != AXI_OKAY);
  assign r_result.wr_id  = cpl_r.data[(r_half?WQE_BITS : 0)+:WRID_W];
  assign r_result.length = cpl_r.data[(r_half?WQE_BITS : 0)+WQE_LEN_BIT+:LEN_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_returned <= '0;
    end else if (cpl_r_valid) begin
      rd_returned <= rd_returned + 1'b1;
    end
  end

  nv_ram_1r1w #(
      .DEPTH(TRK_DEPTH),
      .WIDTH($bits(rd_result_t))
  ) u_rd_result (
      .clk  (clk),
      .we   (cpl_r_valid),
      .waddr(rd_returned[TRK_AW-1:0]),
      .wdata(r_result),
      .re   (aw_issue && aw_read),
      .raddr(rd_used[TRK_AW-1:0]),
      .rdata(result_rdata)
  );

  // ENTRY BUILD
  logic     aw_pending;
  logic     aw_drop;
  logic     aw_step;  // the write walker moves on
  trk_ptr_t aw_ptr_step;
  logic     result_ready;
  logic     build_read;
  logic     build_free;

  assign aw_pending   = (aw_ptr != tail);
  assign result_ready = (rd_returned != rd_used);
  assign build_free   = !build_valid || build_load;
  assign aw_issue     = aw_pending && !aw_drop && (!aw_read || result_ready) && build_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_ptr      <= '0;
      rd_used     <= '0;
      build_valid <= 1'b0;
    end else begin
      if (aw_step) begin
        aw_ptr <= aw_ptr_step;
      end
      if (aw_issue && aw_read) begin
        rd_used <= rd_used + 1'b1;
      end
      if (build_free) begin
        build_valid <= aw_issue;
      end
    end
  end

  // FLAGS AT THE WRITE WALKER
  // The flags of the entry at aw_ptr are held in registers and loaded from the next entry as
  // the walker moves, because indexing the flag arrays with aw_ptr lay on the path into
  // rd_used. An entry written in the same cycle is taken from S2.
  assign aw_ptr_step = aw_ptr + 1'b1;
  assign aw_step     = aw_issue || (aw_pending && aw_drop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_drop <= 1'b0;
      aw_read <= 1'b0;
    end else if (aw_step) begin
      if (s2_valid && (tail == aw_ptr_step)) begin
        aw_drop <= s2_drop;
        aw_read <= s2_read_back && !s2_drop;
      end else begin
        aw_drop <= dropped[aw_ptr_step[TRK_AW-1:0]];
        aw_read <= !no_read[aw_ptr_step[TRK_AW-1:0]];
      end
    end else if (s2_valid && (tail == aw_ptr)) begin
      aw_drop <= s2_drop;
      aw_read <= s2_read_back && !s2_drop;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_issue) begin
      build_read <= aw_read;
      build_ptr  <= aw_ptr[TRK_AW-1:0];
    end
  end

  // A failed read leaves wr_id and a send's length at zero. The drain entry keeps its status,
  // because the drain has already given its QP the one error completion.
  assign build_err = build_read && result_rdata.err;

  always_comb begin
    build_cqe         = '0;
    build_cqe.wr_id   = cqe_rdata.wr_id;
    build_cqe.bytes   = cqe_rdata.bytes;
    build_cqe.idx     = cqe_rdata.idx;
    build_cqe.qpn     = cqe_rdata.qpn;
    build_cqe.status  = cqe_rdata.status;
    build_cqe.is_recv = cqe_rdata.is_recv;
    build_cqe.phase   = cqe_rdata.phase;
    if (build_read) begin
      build_cqe.wr_id = build_err ? '0 : result_rdata.wr_id;
      if (!cqe_rdata.is_recv) begin
        build_cqe.bytes = build_err ? '0 : result_rdata.length;
      end
    end
  end

  assign build_line = cqe_rdata.slot_addr[SLOT_ADDR_W-1:LANE_W];
  assign build_lane = cqe_rdata.slot_addr[LANE_W-1:0];
  assign build_cqn = cqe_rdata.cqn;
  assign build_rewrite = cqe_rdata.rewrite;
  assign build_ring_idx = cqe_rdata.ring_idx;

`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  property held(valid, ready, data);
    valid && !ready |=> valid && $stable(
        data
    );
  endproperty

  a_ar_held :
  assert property (held(cpl_ar_valid, cpl_ar_ready, cpl_ar));
  a_r_expected :
  assert property (cpl_r_valid |-> (rd_returned != rd_issued) && cpl_r.last &&
    (cpl_r.id == AXI_ID_WRID_READ));

  // Tracker order: done, entry write, read, allocation
  a_tail_head :
  assert property (32'(trk_ptr_t'(tail - head)) <= TRK_DEPTH);
  a_aw_behind_ar :
  assert property (trk_ptr_t'(aw_ptr - head) <= trk_ptr_t'(ar_ptr - head));
  a_ar_behind_tail :
  assert property (trk_ptr_t'(ar_ptr - head) <= trk_ptr_t'(tail - head));
  a_results_bounded :
  assert property (32'(trk_ptr_t'(rd_issued - rd_used)) <= TRK_DEPTH);
`endif

endmodule
