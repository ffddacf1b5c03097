// Free entry list of the event buffer with a prefetched allocation head
module nv_event_buffer_free #(
    parameter  int unsigned ENTRIES = 16384,
    localparam int unsigned ENTRY_W = $clog2(ENTRIES),
    localparam int unsigned FREE_W  = ENTRY_W + 1
) (
    input  logic               clk,
    input  logic               rst_n,
    output logic               alloc_valid,
    output logic [ENTRY_W-1:0] alloc_entry,
    input  logic               alloc_take,
    input  logic               free_valid,
    input  logic [ENTRY_W-1:0] free_entry,
    output logic [ FREE_W-1:0] free_count
);

  localparam int unsigned AHEAD = 4;  // prefetched entries
  localparam int unsigned AHEAD_W = $clog2(AHEAD + 1);

  // NEVER-USED ENTRIES
  // Entries not yet handed out since reset come from a counter, so the
  // entry RAMs need no clearing sweep.
  logic [ FREE_W-1:0] fresh_next;
  logic               fresh_left;

  // RETURNED ENTRIES
  logic [ENTRY_W-1:0] write_ptr;
  logic [ENTRY_W-1:0] read_ptr;
  logic [ FREE_W-1:0] ram_count;
  logic               read_pending;
  logic               ram_we;
  logic               ram_re;
  logic [ENTRY_W-1:0] ram_rdata;

  // PREFETCH
  logic [AHEAD_W-1:0] ahead_count;
  logic               ahead_room;
  logic               ahead_push;
  logic               ahead_in_ready;
  logic [ENTRY_W-1:0] ahead_push_entry;
  logic               push_fresh;
  logic               push_bypass;

  assign fresh_left = (fresh_next != FREE_W'(ENTRIES));
  assign ahead_room = (32'(ahead_count) + 32'(read_pending)) < AHEAD;

  // One prefetch push a cycle: a returning RAM read, else a never-used entry,
  // else a freed entry that would otherwise land in an empty RAM.
  assign push_fresh = !read_pending && fresh_left && ahead_room;
  assign push_bypass = !read_pending && !push_fresh && free_valid && (ram_count == '0) && ahead_room;
  assign ahead_push = read_pending || push_fresh || push_bypass;

  always_comb begin
    ahead_push_entry = free_entry;
    if (read_pending) begin
      ahead_push_entry = ram_rdata;
    end else if (push_fresh) begin
      ahead_push_entry = ENTRY_W'(fresh_next);
    end
  end

  assign ram_we = free_valid && !push_bypass;
  assign ram_re = !fresh_left && (ram_count != '0) && ahead_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_next   <= '0;
      write_ptr    <= '0;
      read_ptr     <= '0;
      ram_count    <= '0;
      read_pending <= 1'b0;
      free_count   <= FREE_W'(ENTRIES);
    end else begin
      if (push_fresh) begin
        fresh_next <= fresh_next + 1'b1;
      end
      if (ram_we) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (ram_re) begin
        read_ptr <= read_ptr + 1'b1;
      end
      ram_count    <= ram_count + FREE_W'(ram_we) - FREE_W'(ram_re);
      read_pending <= ram_re;
      free_count   <= free_count + FREE_W'(free_valid) - FREE_W'(alloc_take);
    end
  end

  nv_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(ENTRY_W)
  ) u_free_ram (
      .clk  (clk),
      .we   (ram_we),
      .waddr(write_ptr),
      .wdata(free_entry),
      .re   (ram_re),
      .raddr(read_ptr),
      .rdata(ram_rdata)
  );

  nv_fifo #(
      .T    (logic [ENTRY_W-1:0]),
      .DEPTH(AHEAD)
  ) u_ahead (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ahead_push),
      .in_ready (ahead_in_ready),
      .in_data  (ahead_push_entry),
      .out_valid(alloc_valid),
      .out_ready(alloc_take),
      .out_data (alloc_entry),
      .count    (ahead_count)
  );

`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [31:0] stock;  // entries held here, by place

  assign stock = ENTRIES - 32'(fresh_next) + 32'(ram_count) + 32'(ahead_count) + 32'(read_pending);

  a_take_valid :
  assert property (alloc_take |-> alloc_valid);
  a_prefetch_takes :
  assert property (ahead_push |-> ahead_in_ready);
  a_ram_no_overflow :
  assert property (ram_we |-> (32'(ram_count) < ENTRIES));
  a_count_matches_stock :
  assert property (32'(free_count) == stock);
  a_count_range :
  assert property (32'(free_count) <= ENTRIES);
`endif

endmodule
