// Show-ahead queue kept in a RAM with a small output buffer
module nv_pkt_gen_ramq #(
    parameter type T = logic [11:0],
    parameter int unsigned DEPTH = 4096,
    parameter bit LATE_POP = 1'b0,  // out_ready settles late in the cycle
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic clk,
    input  logic rst_n,
    input  logic in_valid,
    input  T     in_data,
    output logic out_valid,
    input  logic out_ready,
    output T     out_data
);

  localparam int unsigned OUT_DEPTH = LATE_POP ? 4 : 2;
  localparam int unsigned OUT_W = $clog2(OUT_DEPTH);
  localparam int unsigned ENTRY_W = $bits(T);
  localparam int unsigned MACRO_WIDTH = 64;

  // Narrow entries share a RAM word of at most one macro width, each written under its mask
  function automatic int unsigned pack_factor();
    int unsigned factor = 1;
    while ((2 * factor * ENTRY_W <= MACRO_WIDTH) && (DEPTH % (2 * factor) == 0)) begin
      factor *= 2;
    end
    return factor;
  endfunction

  localparam int unsigned PACK = pack_factor();
  localparam int unsigned SLOT_W = (PACK > 1) ? $clog2(PACK) : 1;

  // RAM PART
  logic [   AW-1:0] wr_ptr;
  logic [   AW-1:0] rd_ptr;
  logic             wr_phase;
  logic             rd_phase;
  logic             ram_empty;
  logic             ram_full;
  logic             ram_we;
  logic             ram_re;
  T                 ram_rdata;
  logic             read_pending;

  // OUTPUT BUFFER
  T                 buffer       [OUT_DEPTH];
  logic [OUT_W-1:0] buffer_head;
  logic [OUT_W-1:0] buffer_tail;
  logic [  OUT_W:0] buffer_count;
  logic             pop;
  logic             bypass;
  logic             buffer_push;
  T                 buffer_in;
  logic [  OUT_W:0] buffer_used;

  // Each pointer has a phase that toggles at its wrap. The RAM keeps no count, which a late
  // push would have to reach through an adder.
  assign ram_empty = (wr_ptr == rd_ptr) && (wr_phase == rd_phase);
  assign ram_full = (wr_ptr == rd_ptr) && (wr_phase != rd_phase);

  assign out_valid = (buffer_count != '0);
  assign out_data = buffer[buffer_head];
  assign pop = out_valid && out_ready;

  // With LATE_POP the buffer is counted before this cycle's pop, so that the pop reaches no RAM
  // control. The two extra entries then hide the read latency of a word sent to the RAM.
  assign buffer_used = LATE_POP ? buffer_count : (buffer_count - (OUT_W + 1)'(pop));

  // A push goes straight to the buffer when nothing older is in the RAM or on its way out.
  assign bypass = in_valid && ram_empty && !read_pending && (buffer_used < (OUT_W + 1)'(OUT_DEPTH));
  assign ram_we = in_valid && !bypass;
  assign ram_re = !ram_empty &&
      ((buffer_used + (OUT_W + 1)'(read_pending)) < (OUT_W + 1)'(OUT_DEPTH));

  assign buffer_push = read_pending || bypass;
  assign buffer_in = read_pending ? ram_rdata : in_data;

  if (PACK == 1) begin : g_single

    nv_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(ENTRY_W)
    ) u_ram (
        .clk  (clk),
        .we   (ram_we),
        .waddr(wr_ptr),
        .wdata(in_data),
        .re   (ram_re),
        .raddr(rd_ptr),
        .rdata(ram_rdata)
    );

  end else begin : g_packed

    logic [PACK*ENTRY_W-1:0] word_wmask;
    logic [PACK*ENTRY_W-1:0] word_rdata;
    logic [      SLOT_W-1:0] read_slot;

    assign word_wmask = (PACK * ENTRY_W)'({ENTRY_W{1'b1}}) << (wr_ptr[SLOT_W-1:0] * ENTRY_W);

    nv_ram_1r1w #(
        .DEPTH     (DEPTH / PACK),
        .WIDTH     (PACK * ENTRY_W),
        .WRITE_MASK(1'b1)
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .we   (ram_we),
        .waddr(wr_ptr[AW-1:SLOT_W]),
        .wdata({PACK{in_data}}),
        .wmask(word_wmask),
        .re   (ram_re),
        .raddr(rd_ptr[AW-1:SLOT_W]),
        .rdata(word_rdata)
    );

    always_ff @(posedge clk) begin
      if (ram_re) begin
        read_slot <= rd_ptr[SLOT_W-1:0];
      end
    end

    assign ram_rdata = word_rdata[read_slot*ENTRY_W+:ENTRY_W];

  end

  // POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr       <= '0;
      rd_ptr       <= '0;
      wr_phase     <= 1'b0;
      rd_phase     <= 1'b0;
      read_pending <= 1'b0;
      buffer_head  <= '0;
      buffer_tail  <= '0;
      buffer_count <= '0;
    end else begin
      if (ram_we) begin
        wr_ptr <= (wr_ptr == AW'(DEPTH - 1)) ? '0 : wr_ptr + 1'b1;
        if (wr_ptr == AW'(DEPTH - 1)) begin
          wr_phase <= !wr_phase;
        end
      end
      if (ram_re) begin
        rd_ptr <= (rd_ptr == AW'(DEPTH - 1)) ? '0 : rd_ptr + 1'b1;
        if (rd_ptr == AW'(DEPTH - 1)) begin
          rd_phase <= !rd_phase;
        end
      end
      read_pending <= ram_re;
      if (pop) begin
        buffer_head <= buffer_head + 1'b1;
      end
      if (buffer_push) begin
        buffer_tail <= buffer_tail + 1'b1;
      end
      buffer_count <= buffer_count + (OUT_W + 1)'(buffer_push) - (OUT_W + 1)'(pop);
    end
  end

  // Read data and bypassed pushes never arrive together, so one write slot is enough.
  always_ff @(posedge clk) begin
    if (buffer_push) begin
      buffer[buffer_tail] <= buffer_in;
    end
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) ram_we |-> !ram_full);
  a_push_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(read_pending && bypass));
  a_buffer_range :
  assert property (@(posedge clk) disable iff (!rst_n) buffer_count <= (OUT_W + 1)'(OUT_DEPTH));
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));
`endif

endmodule
