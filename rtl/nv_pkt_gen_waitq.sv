// In-order marks, each answered once the read IDs it waits for have cleared
module nv_pkt_gen_waitq #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned NID = 8,
    parameter type data_t = logic,
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // New mark and the IDs it waits for
    input logic            mark_valid,
    input data_t           mark_data,
    input logic  [NID-1:0] mark_wait,

    // IDs whose wait ends in this cycle
    input logic [NID-1:0] clear,

    // Head of the queue, and a hold on it from outside
    output data_t head_data,
    input  logic  head_hold,

    // Answer, one cycle after the head leaves
    output logic  done_valid,
    output data_t done_data
);

  logic                       entry_valid[DEPTH];
  data_t                      entry_data [DEPTH];
  logic  [DEPTH-1:0][NID-1:0] entry_wait;
  logic  [   AW-1:0]          head;
  logic  [   AW-1:0]          tail;
  logic                       pop;

  assign head_data = entry_data[head];
  assign pop       = entry_valid[head] && (entry_wait[head] == '0) && !head_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head       <= '0;
      tail       <= '0;
      done_valid <= 1'b0;
      for (int entry = 0; entry < DEPTH; entry++) begin
        entry_valid[entry] <= 1'b0;
      end
    end else begin
      done_valid <= pop;
      if (pop) begin
        entry_valid[head] <= 1'b0;
        head              <= head + 1'b1;
      end
      if (mark_valid) begin
        entry_valid[tail] <= 1'b1;
        tail              <= tail + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      done_data <= entry_data[head];
    end
    for (int entry = 0; entry < DEPTH; entry++) begin
      entry_wait[entry] <= entry_wait[entry] & ~clear;
    end
    if (mark_valid) begin
      entry_data[tail] <= mark_data;
      entry_wait[tail] <= mark_wait;
    end
  end

`ifndef SYNTHESIS
  a_depth_pow2 :
  assert property (@(posedge clk) disable iff (!rst_n) (2 ** AW) == DEPTH);
  a_mark_room :
  assert property (@(posedge clk) disable iff (!rst_n) mark_valid |-> !entry_valid[tail]);
  // A waiting mark only loses IDs, so it is answered only when every ID it took has cleared.
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_wait_check
    a_wait_only_clears :
    assert property (@(posedge clk) disable iff (!rst_n)
      entry_valid[entry] && !(pop && (head == AW'(entry))) |=>
          entry_valid[entry] && ((entry_wait[entry] & ~$past(
        entry_wait[entry]
    )) == '0));
  end
`endif

endmodule
