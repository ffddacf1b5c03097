// Show-ahead FIFO in a RAM for the deeper queues of receive placement
module nv_rx_placement_rfifo #(
    parameter type T = logic [7:0],
    parameter int unsigned DEPTH = 16,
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
    output logic [CW-1:0] count       // held entries, the output word included
);

  localparam int unsigned WIDTH = $bits(T);

  logic [   AW-1:0] wr_ptr;
  logic [   AW-1:0] rd_ptr;
  logic [   CW-1:0] in_ram;  // written and not yet moved to the read register
  logic             push;
  logic             pop;
  logic             load;
  logic [WIDTH-1:0] rdata;

  assign in_ready = (in_ram != CW'(DEPTH));
  assign push     = in_valid && in_ready;
  assign pop      = out_valid && out_ready;
  assign load     = (in_ram != '0) && (!out_valid || pop);
  assign out_data = T'(rdata);
  assign count    = in_ram + CW'(out_valid);

  // POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr    <= '0;
      rd_ptr    <= '0;
      in_ram    <= '0;
      out_valid <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr <= (wr_ptr == AW'(DEPTH - 1)) ? '0 : wr_ptr + 1'b1;
      end
      if (load) begin
        rd_ptr <= (rd_ptr == AW'(DEPTH - 1)) ? '0 : rd_ptr + 1'b1;
      end
      in_ram    <= in_ram + CW'(push) - CW'(load);
      out_valid <= load || (out_valid && !pop);
    end
  end

  // STORAGE
  // The RAM's read register is the output word. It keeps its value while no
  // read is issued, so a stalled head needs no extra register.
  nv_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .we   (push),
      .waddr(wr_ptr),
      .wdata(WIDTH'(in_data)),
      .re   (load),
      .raddr(rd_ptr),
      .rdata(rdata)
  );

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> in_ready);
  a_ram_range :
  assert property (@(posedge clk) disable iff (!rst_n) in_ram <= CW'(DEPTH));
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));
`endif

endmodule
