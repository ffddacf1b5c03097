// QP queue of the scheduler: a RAM ring behind a short show-ahead head
module nv_scheduler_queue #(
    parameter int unsigned DEPTH = 4096,
    parameter int unsigned WIDTH = 12,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CW = $clog2(DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push_valid,
    input  logic [WIDTH-1:0] push_data,
    output logic             head_valid,
    input  logic             head_pop,
    output logic [WIDTH-1:0] head_data
);

  // Four head slots keep one pop a cycle going while a RAM read is in flight.
  localparam int unsigned HEAD_DEPTH = 4;
  localparam int unsigned HCW = $clog2(HEAD_DEPTH + 1);

  // RING STATE
  logic [   AW-1:0] write_ptr;
  logic [   AW-1:0] read_ptr;
  logic [   CW-1:0] ram_count;
  logic             read_pending;  // RAM word arrives this cycle
  logic             ram_we;
  logic             ram_re;
  logic [WIDTH-1:0] ram_rdata;

  // HEAD STATE
  logic [  HCW-1:0] head_count;
  logic             head_room;
  logic             head_push;
  logic             head_in_ready;
  logic [WIDTH-1:0] head_push_data;
  logic             bypass;

  // PUSH AND REFILL
  // A push skips the RAM only when nothing older is in the RAM or on its way out.
  assign head_room      = (32'(head_count) + 32'(read_pending)) < HEAD_DEPTH;
  assign bypass         = push_valid && (ram_count == '0) && !read_pending && head_room;
  assign ram_we         = push_valid && !bypass;
  assign ram_re         = (ram_count != '0) && head_room;
  assign head_push      = read_pending || bypass;
  assign head_push_data = read_pending ? ram_rdata : push_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr    <= '0;
      read_ptr     <= '0;
      ram_count    <= '0;
      read_pending <= 1'b0;
    end else begin
      if (ram_we) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (ram_re) begin
        read_ptr <= read_ptr + 1'b1;
      end
      ram_count    <= ram_count + CW'(ram_we) - CW'(ram_re);
      read_pending <= ram_re;
    end
  end

  // STORAGE
  nv_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .we   (ram_we),
      .waddr(write_ptr),
      .wdata(push_data),
      .re   (ram_re),
      .raddr(read_ptr),
      .rdata(ram_rdata)
  );

  // HEAD
  nv_fifo #(
      .T    (logic [WIDTH-1:0]),
      .DEPTH(HEAD_DEPTH)
  ) u_head (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (head_push),
      .in_ready (head_in_ready),
      .in_data  (head_push_data),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head_data),
      .count    (head_count)
  );

`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_no_overflow :
  assert property (ram_we |-> (32'(ram_count) < DEPTH));
  a_head_takes :
  assert property (head_push |-> head_in_ready);
  a_pop_valid :
  assert property (head_pop |-> head_valid);
`endif

endmodule
