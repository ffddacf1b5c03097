// Behavioural body shared by the simulation models of the fakeregfile macros
module nv_regfile_model #(
  parameter int unsigned DEPTH = 128,
  parameter int unsigned WIDTH = 64,
  localparam int unsigned AW = $clog2(DEPTH)
) (
  input  logic             rclk,
  input  logic             ren_in,
  input  logic [AW-1:0]    raddr_in,
  output logic [WIDTH-1:0] rdata_out,
  input  logic             wclk,
  input  logic             wen_in,
  input  logic [AW-1:0]    waddr_in,
  input  logic [WIDTH-1:0] wdata_in,
  input  logic [WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] mem [DEPTH];

  // WRITE PORT
  // The Liberty gives wmask_in no polarity, so a set bit is taken to write its data bit.
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  // READ PORT
  // The Liberty times rdata_out from rclk but says nothing of its value after a clock
  // without ren_in, or of a read of the word that the write port takes at the same edge.
  // Both give x here, so that a wrapper relying on either fails in simulation.
  always_ff @(posedge rclk) begin
    if (ren_in && !(wen_in && (waddr_in == raddr_in))) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

`ifndef SYNTHESIS
  a_raddr_known: assert property (@(posedge rclk) ren_in |-> !$isunknown(raddr_in));
`endif

endmodule
