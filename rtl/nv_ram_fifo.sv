// Show-ahead FIFO kept in a RAM, one push and one pop a cycle
module nv_ram_fifo #(
    parameter type T = logic [7:0],
    parameter int unsigned DEPTH = 64,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CW = $clog2(DEPTH + 2)
) (
    input  logic          clk,
    input  logic          rst_n,
    input  logic          in_valid,
    output logic          in_ready,
    input  T              in_data,
    output logic          out_valid,
    input  logic          out_ready,
    output T              out_data,
    output logic [CW-1:0] count       // entries held, output word included
);

  localparam int unsigned WIDTH = $bits(T);

  logic [   AW-1:0] wr_ptr;
  logic [   AW-1:0] rd_ptr;
  logic [   CW-1:0] stored;  // written and not yet read out of the RAM
  logic             push;
  logic             pop;
  logic             fetch;
  logic [WIDTH-1:0] rdata;

  assign in_ready = (stored != CW'(DEPTH));
  assign push     = in_valid && in_ready;
  assign pop      = out_valid && out_ready;
  assign fetch    = (stored != '0) && (!out_valid || pop);
  assign out_data = T'(rdata);
  assign count    = stored + CW'(out_valid);

  // POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr    <= '0;
      rd_ptr    <= '0;
      stored    <= '0;
      out_valid <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr <= (wr_ptr == AW'(DEPTH - 1)) ? '0 : wr_ptr + 1'b1;
      end
      if (fetch) begin
        rd_ptr <= (rd_ptr == AW'(DEPTH - 1)) ? '0 : rd_ptr + 1'b1;
      end
      stored    <= stored + CW'(push) - CW'(fetch);
      out_valid <= fetch || (out_valid && !pop);
    end
  end

  // STORAGE
  // The output word is the RAM's read register, held by not reading.
  nv_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .we   (push),
      .waddr(wr_ptr),
      .wdata(WIDTH'(in_data)),
      .re   (fetch),
      .raddr(rd_ptr),
      .rdata(rdata)
  );

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_ready);
  a_stored_range :
  assert property (@(posedge clk) disable iff (!rst_n) stored <= CW'(DEPTH));
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));
`endif

endmodule
