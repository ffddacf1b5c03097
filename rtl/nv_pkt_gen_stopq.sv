// Show-ahead FIFO in flip-flops whose entries are marked when their QP stops
module nv_pkt_gen_stopq
  import nv_pkg::*;
#(
    parameter type T = logic [7:0],
    parameter int unsigned DEPTH = 8,  // power of two
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input  logic clk,
    input  logic rst_n,
    input  logic in_valid,
    output logic in_ready,
    input  qpn_t in_qpn,
    input  T     in_data,
    output logic out_valid,
    input  logic out_ready,
    output T     out_data,
    output qpn_t out_qpn,
    output logic out_stop,

    // QP that stops now
    input logic stop_valid,
    input qpn_t stop_qpn
);

  T                 mem      [DEPTH];
  qpn_t             entry_qpn[DEPTH];
  logic [DEPTH-1:0] stopped;
  logic [   AW-1:0] wr_ptr;
  logic [   AW-1:0] rd_ptr;
  logic [     AW:0] count;
  logic             push;
  logic             pop;

  assign in_ready  = (count != (AW + 1)'(DEPTH));
  assign out_valid = (count != '0);
  assign out_data  = mem[rd_ptr];
  assign out_qpn   = entry_qpn[rd_ptr];
  assign out_stop  = stopped[rd_ptr];
  assign push      = in_valid && in_ready;
  assign pop       = out_valid && out_ready;

  // POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      wr_ptr <= wr_ptr + AW'(push);
      rd_ptr <= rd_ptr + AW'(pop);
      count  <= count + (AW + 1)'(push) - (AW + 1)'(pop);
    end
  end

  // STOP MARKS
  // Every entry of the stopping QP is marked, free entries too, which a push overwrites.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopped <= '0;
    end else begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        if (stop_valid && (entry_qpn[entry] == stop_qpn)) begin
          stopped[entry] <= 1'b1;
        end
      end
      if (push) begin
        stopped[wr_ptr] <= stop_valid && (in_qpn == stop_qpn);
      end
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    if (push) begin
      mem[wr_ptr]       <= in_data;
      entry_qpn[wr_ptr] <= in_qpn;
    end
  end

`ifndef SYNTHESIS
  a_depth_power_of_two :
  assert property (@(posedge clk) (DEPTH >= 2) && ((DEPTH & (DEPTH - 1)) == 0));
  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));
`endif

endmodule
