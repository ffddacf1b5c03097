// Event output of the host interface, from QP commands and fetched send entries
module nv_host_ev_merge
  import nv_pkg::*;
#(
    parameter type ev_t = nv_event_t,
    parameter int unsigned CMD_DEPTH = 2,
    localparam int unsigned CREDIT_W = $clog2(CMD_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // QP commands, pushed against credits
    output logic [CREDIT_W-1:0] cmd_credit,
    input  logic                cmd_push,
    input  ev_t                 cmd_in,

    // Fetched entries
    input  logic fetch_valid,
    output logic fetch_ready,
    input  ev_t  fetch_ev,

    // To the event buffer
    output logic host_ev_valid,
    input  logic host_ev_ready,
    output ev_t  host_ev
);

  localparam int unsigned OUT_DEPTH = 2;

  // COMMAND QUEUE
  logic                           cmd_valid;
  logic                           cmd_ready;
  ev_t                            cmd_ev;
  logic                           cmd_in_ready;
  logic [           CREDIT_W-1:0] cmd_count;
  logic                           out_in_valid;
  logic                           out_in_ready;
  ev_t                            out_in;
  // The queue is paced by its in_ready, so its level is not read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;
  /* verilator lint_on UNUSEDSIGNAL */

  nv_fifo #(
      .T    (ev_t),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_ev (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cmd_push),
      .in_ready (cmd_in_ready),
      .in_data  (cmd_in),
      .out_valid(cmd_valid),
      .out_ready(cmd_ready),
      .out_data (cmd_ev),
      .count    (cmd_count)
  );

  assign cmd_credit   = CREDIT_W'(CMD_DEPTH) - cmd_count;

  // MERGE
  // QP commands go ahead of fetched entries. A QP's SEND_WQE events are only made after its
  // open was queued, and the events of a drained QP leave the fetch path before the drain ends.
  assign out_in_valid = cmd_valid || fetch_valid;
  assign out_in       = cmd_valid ? cmd_ev : fetch_ev;
  assign cmd_ready    = out_in_ready;
  assign fetch_ready  = out_in_ready && !cmd_valid;

  nv_fifo #(
      .T    (ev_t),
      .DEPTH(OUT_DEPTH)
  ) u_ev_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_in_valid),
      .in_ready (out_in_ready),
      .in_data  (out_in),
      .out_valid(host_ev_valid),
      .out_ready(host_ev_ready),
      .out_data (host_ev),
      .count    (out_count)
  );

`ifndef SYNTHESIS
  a_cmd_room :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_push |-> cmd_in_ready);
  a_host_ev_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    host_ev_valid && !host_ev_ready |=> host_ev_valid && $stable(
      host_ev
  ));
`endif

endmodule
