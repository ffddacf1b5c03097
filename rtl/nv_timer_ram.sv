// Timer table RAM whose read data includes a write made in the read cycle
module nv_timer_ram #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             we,
    input  logic [   AW-1:0] waddr,
    input  logic [WIDTH-1:0] wdata,
    input  logic             re,
    input  logic [   AW-1:0] raddr,
    output logic [WIDTH-1:0] rdata
);

  logic [WIDTH-1:0] ram_rdata;
  logic             bypass;
  logic [WIDTH-1:0] bypass_data;

  nv_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .re   (re),
      .raddr(raddr),
      .rdata(ram_rdata)
  );

  // WRITE-FIRST BYPASS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bypass <= 1'b0;
    end else if (re) begin
      bypass <= we && (waddr == raddr);
    end
  end

  always_ff @(posedge clk) begin
    if (re) begin
      bypass_data <= wdata;
    end
  end

  assign rdata = bypass ? bypass_data : ram_rdata;

endmodule
