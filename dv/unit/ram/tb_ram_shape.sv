// Random reads and writes of one RAM shape, checked against a word model of the wrapper
module tb_ram_shape #(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 32,
  parameter int unsigned CYCLES = 20000,
  parameter int unsigned EXPECT_MACRO = 0,  // 0 flops, 1 128x64, 2 64x64, 3 32x46
  parameter int unsigned EXPECT_TILES = 0,
  parameter bit          WRITE_MASK = 1'b0
) (
  input  logic clk,
  output logic done,
  output int unsigned errors
);

  localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned HOT_ADDRS = 4;

  logic             we;
  logic [AW-1:0]    waddr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] wmask;
  logic             rst_n;
  logic             re;
  logic [AW-1:0]    raddr;
  logic [WIDTH-1:0] rdata;

  nv_ram_1r1w #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH),
    .WRITE_MASK(WRITE_MASK)
  ) u_dut (
    .clk  (clk),
    .rst_n(rst_n),
    .we   (we),
    .waddr(waddr),
    .wdata(wdata),
    .wmask(wmask),
    .re   (re),
    .raddr(raddr),
    .rdata(rdata)
  );

  // REFERENCE
  // Words as the wrapper promises them: a read sees the memory before the write of its own
  // edge, and rdata holds between reads. Bits never written are not compared.
  logic [WIDTH-1:0] model_mem   [DEPTH];
  logic [WIDTH-1:0] model_known [DEPTH];
  logic [WIDTH-1:0] expect_data;
  logic [WIDTH-1:0] expect_known;
  logic [AW-1:0]    last_waddr;
  bit               last_partial;

  // STIMULUS
  int unsigned      read_pct;
  int unsigned      write_pct;
  logic [AW-1:0]    hot [HOT_ADDRS];
  int unsigned      cycle;
  int unsigned      compared;
  int unsigned      same_edge;
  int unsigned      held;
  int unsigned      partial_hits;

  function automatic logic [AW-1:0] pick_addr(logic [AW-1:0] other);
    int unsigned roll = $urandom_range(99);
    if (roll < 25) return other;
    if (roll < 60) return hot[$urandom_range(HOT_ADDRS - 1)];
    return AW'($urandom_range(DEPTH - 1));
  endfunction

  // Whole words, single fields and random bits
  function automatic logic [WIDTH-1:0] random_mask();
    int unsigned roll = $urandom_range(99);
    int unsigned low = $urandom_range(WIDTH - 1);
    int unsigned high = $urandom_range(WIDTH - 1, low);
    logic [WIDTH-1:0] field = '0;
    if (!WRITE_MASK || (roll < 20)) return '1;
    if (roll < 25) return '0;
    if (roll < 70) begin
      for (int unsigned bit_index = low; bit_index <= high; bit_index++) field[bit_index] = 1'b1;
      return field;
    end
    return random_word();
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] wide;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      wide = {wide[WIDTH-1:0], 32'($urandom())};
    end
    return wide[WIDTH-1:0];
  endfunction

  initial begin
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    wmask = '1;
    rst_n = 1'b0;
    last_partial = 1'b0;
    last_waddr = '0;
    partial_hits = 0;
    done = 1'b0;
    errors = 0;
    compared = 0;
    same_edge = 0;
    held = 0;
    expect_known = 1'b0;
    foreach (model_known[index]) model_known[index] = '0;
    foreach (hot[index]) hot[index] = AW'($urandom_range(DEPTH - 1));

    // MACRO CHOICE
    if (DEPTH * WIDTH <= 4096) begin
      if (EXPECT_MACRO != 0) begin
        $error("%0dx%0d: built from flops, expected macro kind %0d", DEPTH, WIDTH, EXPECT_MACRO);
        errors++;
      end
    end else if ((int'(u_dut.MACRO) + 1 != EXPECT_MACRO) || (u_dut.ROWS * u_dut.COLS != EXPECT_TILES)) begin
      $error("%0dx%0d: macro kind %0d in %0d tiles, expected kind %0d in %0d tiles", DEPTH, WIDTH,
             int'(u_dut.MACRO) + 1, u_dut.ROWS * u_dut.COLS, EXPECT_MACRO, EXPECT_TILES);
      errors++;
    end

    repeat (2) @(posedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      // phases of dense traffic, sparse reads and long idle spells
      if (cycle % 1000 == 0) begin
        case ($urandom_range(2))
          0: begin read_pct = 90; write_pct = 90; end
          1: begin read_pct = 30; write_pct = 70; end
          default: begin read_pct = 10; write_pct = 20; end
        endcase
      end
      @(negedge clk);
      we = ($urandom_range(99) < write_pct);
      re = ($urandom_range(99) < read_pct);
      waddr = pick_addr(raddr);
      raddr = pick_addr(waddr);
      wdata = random_word();
      wmask = random_mask();
      @(posedge clk);
      if (re) begin
        expect_known = model_known[raddr];
        expect_data = model_mem[raddr];
        if (we && (waddr == raddr)) same_edge++;
        if (last_partial && (last_waddr == raddr)) partial_hits++;
      end else if (expect_known != '0) begin
        held++;
      end
      last_partial = we && (wmask != '1);
      last_waddr = waddr;
      if (we) begin
        model_mem[waddr] = (wdata & wmask) | (model_mem[waddr] & ~wmask);
        model_known[waddr] = model_known[waddr] | wmask;
      end
      #1;
      if (expect_known != '0) begin
        compared++;
        if (((rdata ^ expect_data) & expect_known) !== '0) begin
          errors++;
          if (errors <= 10) begin
            $error("%0dx%0d cycle %0d: rdata %h, expected %h", DEPTH, WIDTH, cycle, rdata,
                   expect_data);
          end
        end
      end
    end
    $display("%0dx%0d: %0d reads compared, %0d beside a write of the same word, %0d held cycles, %0d after a masked write of the word",
             DEPTH, WIDTH, compared, same_edge, held, partial_hits);
    if ((same_edge == 0) || (held == 0) || (compared < CYCLES / 4) ||
        (WRITE_MASK && (partial_hits == 0))) begin
      $error("%0dx%0d: stimulus missed a case", DEPTH, WIDTH);
      errors++;
    end
    done = 1'b1;
  end

endmodule
