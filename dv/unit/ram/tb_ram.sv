// RAM wrapper shapes: flops, and each fakeregfile tiling in depth and width
module tb_ram;

  localparam int unsigned SHAPES = 10;

  logic clk = 1'b0;

  always #2 clk = !clk;

  logic        done   [SHAPES];
  int unsigned errors [SHAPES];

  // DEPTH x WIDTH, expected macro (1 128x64, 2 64x64, 3 32x46) and tile count
  tb_ram_shape #(.DEPTH(64),   .WIDTH(64),   .EXPECT_MACRO(0), .EXPECT_TILES(0))  u_flops (
    .clk(clk), .done(done[0]), .errors(errors[0]));
  tb_ram_shape #(.DEPTH(256),  .WIDTH(17),   .EXPECT_MACRO(1), .EXPECT_TILES(2))  u_rows (
    .clk(clk), .done(done[1]), .errors(errors[1]));
  tb_ram_shape #(.DEPTH(1090), .WIDTH(70),   .EXPECT_MACRO(1), .EXPECT_TILES(18)) u_odd_depth (
    .clk(clk), .done(done[2]), .errors(errors[2]));
  tb_ram_shape #(.DEPTH(64),   .WIDTH(100),  .EXPECT_MACRO(2), .EXPECT_TILES(2))  u_64x64 (
    .clk(clk), .done(done[3]), .errors(errors[3]));
  tb_ram_shape #(.DEPTH(8),    .WIDTH(1153), .EXPECT_MACRO(3), .EXPECT_TILES(26)) u_shallow (
    .clk(clk), .done(done[4]), .errors(errors[4]));
  tb_ram_shape #(.DEPTH(32),   .WIDTH(218),  .EXPECT_MACRO(3), .EXPECT_TILES(5))  u_32x46 (
    .clk(clk), .done(done[5]), .errors(errors[5]));
  tb_ram_shape #(.DEPTH(4096), .WIDTH(1),    .EXPECT_MACRO(0), .EXPECT_TILES(0))  u_limit (
    .clk(clk), .done(done[6]), .errors(errors[6]));

  // Write masks
  tb_ram_shape #(.DEPTH(64),   .WIDTH(48),   .EXPECT_MACRO(0), .EXPECT_TILES(0),
                 .WRITE_MASK(1)) u_mask_flops (.clk(clk), .done(done[7]), .errors(errors[7]));
  tb_ram_shape #(.DEPTH(256),  .WIDTH(100),  .EXPECT_MACRO(1), .EXPECT_TILES(4),
                 .WRITE_MASK(1)) u_mask_rows (.clk(clk), .done(done[8]), .errors(errors[8]));
  tb_ram_shape #(.DEPTH(32),   .WIDTH(150),  .EXPECT_MACRO(3), .EXPECT_TILES(4),
                 .WRITE_MASK(1)) u_mask_32x46 (.clk(clk), .done(done[9]), .errors(errors[9]));

  initial begin
    int unsigned total;
    wait (done.and());
    total = errors.sum();
    if (total == 0) $display("PASS");
    else $error("FAIL: %0d errors", total);
    $finish;
  end

  initial begin
    #10_000_000;
    $error("watchdog: shapes not done");
    $finish;
  end

endmodule
