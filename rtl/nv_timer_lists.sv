// Timer records on per-slot doubly linked lists, updated by a three-stage pipeline
module nv_timer_lists
  import nv_pkg::*;
#(
    parameter nv_cfg_t CFG = NV_CFG_DEFAULT,
    localparam int unsigned QW = (CFG.num_qp > 1) ? $clog2(CFG.num_qp) : 1,
    localparam int unsigned PW = QW + 1,  // list pointer: valid bit and QPN
    localparam int unsigned HAW = 9  // head address: coarse bit and slot
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    // Operation into stage 0, one a cycle
    input logic            op_valid,
    input logic            op_start,
    input logic            op_cancel,
    input logic            op_pop,
    input logic            op_load,
    input logic  [ QW-1:0] op_qpn,
    input gen_t            op_gen,
    input tick_t           op_deadline,
    input logic            op_coarse,
    input logic  [HAW-1:0] op_head,

    // Results of stage 2
    output logic                  load_done,
    output logic [   1:0][PW-1:0] load_head,
    output logic                  pop_done,
    output logic                  pop_hit,
    output logic                  expire_valid,
    output logic [QW-1:0]         expire_qpn,
    output gen_t                  expire_gen,

    // Head writes, watched by the walker
    output logic [1:0]          head_we,
    output logic [1:0][HAW-1:0] head_waddr,
    output logic [1:0][ PW-1:0] head_wdata,

    // Walker read of next pointers, data one cycle after chase_re
    input  logic          chase_re,
    input  logic          chase_set,
    input  logic [QW-1:0] chase_addr,
    output logic [PW-1:0] chase_next
);

  localparam int unsigned HEADS = 2 ** HAW;
  localparam int unsigned SWEEP = (CFG.num_qp > HEADS) ? CFG.num_qp : HEADS;
  localparam int unsigned SW = $clog2(SWEEP);

  typedef logic [QW-1:0] qp_t;

  typedef struct packed {
    logic valid;
    qp_t  qpn;
  } ptr_t;

  typedef struct packed {
    logic  armed;
    logic  set;     // list set holding the record
    logic  coarse;  // wheel holding the record
    tick_t deadline;
    gen_t  gen;
  } rec_t;

  localparam int unsigned RW = $bits(rec_t);
  localparam ptr_t PTR_NULL = '{valid: 1'b0, qpn: '0};

  function automatic logic [HAW-1:0] head_addr(input logic coarse, input tick_t deadline);
    return {coarse, coarse ? deadline[15:8] : deadline[7:0]};
  endfunction

  typedef struct packed {
    logic           start;
    logic           cancel;
    logic           pop;
    logic           load;
    qp_t            qpn;
    gen_t           gen;
    tick_t          deadline;
    logic           coarse;
    logic [HAW-1:0] head;
  } op_t;

  // STAGE REGISTERS
  logic                    s0_valid;
  op_t                     s0;
  logic                    s1_valid;
  op_t                     s1;
  logic                    s2_valid;
  logic                    s2_load;
  logic                    s2_pop;
  logic                    s2_hit;
  logic                    s2_expire;
  logic                    s2_unlink;
  logic                    s2_insert;
  qp_t                     s2_qpn;
  logic                    s2_old_set;
  logic [HAW-1:0]          s2_head_a;
  logic [HAW-1:0]          s2_head_b;
  logic                    s2_meta_we;
  rec_t                    s2_meta;
  gen_t                    s2_gen;

  // RAM PORTS
  logic                    meta_we;
  qp_t                     meta_waddr;
  rec_t                    meta_wdata;
  logic                    meta_re;
  rec_t                    meta_rdata;

  logic [    1:0]          head_re;
  logic [    1:0][HAW-1:0] head_raddr;
  ptr_t [    1:0]          head_rdata;
  logic [    1:0]          head_ram_we;
  logic [    1:0][HAW-1:0] head_ram_waddr;
  ptr_t [    1:0]          head_ram_wdata;

  logic [    1:0]          next_we;
  qp_t  [    1:0]          next_waddr;
  ptr_t [    1:0]          next_wdata;
  ptr_t [    1:0]          next_rdata;
  ptr_t [    1:0]          chase_rdata;

  logic [    1:0]          prev_we;
  qp_t  [    1:0]          prev_waddr;
  ptr_t [    1:0]          prev_wdata;
  ptr_t [    1:0]          prev_rdata;

  // INIT SWEEP
  logic [ SW-1:0]          sweep_idx;
  logic                    sweeping;

  assign sweeping = !init_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_idx <= '0;
      init_done <= 1'b0;
    end else if (sweeping) begin
      sweep_idx <= sweep_idx + 1'b1;
      if (sweep_idx == SW'(SWEEP - 1)) begin
        init_done <= 1'b1;
      end
    end
  end

  // STAGE 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      {s0_valid, s1_valid, s2_valid} <= '0;
    end else begin
      {s0_valid, s1_valid, s2_valid} <= {op_valid, s0_valid, s1_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid) begin
      s0 <= '{
          start: op_start,
          cancel: op_cancel,
          pop: op_pop,
          load: op_load,
          qpn: op_qpn,
          gen: op_gen,
          deadline: op_deadline,
          coarse: op_coarse,
          head: op_head
      };
    end
  end

  assign meta_re = s0_valid && !s0.load;

  // STAGE 1
  rec_t           rec;
  logic           hit;
  logic           unlink;
  logic           insert;
  logic [HAW-1:0] head_a;
  logic [HAW-1:0] head_b;
  logic           s1_meta_we;
  rec_t           s1_meta;

  // The record read in stage 0 misses the stage 2 write of this cycle.
  assign rec = (s2_valid && s2_meta_we && (s2_qpn == s1.qpn)) ? s2_meta : meta_rdata;

  // A pop takes the record if it is still due in the walked slot, whichever set
  // it is on; the walker's chase may be stale.
  assign head_a = head_addr(rec.coarse, rec.deadline);
  assign hit    = rec.armed && (head_a == s1.head);
  assign unlink = rec.armed && (s1.start || s1.cancel || (s1.pop && hit));
  assign insert = s1.start || (s1.pop && hit && s1.head[HAW-1]);
  assign head_b = s1.start ? head_addr(s1.coarse, s1.deadline) : {1'b0, rec.deadline[7:0]};

  always_comb begin
    s1_meta_we = s1.start || s1.cancel || (s1.pop && hit);
    s1_meta    = rec;
    if (s1.start) begin
      s1_meta = '{
          armed: 1'b1,
          set: !rec.set,
          coarse: s1.coarse,
          deadline: s1.deadline,
          gen: s1.gen
      };
    end else if (s1.pop && s1.head[HAW-1]) begin
      s1_meta.set    = !rec.set;
      s1_meta.coarse = 1'b0;
    end else begin
      s1_meta.armed = 1'b0;
    end
  end

  for (genvar k = 0; k < 2; k++) begin : g_s1_read
    assign head_re[k]    = s1_valid;
    assign head_raddr[k] = s1.load ? s1.head : (rec.set == 1'(k)) ? head_a : head_b;
  end

  always_ff @(posedge clk) begin
    if (s0_valid) begin
      s1 <= s0;
    end
  end

  // STAGE 2
  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_load    <= s1.load;
      s2_pop     <= s1.pop;
      s2_hit     <= hit;
      s2_expire  <= s1.pop && hit && !s1.head[HAW-1];
      s2_unlink  <= unlink && !s1.load;
      s2_insert  <= insert && !s1.load;
      s2_qpn     <= s1.qpn;
      s2_old_set <= rec.set;
      s2_head_a  <= head_a;
      s2_head_b  <= head_b;
      s2_meta_we <= s1_meta_we && !s1.load;
      s2_meta    <= s1_meta;
      s2_gen     <= rec.gen;
    end
  end

  // Every read of stage 1 sees the stage 2 write of its own cycle through the
  // bypass, so the values below are exact.
  ptr_t head_at_a;
  ptr_t head_at_b;
  ptr_t next_ptr;
  ptr_t prev_ptr;
  ptr_t self_ptr;
  logic is_head;

  assign head_at_a = head_rdata[s2_old_set];
  assign head_at_b = head_rdata[!s2_old_set];
  assign next_ptr  = next_rdata[s2_old_set];
  assign prev_ptr  = prev_rdata[s2_old_set];
  assign self_ptr  = '{valid: 1'b1, qpn: s2_qpn};
  assign is_head   = (head_at_a == self_ptr);

  // LIST WRITES
  // Unlink touches the old set and insert the other one, so each RAM takes
  // at most one write a cycle.
  for (genvar k = 0; k < 2; k++) begin : g_list_write
    logic unlink_here;
    logic insert_here;

    assign unlink_here = s2_valid && s2_unlink && (s2_old_set == 1'(k));
    assign insert_here = s2_valid && s2_insert && (s2_old_set != 1'(k));

    always_comb begin
      head_ram_we[k]    = 1'b0;
      head_ram_waddr[k] = s2_head_b;
      head_ram_wdata[k] = self_ptr;
      next_we[k]        = 1'b0;
      next_waddr[k]     = s2_qpn;
      next_wdata[k]     = head_at_b;
      prev_we[k]        = 1'b0;
      prev_waddr[k]     = head_at_b.qpn;
      prev_wdata[k]     = self_ptr;
      if (unlink_here) begin
        head_ram_we[k]    = is_head;
        head_ram_waddr[k] = s2_head_a;
        head_ram_wdata[k] = next_ptr;
        next_we[k]        = !is_head;
        next_waddr[k]     = prev_ptr.qpn;
        next_wdata[k]     = next_ptr;
        prev_we[k]        = next_ptr.valid;
        prev_waddr[k]     = next_ptr.qpn;
        prev_wdata[k]     = is_head ? PTR_NULL : prev_ptr;
      end else if (insert_here) begin
        head_ram_we[k] = 1'b1;
        next_we[k]     = 1'b1;
        prev_we[k]     = head_at_b.valid;
      end
      if (sweeping) begin
        head_ram_we[k]    = (32'(sweep_idx) < HEADS);
        head_ram_waddr[k] = HAW'(sweep_idx);
        head_ram_wdata[k] = PTR_NULL;
      end
    end

    assign head_we[k]    = head_ram_we[k] && !sweeping;
    assign head_waddr[k] = head_ram_waddr[k];
    assign head_wdata[k] = head_ram_wdata[k];
  end

  always_comb begin
    meta_we    = s2_valid && s2_meta_we;
    meta_waddr = s2_qpn;
    meta_wdata = s2_meta;
    if (sweeping) begin
      meta_we    = (32'(sweep_idx) < CFG.num_qp);
      meta_waddr = QW'(sweep_idx);
      meta_wdata = '0;
    end
  end

  // RESULTS
  assign load_done    = s2_valid && s2_load;
  assign load_head    = head_rdata;
  assign pop_done     = s2_valid && s2_pop;
  assign pop_hit      = s2_hit;
  assign expire_valid = s2_valid && s2_expire;
  assign expire_qpn   = s2_qpn;
  assign expire_gen   = s2_gen;

  // TABLES
  nv_timer_ram #(
      .DEPTH(CFG.num_qp),
      .WIDTH(RW)
  ) u_meta (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (meta_we),
      .waddr(meta_waddr),
      .wdata(meta_wdata),
      .re   (meta_re),
      .raddr(s0.qpn),
      .rdata(meta_rdata)
  );

  logic chase_set_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chase_set_q <= 1'b0;
    end else if (chase_re) begin
      chase_set_q <= chase_set;
    end
  end

  assign chase_next = chase_rdata[chase_set_q];

  for (genvar k = 0; k < 2; k++) begin : g_set
    nv_timer_ram #(
        .DEPTH(HEADS),
        .WIDTH(PW)
    ) u_head (
        .clk  (clk),
        .rst_n(rst_n),
        .we   (head_ram_we[k]),
        .waddr(head_ram_waddr[k]),
        .wdata(head_ram_wdata[k]),
        .re   (head_re[k]),
        .raddr(head_raddr[k]),
        .rdata(head_rdata[k])
    );

    nv_timer_ram #(
        .DEPTH(CFG.num_qp),
        .WIDTH(PW)
    ) u_next (
        .clk  (clk),
        .rst_n(rst_n),
        .we   (next_we[k]),
        .waddr(next_waddr[k]),
        .wdata(next_wdata[k]),
        .re   (s1_valid),
        .raddr(s1.qpn),
        .rdata(next_rdata[k])
    );

    // Copy of the next pointers for the walker's read port
    nv_timer_ram #(
        .DEPTH(CFG.num_qp),
        .WIDTH(PW)
    ) u_next_walk (
        .clk  (clk),
        .rst_n(rst_n),
        .we   (next_we[k]),
        .waddr(next_waddr[k]),
        .wdata(next_wdata[k]),
        .re   (chase_re && (chase_set == 1'(k))),
        .raddr(chase_addr),
        .rdata(chase_rdata[k])
    );

    nv_timer_ram #(
        .DEPTH(CFG.num_qp),
        .WIDTH(PW)
    ) u_prev (
        .clk  (clk),
        .rst_n(rst_n),
        .we   (prev_we[k]),
        .waddr(prev_waddr[k]),
        .wdata(prev_wdata[k]),
        .re   (s1_valid),
        .raddr(s1.qpn),
        .rdata(prev_rdata[k])
    );
  end

`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_no_op_in_sweep :
  assert property (sweeping |-> !op_valid);
  a_one_kind :
  assert property (op_valid |-> $onehot({op_start, op_cancel, op_pop, op_load}));
  a_qpn_range :
  assert property (op_valid && !op_load |-> (32'(op_qpn) < CFG.num_qp));
  // An armed record is on the list its record names: it is the head or has a
  // predecessor.
  a_unlink_linked :
  assert property (s2_valid && s2_unlink && !is_head |-> prev_ptr.valid && head_at_a.valid);
  a_insert_not_self :
  assert property (s2_valid && s2_insert |-> head_at_b != self_ptr);
  a_next_not_self :
  assert property (s2_valid && s2_unlink |-> next_ptr != self_ptr);
`endif

endmodule
