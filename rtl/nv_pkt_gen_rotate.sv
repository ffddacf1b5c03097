// Byte rotator over one staging line in two stages
module nv_pkt_gen_rotate
  import nv_pkg::*;
  import nv_pkt_gen_pkg::*;
(
    input  logic                clk,
    input  logic                en,
    input  logic [  DATA_W-1:0] in_data,
    input  logic [LINE_LOG-1:0] in_rot,
    output logic [  DATA_W-1:0] out_data
);

  localparam int unsigned LOW_W = 4;  // second stage moves 0 to 15 bytes

  logic [2*DATA_W-1:0] doubled_in;
  logic [2*DATA_W-1:0] doubled_mid;
  logic [DATA_W-1:0]   mid_data;
  logic [LOW_W-1:0]    mid_rot;

  // Output byte b takes input byte (b + rot) mod 128.
  assign doubled_in = {in_data, in_data};

  always_ff @(posedge clk) begin
    if (en) begin
      mid_data <= doubled_in[128*in_rot[LINE_LOG-1:LOW_W]+:DATA_W];
      mid_rot  <= in_rot[LOW_W-1:0];
    end
  end

  assign doubled_mid = {mid_data, mid_data};

  always_ff @(posedge clk) begin
    if (en) begin
      out_data <= doubled_mid[8*mid_rot+:DATA_W];
    end
  end

endmodule
