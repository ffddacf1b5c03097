// Queue in a RAM ring behind a short show-ahead head, written directly while the ring is empty
module nv_ram_queue #(
    parameter int unsigned DEPTH = 4096,
    parameter int unsigned WIDTH = 12,
    parameter int unsigned HEAD_DEPTH = 4,
    parameter bit REFILL_ON_POP = 1'b0,  // a read may take the head slot a pop frees in its cycle
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CW = $clog2(DEPTH + 1),
    localparam int unsigned HCW = $clog2(HEAD_DEPTH + 1),
    localparam int unsigned NW = $clog2(DEPTH + HEAD_DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push_valid,
    input  logic [WIDTH-1:0] push_data,
    output logic             head_valid,
    input  logic             head_pop,
    output logic [WIDTH-1:0] head_data,
    output logic [   NW-1:0] count        // entries held
);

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
  logic [     31:0] head_used;  // head entries and the RAM word on its way
  logic             head_room;
  logic             freed;  // a slot this pop frees, if a refill may count on it
  logic             head_push;
  logic             head_in_ready;
  logic [WIDTH-1:0] head_push_data;
  logic             bypass;

  // PUSH AND REFILL
  // A push skips the RAM only when nothing older is in the RAM or on its way out.
  assign head_used      = 32'(head_count) + 32'(read_pending);
  assign head_room      = head_used < HEAD_DEPTH;
  assign freed          = REFILL_ON_POP && head_pop;
  assign bypass         = push_valid && (ram_count == '0) && !read_pending && head_room;
  assign ram_we         = push_valid && !bypass;
  assign ram_re         = (ram_count != '0) && (head_used - 32'(freed) < HEAD_DEPTH);
  assign head_push      = read_pending || bypass;
  assign head_push_data = read_pending ? ram_rdata : push_data;
  assign count          = NW'(ram_count) + NW'(read_pending) + NW'(head_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr    <= '0;
      read_ptr     <= '0;
      ram_count    <= '0;
      read_pending <= 1'b0;
    end else begin
      if (ram_we) begin
        write_ptr <= (write_ptr == AW'(DEPTH - 1)) ? '0 : write_ptr + 1'b1;
      end
      if (ram_re) begin
        read_ptr <= (read_ptr == AW'(DEPTH - 1)) ? '0 : read_ptr + 1'b1;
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
