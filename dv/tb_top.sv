`timescale 1ns / 1ps

// Two engines joined by the link model, each with its own host memory and host
module tb_top #(
  parameter bit LAYOUT = 1'b0  // engines at the layout size
);
  import nv_tb_pkg::*;
  import nv_tb_model_pkg::*;
  import nv_tb_tests_pkg::*;

  localparam int ENGINES = 2;
  localparam nv_pkg::nv_cfg_t CFG = LAYOUT ? nv_pkg::NV_CFG_LAYOUT : nv_pkg::NV_CFG_DEFAULT;

  // Tests fold their QP numbers into the engines' count
  initial nv_tb_tests_pkg::qp_count = CFG.num_qp;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1.5625 clk = ~clk;

  // ONE ENGINE IN RESET
  // A test resets one engine with its memory, register master and side of the
  // link, while the other engine runs on.
  logic engine_hold  [ENGINES] = '{default: 1'b0};
  logic engine_rst_n [ENGINES];

  // The request is sampled at the falling edge, away from the tests' rising
  // edge. The reset is applied there and released just after the next rising
  // edge, as a reset synchronizer would release it.
  logic hold_sampled [ENGINES] = '{default: 1'b0};

  always @(negedge clk)
    for (int e = 0; e < ENGINES; e++) hold_sampled[e] <= nv_tb_errors_pkg::engine_reset_request[e];

  always @(posedge clk)
    for (int e = 0; e < ENGINES; e++) engine_hold[e] <= hold_sampled[e];

  for (genvar e = 0; e < ENGINES; e++) begin : g_reset
    assign engine_rst_n[e] = rst_n && !hold_sampled[e] && !engine_hold[e];
  end

  // ENGINE PORTS
  logic          rx_tvalid [ENGINES];
  logic          rx_tready [ENGINES];
  logic [1023:0] rx_tdata  [ENGINES];
  logic [127:0]  rx_tkeep  [ENGINES];
  logic          rx_tlast  [ENGINES];
  logic          rx_tuser  [ENGINES];
  logic          tx_tvalid [ENGINES];
  logic          tx_tready [ENGINES];
  logic [1023:0] tx_tdata  [ENGINES];
  logic [127:0]  tx_tkeep  [ENGINES];
  logic          tx_tlast  [ENGINES];

  logic          axil_awvalid [ENGINES];
  logic          axil_awready [ENGINES];
  logic [15:0]   axil_awaddr  [ENGINES];
  logic          axil_wvalid  [ENGINES];
  logic          axil_wready  [ENGINES];
  logic [31:0]   axil_wdata   [ENGINES];
  logic [3:0]    axil_wstrb   [ENGINES];
  logic          axil_bvalid  [ENGINES];
  logic          axil_bready  [ENGINES];
  logic [1:0]    axil_bresp   [ENGINES];
  logic          axil_arvalid [ENGINES];
  logic          axil_arready [ENGINES];
  logic [15:0]   axil_araddr  [ENGINES];
  logic          axil_rvalid  [ENGINES];
  logic          axil_rready  [ENGINES];
  logic [31:0]   axil_rdata   [ENGINES];
  logic [1:0]    axil_rresp   [ENGINES];

  logic          axi_awvalid [ENGINES];
  logic          axi_awready [ENGINES];
  logic [5:0]    axi_awid    [ENGINES];
  logic [63:0]   axi_awaddr  [ENGINES];
  logic [7:0]    axi_awlen   [ENGINES];
  logic [2:0]    axi_awsize  [ENGINES];
  logic [1:0]    axi_awburst [ENGINES];
  logic          axi_wvalid  [ENGINES];
  logic          axi_wready  [ENGINES];
  logic [1023:0] axi_wdata   [ENGINES];
  logic [127:0]  axi_wstrb   [ENGINES];
  logic          axi_wlast   [ENGINES];
  logic          axi_bvalid  [ENGINES];
  logic          axi_bready  [ENGINES];
  logic [5:0]    axi_bid     [ENGINES];
  logic [1:0]    axi_bresp   [ENGINES];
  logic          axi_arvalid [ENGINES];
  logic          axi_arready [ENGINES];
  logic [5:0]    axi_arid    [ENGINES];
  logic [63:0]   axi_araddr  [ENGINES];
  logic [7:0]    axi_arlen   [ENGINES];
  logic [2:0]    axi_arsize  [ENGINES];
  logic [1:0]    axi_arburst [ENGINES];
  logic          axi_rvalid  [ENGINES];
  logic          axi_rready  [ENGINES];
  logic [5:0]    axi_rid     [ENGINES];
  logic [1023:0] axi_rdata   [ENGINES];
  logic [1:0]    axi_rresp   [ENGINES];
  logic          axi_rlast   [ENGINES];

  // ENGINES AND THEIR MEMORIES
  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
`ifdef NV_NETLIST
    // 256-QP netlist
    nv_toe_layout u_engine (
`else
    nv_toe_top #(
      .CFG (CFG)
    ) u_engine (
`endif
      .clk            (clk),
      .rst_n          (engine_rst_n[e]),
      .rx_tvalid      (rx_tvalid[e]),
      .rx_tready      (rx_tready[e]),
      .rx_tdata       (rx_tdata[e]),
      .rx_tkeep       (rx_tkeep[e]),
      .rx_tlast       (rx_tlast[e]),
      .rx_tuser       (rx_tuser[e]),
      .tx_tvalid      (tx_tvalid[e]),
      .tx_tready      (tx_tready[e]),
      .tx_tdata       (tx_tdata[e]),
      .tx_tkeep       (tx_tkeep[e]),
      .tx_tlast       (tx_tlast[e]),
      .s_axil_awvalid (axil_awvalid[e]),
      .s_axil_awready (axil_awready[e]),
      .s_axil_awaddr  (axil_awaddr[e]),
      .s_axil_wvalid  (axil_wvalid[e]),
      .s_axil_wready  (axil_wready[e]),
      .s_axil_wdata   (axil_wdata[e]),
      .s_axil_wstrb   (axil_wstrb[e]),
      .s_axil_bvalid  (axil_bvalid[e]),
      .s_axil_bready  (axil_bready[e]),
      .s_axil_bresp   (axil_bresp[e]),
      .s_axil_arvalid (axil_arvalid[e]),
      .s_axil_arready (axil_arready[e]),
      .s_axil_araddr  (axil_araddr[e]),
      .s_axil_rvalid  (axil_rvalid[e]),
      .s_axil_rready  (axil_rready[e]),
      .s_axil_rdata   (axil_rdata[e]),
      .s_axil_rresp   (axil_rresp[e]),
      .m_axi_awvalid  (axi_awvalid[e]),
      .m_axi_awready  (axi_awready[e]),
      .m_axi_awid     (axi_awid[e]),
      .m_axi_awaddr   (axi_awaddr[e]),
      .m_axi_awlen    (axi_awlen[e]),
      .m_axi_awsize   (axi_awsize[e]),
      .m_axi_awburst  (axi_awburst[e]),
      .m_axi_wvalid   (axi_wvalid[e]),
      .m_axi_wready   (axi_wready[e]),
      .m_axi_wdata    (axi_wdata[e]),
      .m_axi_wstrb    (axi_wstrb[e]),
      .m_axi_wlast    (axi_wlast[e]),
      .m_axi_bvalid   (axi_bvalid[e]),
      .m_axi_bready   (axi_bready[e]),
      .m_axi_bid      (axi_bid[e]),
      .m_axi_bresp    (axi_bresp[e]),
      .m_axi_arvalid  (axi_arvalid[e]),
      .m_axi_arready  (axi_arready[e]),
      .m_axi_arid     (axi_arid[e]),
      .m_axi_araddr   (axi_araddr[e]),
      .m_axi_arlen    (axi_arlen[e]),
      .m_axi_arsize   (axi_arsize[e]),
      .m_axi_arburst  (axi_arburst[e]),
      .m_axi_rvalid   (axi_rvalid[e]),
      .m_axi_rready   (axi_rready[e]),
      .m_axi_rid      (axi_rid[e]),
      .m_axi_rdata    (axi_rdata[e]),
      .m_axi_rresp    (axi_rresp[e]),
      .m_axi_rlast    (axi_rlast[e])
    );

    nv_tb_axi_mem #(
      .ENGINE (e)
    ) u_mem (
      .clk     (clk),
      .rst_n   (engine_rst_n[e]),
      .awvalid (axi_awvalid[e]),
      .awready (axi_awready[e]),
      .awid    (axi_awid[e]),
      .awaddr  (axi_awaddr[e]),
      .awlen   (axi_awlen[e]),
      .awsize  (axi_awsize[e]),
      .awburst (axi_awburst[e]),
      .wvalid  (axi_wvalid[e]),
      .wready  (axi_wready[e]),
      .wdata   (axi_wdata[e]),
      .wstrb   (axi_wstrb[e]),
      .wlast   (axi_wlast[e]),
      .bvalid  (axi_bvalid[e]),
      .bready  (axi_bready[e]),
      .bid     (axi_bid[e]),
      .bresp   (axi_bresp[e]),
      .arvalid (axi_arvalid[e]),
      .arready (axi_arready[e]),
      .arid    (axi_arid[e]),
      .araddr  (axi_araddr[e]),
      .arlen   (axi_arlen[e]),
      .arsize  (axi_arsize[e]),
      .arburst (axi_arburst[e]),
      .rvalid  (axi_rvalid[e]),
      .rready  (axi_rready[e]),
      .rid     (axi_rid[e]),
      .rdata   (axi_rdata[e]),
      .rresp   (axi_rresp[e]),
      .rlast   (axi_rlast[e])
    );

    nv_tb_axil #(
      .ENGINE (e)
    ) u_axil (
      .clk            (clk),
      .rst_n          (engine_rst_n[e] || nv_tb_reset_pause_pkg::register_master_live[e]),
      .awvalid        (axil_awvalid[e]),
      .awready        (axil_awready[e]),
      .awaddr         (axil_awaddr[e]),
      .wvalid         (axil_wvalid[e]),
      .wready         (axil_wready[e]),
      .wdata          (axil_wdata[e]),
      .wstrb          (axil_wstrb[e]),
      .bvalid         (axil_bvalid[e]),
      .bready         (axil_bready[e]),
      .bresp          (axil_bresp[e]),
      .arvalid        (axil_arvalid[e]),
      .arready        (axil_arready[e]),
      .araddr         (axil_araddr[e]),
      .rvalid         (axil_rvalid[e]),
      .rready         (axil_rready[e]),
      .rdata          (axil_rdata[e]),
      .rresp          (axil_rresp[e])
    );

    nv_tb_port_monitor #(
      .ENGINE (e)
    ) u_monitor (
      .clk       (clk),
      .rst_n     (engine_rst_n[e]),
      .rx_tvalid (rx_tvalid[e]),
      .rx_tready (rx_tready[e]),
      .rx_tdata  (rx_tdata[e]),
      .rx_tkeep  (rx_tkeep[e]),
      .rx_tlast  (rx_tlast[e]),
      .arvalid   (axi_arvalid[e]),
      .arready   (axi_arready[e]),
      .arid      (axi_arid[e])
    );
  end

  nv_tb_link u_link (
    .clk         (clk),
    .a_rst_n     (engine_rst_n[0]),
    .b_rst_n     (engine_rst_n[1]),
    .a_tx_tvalid (tx_tvalid[0]),
    .a_tx_tready (tx_tready[0]),
    .a_tx_tdata  (tx_tdata[0]),
    .a_tx_tkeep  (tx_tkeep[0]),
    .a_tx_tlast  (tx_tlast[0]),
    .a_rx_tvalid (rx_tvalid[0]),
    .a_rx_tready (rx_tready[0]),
    .a_rx_tdata  (rx_tdata[0]),
    .a_rx_tkeep  (rx_tkeep[0]),
    .a_rx_tlast  (rx_tlast[0]),
    .a_rx_tuser  (rx_tuser[0]),
    .b_tx_tvalid (tx_tvalid[1]),
    .b_tx_tready (tx_tready[1]),
    .b_tx_tdata  (tx_tdata[1]),
    .b_tx_tkeep  (tx_tkeep[1]),
    .b_tx_tlast  (tx_tlast[1]),
    .b_rx_tvalid (rx_tvalid[1]),
    .b_rx_tready (rx_tready[1]),
    .b_rx_tdata  (rx_tdata[1]),
    .b_rx_tkeep  (rx_tkeep[1]),
    .b_rx_tlast  (rx_tlast[1]),
    .b_rx_tuser  (rx_tuser[1])
  );

  // CONTROL OUTPUTS
  // Every handshake output must be known once reset has been applied. In
  // reset and in the first cycle after it no transfer may be offered, and
  // rx_tready must be low since the tables are not cleared yet.
  for (genvar e = 0; e < ENGINES; e++) begin : g_outputs
    int reset_edges;
    int edges_since_reset = 2;
    bit reported;

    always @(posedge clk)
      if (!engine_rst_n[e]) begin
        reset_edges++;
        edges_since_reset = 0;
      end else if (edges_since_reset < 2) begin
        edges_since_reset++;
      end

    always @(negedge clk) begin
      automatic logic [11:0] control = {rx_tready[e], tx_tvalid[e], axil_awready[e], axil_wready[e],
                                        axil_bvalid[e], axil_arready[e], axil_rvalid[e], axi_awvalid[e],
                                        axi_wvalid[e], axi_bready[e], axi_arvalid[e], axi_rready[e]};
      automatic logic [5:0] offers = {rx_tready[e], tx_tvalid[e], axil_bvalid[e], axil_rvalid[e], axi_awvalid[e],
                                      axi_arvalid[e]};
      if (reset_edges > 0 && !reported && $isunknown(control)) begin
        reported = 1;
        tb_error($sformatf("engine %0d: unknown handshake output %b (rx_tready, tx_tvalid, axil awready, wready, bvalid, arready, rvalid, axi awvalid, wvalid, bready, arvalid, rready)",
                           e, control));
      end else if (reset_edges > 0 && !reported && edges_since_reset < 2 && offers != 0) begin
        reported = 1;
        tb_error($sformatf("engine %0d: %s offers %b (rx_tready, tx_tvalid, axil bvalid, rvalid, axi awvalid, arvalid)",
                           e, edges_since_reset == 0 ? "in reset" : "first cycle after reset", offers));
      end
    end
  end

  // READIES IN RESET
  // No port may accept a transfer while rst_n is low. A rising edge counts as
  // in reset when rst_n is low before it.
  for (genvar e = 0; e < ENGINES; e++) begin : g_readies
    bit reported;

    always @(posedge clk) begin
      automatic logic [5:0] readies = {axil_awready[e], axil_wready[e], axil_arready[e], axi_rready[e],
                                       axi_bready[e], rx_tready[e]};
      if (!engine_rst_n[e] && !reported && readies !== 6'b0) begin
        reported = 1;
        tb_error($sformatf("engine %0d: ready %b in reset (axil awready, wready, arready, axi rready, bready, rx_tready)",
                           e, readies));
      end
    end
  end

  // TEST CONTROL
  longint unsigned max_cycles = 300000;
  string test_name = "one_message";
  bit ended;

  always @(posedge clk) begin
    cycle++;
    -> tick;
  end

  task automatic finish_test();
    ended = 1;
    if (error_count == 0) $display("PASS %s", test_name);
    else $error("FAIL %s: %0d errors, first: %s", test_name, error_count, first_error);
    $finish;
  endtask

  // Watchdog in cycles
  always @(posedge clk) begin
    if (cycle == max_cycles && !ended) begin
      tb_error($sformatf("watchdog: test %s still running after %0d cycles (%0d entries without completion)",
                         test_name, max_cycles, get_model().pending(0) + get_model().pending(1)));
      get_model().final_check();
      $display("%s", nv_tb_link_pkg::get_link(0).summary());
      $display("%s", nv_tb_link_pkg::get_link(1).summary());
      $display("%s", get_store(0).summary());
      $display("%s", get_store(1).summary());
      finish_test();
    end
  end

  initial begin
    automatic int reset_cycles = 4 + $urandom % 37;
    automatic nv_tb_resend_hold_pkg::nv_tb_resend_hold tests;
    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    $display("test %s, reset for %0d cycles", test_name, reset_cycles);

    // A falling edge before the first clock applies the asynchronous reset,
    // which a two-state start at 0 would otherwise never see
    #0.5 rst_n = 1'b0;
    repeat (reset_cycles) @(posedge clk);
    rst_n <= 1'b1;
    tests = new();
    tests.run();
    finish_test();
  end

endmodule
