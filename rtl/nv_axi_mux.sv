// AXI4 master arbiter for the host interface, generator and placement
module nv_axi_mux
  import nv_pkg::*;
#(
    // The arbiter has no table to size and keeps CFG for the common parameter list.
    /* verilator lint_off UNUSEDPARAM */
    parameter nv_cfg_t CFG = NV_CFG_DEFAULT,
    /* verilator lint_on UNUSEDPARAM */
    parameter type a_t = nv_axi_a_t,
    parameter type w_t = nv_axi_w_t,
    parameter type b_t = nv_axi_b_t,
    parameter type r_t = nv_axi_r_t
) (
    input logic clk,
    input logic rst_n,

    // Read sources
    input  logic gen_ar_valid,
    output logic gen_ar_ready,
    input  a_t   gen_ar,
    output logic gen_r_valid,
    input  logic gen_r_ready,
    output r_t   gen_r,
    input  logic wq_ar_valid,
    output logic wq_ar_ready,
    input  a_t   wq_ar,
    output logic wq_r_valid,
    input  logic wq_r_ready,
    output r_t   wq_r,
    input  logic cpl_ar_valid,
    output logic cpl_ar_ready,
    input  a_t   cpl_ar,
    output logic cpl_r_valid,
    input  logic cpl_r_ready,
    output r_t   cpl_r,

    // Write sources
    input  logic pl_aw_valid,
    output logic pl_aw_ready,
    input  a_t   pl_aw,
    input  logic pl_w_valid,
    output logic pl_w_ready,
    input  w_t   pl_w,
    output logic pl_b_valid,
    input  logic pl_b_ready,
    output b_t   pl_b,
    input  logic cpl_aw_valid,
    output logic cpl_aw_ready,
    input  a_t   cpl_aw,
    input  logic cpl_w_valid,
    output logic cpl_w_ready,
    input  w_t   cpl_w,
    output logic cpl_b_valid,
    input  logic cpl_b_ready,
    output b_t   cpl_b,

    // Host memory master
    output logic                m_axi_awvalid,
    input  logic                m_axi_awready,
    output logic [AXI_ID_W-1:0] m_axi_awid,
    output logic [  ADDR_W-1:0] m_axi_awaddr,
    output logic [         7:0] m_axi_awlen,
    output logic [         2:0] m_axi_awsize,
    output logic [         1:0] m_axi_awburst,
    output logic                m_axi_wvalid,
    input  logic                m_axi_wready,
    output logic [  DATA_W-1:0] m_axi_wdata,
    output logic [  KEEP_W-1:0] m_axi_wstrb,
    output logic                m_axi_wlast,
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,
    input  logic [AXI_ID_W-1:0] m_axi_bid,
    input  logic [         1:0] m_axi_bresp,
    output logic                m_axi_arvalid,
    input  logic                m_axi_arready,
    output logic [AXI_ID_W-1:0] m_axi_arid,
    output logic [  ADDR_W-1:0] m_axi_araddr,
    output logic [         7:0] m_axi_arlen,
    output logic [         2:0] m_axi_arsize,
    output logic [         1:0] m_axi_arburst,
    input  logic                m_axi_rvalid,
    output logic                m_axi_rready,
    input  logic [AXI_ID_W-1:0] m_axi_rid,
    input  logic [  DATA_W-1:0] m_axi_rdata,
    input  logic [         1:0] m_axi_rresp,
    input  logic                m_axi_rlast
);

  localparam int unsigned NUM_RD = 3;
  localparam int unsigned RD_GEN = 0;
  localparam int unsigned RD_WQ = 1;
  localparam int unsigned RD_CPL = 2;
  localparam logic [NUM_RD-1:0] GRANT_WQ = NUM_RD'(1) << RD_WQ;
  localparam logic [NUM_RD-1:0] GRANT_CPL = NUM_RD'(1) << RD_CPL;
  localparam int unsigned NUM_WR = 2;
  localparam int unsigned WR_PL = 0;
  localparam int unsigned WR_CPL = 1;
  localparam int unsigned ORDER_DEPTH = 4;  // write bursts granted ahead of their data
  localparam int unsigned ORDER_CW = $clog2(ORDER_DEPTH + 1);
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam axi_id_t GEN_ID_END = 6'h30;  // generator reads use IDs below this

  // RESPONSE READIES
  // The response readies are held low until the first clock edge after reset, because the
  // response registers cannot take a beat while rst_n holds them.
  logic out_of_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset <= 1'b0;
    end else begin
      out_of_reset <= 1'b1;
    end
  end

  // ROUND ROBIN
  // Grant the lowest requester above the last grant, else the lowest one. The two write
  // requesters go through it with a third that never requests, which grants the same.
  function automatic logic [NUM_RD-1:0] pick(input logic [NUM_RD-1:0] request,
                                             input logic [NUM_RD-1:0] last);
    logic [NUM_RD-1:0] above;
    logic [NUM_RD-1:0] pool;
    above = ~((last << 1) - NUM_RD'(1));
    pool  = ((request & above) != '0) ? (request & above) : request;
    return pool & (~pool + NUM_RD'(1));
  endfunction

  // READ ADDRESS
  logic [NUM_RD-1:0] rd_request;
  logic [NUM_RD-1:0] rd_grant;
  logic [NUM_RD-1:0] rd_last;
  logic              ar_free;
  logic              ar_take;
  logic              ar_q_valid;
  a_t                ar_q;
  a_t                ar_pick;

  assign rd_request   = {cpl_ar_valid, wq_ar_valid, gen_ar_valid};
  assign rd_grant     = pick(rd_request, rd_last);
  assign ar_free      = !ar_q_valid || m_axi_arready;
  assign ar_take      = ar_free && (rd_request != '0);
  assign gen_ar_ready = ar_free && rd_grant[RD_GEN];
  assign wq_ar_ready  = ar_free && rd_grant[RD_WQ];
  assign cpl_ar_ready = ar_free && rd_grant[RD_CPL];

  // The grant is one-hot or zero, and an idle grant picks the generator.
  always_comb begin
    unique case (rd_grant)
      GRANT_WQ:  ar_pick = wq_ar;
      GRANT_CPL: ar_pick = cpl_ar;
      default:   ar_pick = gen_ar;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_q_valid <= 1'b0;
      rd_last    <= NUM_RD'(1) << (NUM_RD - 1);
    end else begin
      if (ar_free) begin
        ar_q_valid <= ar_take;
      end
      if (ar_take) begin
        rd_last <= rd_grant;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_take) begin
      ar_q <= ar_pick;
    end
  end

  assign m_axi_arvalid = ar_q_valid;
  assign m_axi_arid    = ar_q.id;
  assign m_axi_araddr  = ar_q.addr;
  assign m_axi_arlen   = ar_q.len;
  assign m_axi_arsize  = 3'(BEAT_LOG);
  assign m_axi_arburst = BURST_INCR;

  // READ DATA
  // The destination is decoded when the beat is taken. An ID outside the
  // map goes nowhere and is dropped, so a stray beat cannot stall the bus.
  logic              r_q_valid;
  r_t                r_q;
  r_t                r_in;
  logic [NUM_RD-1:0] r_in_dest;
  logic [NUM_RD-1:0] r_dest;
  logic              r_dest_ready;
  logic              r_take;

  always_comb begin
    r_in      = '0;
    r_in.id   = m_axi_rid;
    r_in.data = m_axi_rdata;
    r_in.resp = m_axi_rresp;
    r_in.last = m_axi_rlast;
  end

  always_comb begin
    r_in_dest = '0;
    if (m_axi_rid < GEN_ID_END) begin
      r_in_dest[RD_GEN] = 1'b1;
    end
    if (m_axi_rid == AXI_ID_WQE_FETCH) begin
      r_in_dest[RD_WQ] = 1'b1;
    end
    if (m_axi_rid == AXI_ID_WRID_READ) begin
      r_in_dest[RD_CPL] = 1'b1;
    end
  end

  assign r_dest_ready = (r_dest & {cpl_r_ready, wq_r_ready, gen_r_ready}) == r_dest;
  assign m_axi_rready = out_of_reset && (!r_q_valid || r_dest_ready);
  assign r_take       = m_axi_rvalid && m_axi_rready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_q_valid <= 1'b0;
      r_dest    <= '0;
    end else if (m_axi_rready) begin
      r_q_valid <= m_axi_rvalid;
      r_dest    <= m_axi_rvalid ? r_in_dest : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (r_take) begin
      r_q <= r_in;
    end
  end

  assign gen_r_valid = r_q_valid && r_dest[RD_GEN];
  assign wq_r_valid  = r_q_valid && r_dest[RD_WQ];
  assign cpl_r_valid = r_q_valid && r_dest[RD_CPL];
  assign gen_r       = r_q;
  assign wq_r        = r_q;
  assign cpl_r       = r_q;

  // WRITE ADDRESS
  logic [  NUM_WR-1:0] wr_request;
  logic [  NUM_WR-1:0] wr_grant;
  logic [  NUM_WR-1:0] wr_last;
  logic                aw_free;
  logic                aw_take;
  logic                aw_q_valid;
  a_t                  aw_q;
  logic                order_in_ready;
  logic                order_out_valid;
  logic                order_out_cpl;  // head burst belongs to the completion writer
  logic                order_pop;
  logic [ORDER_CW-1:0] order_count;

  assign wr_request   = {cpl_aw_valid, pl_aw_valid};
  assign wr_grant     = NUM_WR'(pick(NUM_RD'(wr_request), NUM_RD'(wr_last)));
  assign aw_free      = (!aw_q_valid || m_axi_awready) && order_in_ready;
  assign aw_take      = aw_free && (wr_request != '0);
  assign pl_aw_ready  = aw_free && wr_grant[WR_PL];
  assign cpl_aw_ready = aw_free && wr_grant[WR_CPL];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_q_valid <= 1'b0;
      wr_last    <= NUM_WR'(1) << (NUM_WR - 1);
    end else begin
      if (m_axi_awready || !aw_q_valid) begin
        aw_q_valid <= aw_take;
      end
      if (aw_take) begin
        wr_last <= wr_grant;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) begin
      aw_q <= wr_grant[WR_CPL] ? cpl_aw : pl_aw;
    end
  end

  assign m_axi_awvalid = aw_q_valid;
  assign m_axi_awid    = aw_q.id;
  assign m_axi_awaddr  = aw_q.addr;
  assign m_axi_awlen   = aw_q.len;
  assign m_axi_awsize  = 3'(BEAT_LOG);
  assign m_axi_awburst = BURST_INCR;

  // WRITE DATA ORDER
  nv_fifo #(
      .T    (logic),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_take),
      .in_ready (order_in_ready),
      .in_data  (wr_grant[WR_CPL]),
      .out_valid(order_out_valid),
      .out_ready(order_pop),
      .out_data (order_out_cpl),
      .count    (order_count)
  );

  // WRITE DATA
  logic w_free;
  logic w_src_valid;
  logic w_take;
  logic w_q_valid;
  w_t   w_pick;
  w_t   w_q;

  assign w_free      = !w_q_valid || m_axi_wready;
  assign w_src_valid = order_out_cpl ? cpl_w_valid : pl_w_valid;
  assign w_pick      = order_out_cpl ? cpl_w : pl_w;
  assign w_take      = order_out_valid && w_src_valid && w_free;
  assign pl_w_ready  = order_out_valid && !order_out_cpl && w_free;
  assign cpl_w_ready = order_out_valid && order_out_cpl && w_free;
  assign order_pop   = w_take && w_pick.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_q_valid <= 1'b0;
    end else if (w_free) begin
      w_q_valid <= w_take;
    end
  end

  always_ff @(posedge clk) begin
    if (w_take) begin
      w_q <= w_pick;
    end
  end

  assign m_axi_wvalid = w_q_valid;
  assign m_axi_wdata  = w_q.data;
  assign m_axi_wstrb  = w_q.strb;
  assign m_axi_wlast  = w_q.last;

  // WRITE RESPONSE
  logic              b_q_valid;
  b_t                b_q;
  b_t                b_in;
  logic [NUM_WR-1:0] b_in_dest;
  logic [NUM_WR-1:0] b_dest;
  logic              b_dest_ready;
  logic              b_take;

  always_comb begin
    b_in      = '0;
    b_in.id   = m_axi_bid;
    b_in.resp = m_axi_bresp;
  end

  assign b_in_dest[WR_PL]  = (m_axi_bid == AXI_ID_PLACEMENT);
  assign b_in_dest[WR_CPL] = (m_axi_bid == AXI_ID_CQE_WRITE);
  assign b_dest_ready      = (b_dest & {cpl_b_ready, pl_b_ready}) == b_dest;
  assign m_axi_bready      = out_of_reset && (!b_q_valid || b_dest_ready);
  assign b_take            = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_q_valid <= 1'b0;
      b_dest    <= '0;
    end else if (m_axi_bready) begin
      b_q_valid <= m_axi_bvalid;
      b_dest    <= m_axi_bvalid ? b_in_dest : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (b_take) begin
      b_q <= b_in;
    end
  end

  assign pl_b_valid  = b_q_valid && b_dest[WR_PL];
  assign cpl_b_valid = b_q_valid && b_dest[WR_CPL];
  assign pl_b        = b_q;
  assign cpl_b       = b_q;

`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  property held(valid, ready, data);
    valid && !ready |=> valid && $stable(
        data
    );
  endproperty

  // Write bursts granted but not yet sent out in full on the W channel
  int unsigned aw_ahead;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_ahead <= 0;
    end else begin
      aw_ahead <= aw_ahead + 32'(aw_take) - 32'(m_axi_wvalid && m_axi_wready && m_axi_wlast);
    end
  end

  // Response routing
  a_r_id_known :
  assert property (m_axi_rvalid |-> (m_axi_rid < GEN_ID_END) || (m_axi_rid == AXI_ID_WQE_FETCH) ||
    (m_axi_rid == AXI_ID_WRID_READ));
  a_b_id_known :
  assert property (m_axi_bvalid |-> (m_axi_bid == AXI_ID_PLACEMENT) ||
    (m_axi_bid == AXI_ID_CQE_WRITE));
  a_rd_one_grant :
  assert property ($onehot0(rd_grant));
  a_r_one_dest :
  assert property ($onehot0(r_dest));
  a_sources_take_r :
  assert property ((gen_r_valid |-> gen_r_ready) and (wq_r_valid |-> wq_r_ready) and
    (cpl_r_valid |-> cpl_r_ready));
  a_sources_take_b :
  assert property ((pl_b_valid |-> pl_b_ready) and(cpl_b_valid |-> cpl_b_ready));

  // Write address ahead of write data
  a_w_after_aw :
  assert property (m_axi_wvalid |-> aw_ahead > 0);
  a_order_count :
  assert property (32'(order_count) <= ORDER_DEPTH);

  // Master handshakes
  a_ar_held :
  assert property (held(
      m_axi_arvalid,
      m_axi_arready,
      {
        m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst
      }
  ));
  a_aw_held :
  assert property (held(
      m_axi_awvalid,
      m_axi_awready,
      {
        m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst
      }
  ));
  a_w_held :
  assert property (held(m_axi_wvalid, m_axi_wready, {m_axi_wdata, m_axi_wstrb, m_axi_wlast}));
  a_ar_aligned :
  assert property (m_axi_arvalid |-> (m_axi_araddr[BEAT_LOG-1:0] == '0) && (m_axi_arlen < 8'd32) &&
    ({1'b0, m_axi_araddr[11:BEAT_LOG]} + 6'(m_axi_arlen) < 6'd32));
  a_aw_aligned :
  assert property (m_axi_awvalid |-> (m_axi_awaddr[BEAT_LOG-1:0] == '0) && (m_axi_awlen < 8'd32) &&
    ({1'b0, m_axi_awaddr[11:BEAT_LOG]} + 6'(m_axi_awlen) < 6'd32));

  // Source handshakes
  a_gen_ar_held :
  assert property (held(gen_ar_valid, gen_ar_ready, gen_ar));
  a_wq_ar_held :
  assert property (held(wq_ar_valid, wq_ar_ready, wq_ar));
  a_cpl_ar_held :
  assert property (held(cpl_ar_valid, cpl_ar_ready, cpl_ar));
  a_pl_aw_held :
  assert property (held(pl_aw_valid, pl_aw_ready, pl_aw));
  a_cpl_aw_held :
  assert property (held(cpl_aw_valid, cpl_aw_ready, cpl_aw));
  a_pl_w_held :
  assert property (held(pl_w_valid, pl_w_ready, pl_w));
  a_cpl_w_held :
  assert property (held(cpl_w_valid, cpl_w_ready, cpl_w));
  a_read_ids :
  assert property ((gen_ar_valid |-> gen_ar.id < GEN_ID_END) and
    (wq_ar_valid |-> wq_ar.id == AXI_ID_WQE_FETCH) and
    (cpl_ar_valid |-> cpl_ar.id == AXI_ID_WRID_READ));
  a_write_ids :
  assert property ((pl_aw_valid |-> pl_aw.id == AXI_ID_PLACEMENT) and
    (cpl_aw_valid |-> cpl_aw.id == AXI_ID_CQE_WRITE));

  // Reset
  a_no_ready_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !m_axi_rready && !m_axi_bready);
`endif

endmodule
