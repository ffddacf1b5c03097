// One-read one-write RAM with registered read data
module nv_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    parameter bit WRITE_MASK = 1'b0,  // wmask and rst_n are used
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    // Only the masked write buffer is reset.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             rst_n = 1'b1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             we,
    input  logic [   AW-1:0] waddr,
    input  logic [WIDTH-1:0] wdata,
    // The mask is read only when WRITE_MASK is set.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [WIDTH-1:0] wmask = '1,    // set bits are written
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             re,
    input  logic [   AW-1:0] raddr,
    output logic [WIDTH-1:0] rdata
);

  // MACRO CHOICE
  // Arrays of more bits than FLOP_MAX_BITS are tiled from the fakeregfile macro of least area.
  localparam int unsigned FLOP_MAX_BITS = 4096;

  typedef enum int unsigned {
    MACRO_128X64,
    MACRO_64X64,
    MACRO_32X46
  } macro_e;

  localparam int unsigned MACRO_KINDS = 3;

  function automatic int unsigned macro_depth(macro_e kind);
    case (kind)
      MACRO_64X64: return 64;
      MACRO_32X46: return 32;
      default:     return 128;
    endcase
  endfunction

  function automatic int unsigned macro_width(macro_e kind);
    case (kind)
      MACRO_32X46: return 46;
      default:     return 64;
    endcase
  endfunction

  // Liberty area in thousandths of a square micron
  function automatic longint unsigned macro_area(macro_e kind);
    case (kind)
      MACRO_64X64: return 229324;
      MACRO_32X46: return 82413;
      default:     return 275188;
    endcase
  endfunction

  function automatic longint unsigned tiled_area(macro_e kind);
    int unsigned rows = (DEPTH + macro_depth(kind) - 1) / macro_depth(kind);
    int unsigned cols = (WIDTH + macro_width(kind) - 1) / macro_width(kind);
    return 64'(rows) * 64'(cols) * macro_area(kind);
  endfunction

  function automatic macro_e smallest_macro();
    macro_e best = MACRO_128X64;
    for (int unsigned kind = 1; kind < MACRO_KINDS; kind++) begin
      if (tiled_area(macro_e'(kind)) < tiled_area(best)) begin
        best = macro_e'(kind);
      end
    end
    return best;
  endfunction

  localparam macro_e MACRO = smallest_macro();
  localparam int unsigned TILE_DEPTH = macro_depth(MACRO);
  localparam int unsigned TILE_WIDTH = macro_width(MACRO);
  localparam int unsigned TILE_AW = $clog2(TILE_DEPTH);
  localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned ROW_BITS = COLS * TILE_WIDTH;
  localparam int unsigned WIDE_AW = AW + TILE_AW;

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops

    // STORAGE
    // A read of the address written in the same cycle returns the old word.
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= WRITE_MASK ? ((wdata & wmask) | (mem[waddr] & ~wmask)) : wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= mem[raddr];
      end
    end

  end else begin : g_macros

    // WRITE BUFFER
    // The Liberty defines no result for a read of the word written at the same edge, so every
    // write reaches the macros one cycle late and a read of the buffered word is served here.
    // Without a write mask pend_we has no reset, as a stray first write can only land in a
    // memory whose words are not yet defined.
    logic             pend_we;
    logic [   AW-1:0] pend_addr;
    logic [WIDTH-1:0] pend_data;
    logic             drain_we;
    logic [   AW-1:0] drain_addr;
    logic [WIDTH-1:0] drain_data;
    logic [WIDTH-1:0] drain_mask;
    logic             read_hit;
    logic [WIDTH-1:0] hit_data;
    logic [WIDTH-1:0] hit_mask;

    if (!WRITE_MASK) begin : g_whole

      always_ff @(posedge clk) begin
        pend_we <= we;
        if (we) begin
          pend_addr <= waddr;
          pend_data <= wdata;
        end
      end

      assign drain_we   = pend_we;
      assign drain_addr = pend_addr;
      assign drain_data = pend_data;
      assign drain_mask = '1;
      assign read_hit   = pend_we && (pend_addr == raddr);
      assign hit_data   = pend_data;
      assign hit_mask   = '1;

    end else begin : g_masked

      // A masked write keeps bits that only the macro holds, so a buffered word cannot be
      // served to a read of its address while the macro takes it. Such a write waits in the
      // hold entry instead and the macro is read. Hold and pend always name different words,
      // so at most one of them is blocked by the read and the other drains.
      logic [WIDTH-1:0] pend_mask;
      logic             hold_valid;
      logic [   AW-1:0] hold_addr;
      logic [WIDTH-1:0] hold_data;
      logic [WIDTH-1:0] hold_mask;
      logic             hold_blocked;
      logic             pend_blocked;
      logic             drain_hold;
      logic             keep_valid;
      logic             keep_pend;
      logic [   AW-1:0] keep_addr;
      logic [WIDTH-1:0] keep_data;
      logic [WIDTH-1:0] keep_mask;
      logic             merge;
      logic             hold_hit;
      logic             pend_hit;

      assign hold_blocked = re && (hold_addr == raddr);
      assign pend_blocked = re && (pend_addr == raddr);
      assign drain_hold   = hold_valid && !hold_blocked;
      assign drain_we     = drain_hold || (pend_we && !pend_blocked);
      assign drain_addr   = drain_hold ? hold_addr : pend_addr;
      assign drain_data   = drain_hold ? hold_data : pend_data;
      assign drain_mask   = drain_hold ? hold_mask : pend_mask;

      // Word left over after the drain, which a new write of the same address joins
      assign keep_pend    = !(hold_valid && hold_blocked);
      assign keep_valid   = keep_pend ? (pend_we && (pend_blocked || drain_hold)) : 1'b1;
      assign keep_addr    = keep_pend ? pend_addr : hold_addr;
      assign keep_data    = keep_pend ? pend_data : hold_data;
      assign keep_mask    = keep_pend ? pend_mask : hold_mask;
      assign merge        = we && keep_valid && (keep_addr == waddr);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pend_we    <= 1'b0;
          hold_valid <= 1'b0;
        end else begin
          pend_we    <= we && !merge;
          hold_valid <= keep_valid;
        end
      end

      always_ff @(posedge clk) begin
        if (we && !merge) begin
          pend_addr <= waddr;
          pend_data <= wdata;
          pend_mask <= wmask;
        end
        hold_addr <= keep_addr;
        hold_data <= merge ? ((wdata & wmask) | (keep_data & ~wmask)) : keep_data;
        hold_mask <= merge ? (keep_mask | wmask) : keep_mask;
      end

      assign hold_hit = hold_valid && hold_blocked;
      assign pend_hit = pend_we && pend_blocked;
      assign read_hit = hold_hit || pend_hit;
      assign hit_data = hold_hit ? hold_data : pend_data;
      assign hit_mask = hold_hit ? hold_mask : (pend_hit ? pend_mask : '0);

`ifndef SYNTHESIS
      a_distinct_words :
      assert property (@(posedge clk) disable iff (!rst_n)
        hold_valid && pend_we |-> (hold_addr != pend_addr));
      a_read_not_written :
      assert property (@(posedge clk) disable iff (!rst_n)
        re && drain_we |-> (drain_addr != raddr));
`endif

    end

    // MACRO TILES
    logic [ROW_BITS-1:0] tile_wdata;
    logic [ROW_BITS-1:0] tile_wmask;
    logic [ TILE_AW-1:0] tile_waddr;
    logic [ TILE_AW-1:0] tile_raddr;
    logic [ROW_BITS-1:0] row_rdata  [ROWS];
    logic [    ROWS-1:0] row_read;

    assign tile_wdata = ROW_BITS'(drain_data);
    assign tile_wmask = ROW_BITS'(drain_mask);
    assign tile_waddr = TILE_AW'(drain_addr);
    assign tile_raddr = TILE_AW'(raddr);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_we;

      assign row_we = drain_we && (ROW_W'(WIDE_AW'(drain_addr) >> TILE_AW) == ROW_W'(row));
      assign row_read[row] = re && (ROW_W'(WIDE_AW'(raddr) >> TILE_AW) == ROW_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        case (MACRO)
          MACRO_64X64: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .ren_in   (row_read[row]),
                .raddr_in (tile_raddr),
                .rdata_out(row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH]),
                .wclk     (clk),
                .wen_in   (row_we),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata[col*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in (tile_wmask[col*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          MACRO_32X46: begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .ren_in   (row_read[row]),
                .raddr_in (tile_raddr),
                .rdata_out(row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH]),
                .wclk     (clk),
                .wen_in   (row_we),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata[col*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in (tile_wmask[col*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          default:
          begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .ren_in   (row_read[row]),
                .raddr_in (tile_raddr),
                .rdata_out(row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH]),
                .wclk     (clk),
                .wen_in   (row_we),
                .waddr_in (tile_waddr),
                .wdata_in (tile_wdata[col*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in (tile_wmask[col*TILE_WIDTH+:TILE_WIDTH])
            );
          end
        endcase
      end
    end

    // READ DATA
    // The Liberty gives the macro output no hold after a clock without a read, so the word
    // is kept here then, as it is after a read of the buffered word. The row select is kept
    // one-hot, and rd_word takes the buffered word at every read, so that neither the address
    // decode nor the compare with the buffer lies before the wide read multiplexer. Each
    // column has its own copy of the row select to split the load of a wide word.
    logic [    ROWS-1:0] rd_sel         [COLS];
    logic                rd_held;
    logic [   WIDTH-1:0] rd_word;
    logic [ROW_BITS-1:0] macro_row_bits;
    logic [   WIDTH-1:0] macro_rdata;

    always_comb begin
      macro_row_bits = '0;
      for (int unsigned col = 0; col < COLS; col++) begin
        for (int unsigned row = 0; row < ROWS; row++) begin
          macro_row_bits[col*TILE_WIDTH+:TILE_WIDTH] |=
              row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH] & {TILE_WIDTH{rd_sel[col][row]}};
        end
      end
    end

    assign macro_rdata = WIDTH'(macro_row_bits);

    always_ff @(posedge clk) begin
      if (re) begin
        for (int unsigned col = 0; col < COLS; col++) begin
          rd_sel[col] <= row_read;
        end
        rd_held <= read_hit && (&hit_mask);
        rd_word <= hit_data;
      end else if (!rd_held) begin
        rd_held <= 1'b1;
        rd_word <= rdata;
      end
    end

    if (!WRITE_MASK) begin : g_read_whole

      assign rdata = rd_held ? rd_word : macro_rdata;

    end else begin : g_read_masked

      // Bits of a buffered word that its write left out come from the macro
      logic [WIDTH-1:0] rd_mask;

      assign rdata = (rd_word & rd_mask) | (macro_rdata & ~rd_mask);

      always_ff @(posedge clk) begin
        if (re) begin
          rd_mask <= read_hit ? hit_mask : '0;
        end else if (!rd_held) begin
          rd_mask <= '1;
        end
      end

    end

`ifndef SYNTHESIS
    a_row_select :
    assert property (@(posedge clk) re && (32'(raddr) < DEPTH) |=> $onehot(rd_sel[0]));
`endif

  end

`ifndef SYNTHESIS
  a_waddr_range :
  assert property (@(posedge clk) we |-> (32'(waddr) < DEPTH));
  a_raddr_range :
  assert property (@(posedge clk) re |-> (32'(raddr) < DEPTH));
`endif

endmodule
