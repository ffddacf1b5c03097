// One-read one-write RAM with registered read data
module nv_ram_1r1w #(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 32,
  localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic             clk,
  input  logic             we,
  input  logic [AW-1:0]    waddr,
  input  logic [WIDTH-1:0] wdata,
  input  logic             re,
  input  logic [AW-1:0]    raddr,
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
    logic [WIDTH-1:0] mem [DEPTH];

    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata;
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
    // pend_we has no reset because the wrapper has none. A stray first write can only land in
    // a memory whose words are not yet defined.
    logic             pend_we;
    logic [AW-1:0]    pend_addr;
    logic [WIDTH-1:0] pend_data;

    always_ff @(posedge clk) begin
      pend_we <= we;
      if (we) begin
        pend_addr <= waddr;
        pend_data <= wdata;
      end
    end

    // MACRO TILES
    logic [ROW_BITS-1:0] tile_wdata;
    logic [TILE_AW-1:0]  tile_waddr;
    logic [TILE_AW-1:0]  tile_raddr;
    logic [ROW_BITS-1:0] row_rdata [ROWS];
    logic [ROWS-1:0]     row_read;

    assign tile_wdata = ROW_BITS'(pend_data);
    assign tile_waddr = TILE_AW'(pend_addr);
    assign tile_raddr = TILE_AW'(raddr);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_we;

      assign row_we = pend_we && (ROW_W'(WIDE_AW'(pend_addr) >> TILE_AW) == ROW_W'(row));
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
              .wmask_in ('1)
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
              .wmask_in ('1)
            );
          end
          default: begin : g_128x64
            fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (row_read[row]),
              .raddr_in (tile_raddr),
              .rdata_out(row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (clk),
              .wen_in   (row_we),
              .waddr_in (tile_waddr),
              .wdata_in (tile_wdata[col*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ('1)
            );
          end
        endcase
      end
    end

    // READ DATA
    // The Liberty gives the macro output no hold after a clock without a read, so the word
    // is kept here then, as it is after a read of the buffered word. The row select is kept
    // one-hot, and rd_word takes the buffered word at every read, so that neither the address
    // decode nor the compare with the buffer lies before the wide read multiplexer.
    logic             read_hit;
    logic [ROWS-1:0]  rd_sel;
    logic             rd_held;
    logic [WIDTH-1:0] rd_word;
    logic [WIDTH-1:0] macro_rdata;

    assign read_hit = pend_we && (pend_addr == raddr);
    assign rdata = rd_held ? rd_word : macro_rdata;

    always_comb begin
      macro_rdata = '0;
      for (int unsigned row = 0; row < ROWS; row++) begin
        macro_rdata |= WIDTH'(row_rdata[row]) & {WIDTH{rd_sel[row]}};
      end
    end

    always_ff @(posedge clk) begin
      if (re) begin
        rd_sel  <= row_read;
        rd_held <= read_hit;
        rd_word <= pend_data;
      end else if (!rd_held) begin
        rd_held <= 1'b1;
        rd_word <= macro_rdata;
      end
    end

`ifndef SYNTHESIS
    a_row_select: assert property (@(posedge clk) re && (32'(raddr) < DEPTH) |=> $onehot(rd_sel));
`endif

  end

`ifndef SYNTHESIS
  a_waddr_range: assert property (@(posedge clk) we |-> (32'(waddr) < DEPTH));
  a_raddr_range: assert property (@(posedge clk) re |-> (32'(raddr) < DEPTH));
`endif

endmodule
