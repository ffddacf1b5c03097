// AXI4-Lite register port with configuration, counters and QP command issue
module nv_host_csr
  import nv_pkg::*;
  import nv_host_pkg::*;
  import nv_regs_pkg::*;
#(
    parameter nv_cfg_t CFG = NV_CFG_DEFAULT,
    parameter int unsigned NUM_UNITS = 5,
    parameter type cmd_t = nv_host_cmd_t,
    parameter type rsp_t = nv_host_rsp_t,
    parameter type setup_t = nv_qp_setup_t,
    parameter type cq_setup_t = nv_cq_setup_t,
    localparam int unsigned INC_W = 2
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [15:0] s_axil_awaddr,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    input  logic [31:0] s_axil_wdata,
    // Only whole 32-bit writes are defined, so the strobes are ignored.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ 3:0] s_axil_wstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    output logic [ 1:0] s_axil_bresp,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    input  logic [15:0] s_axil_araddr,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,

    // Configuration
    output nv_csr_cfg_t csr,
    output setup_t      setup,

    // QP commands, doorbells and QP_STAT reads
    output logic cmd_valid,
    input  logic cmd_ready,
    output cmd_t cmd,
    input  logic rsp_valid,
    input  rsp_t rsp,

    // Completion rings
    output logic      cq_setup_valid,
    output cq_setup_t cq_setup,
    output logic      cq_db_valid,
    output cqn_t      cq_db_cqn,
    output idx_t      cq_db_ci,
    output cqn_t      cq_stat_cqn,
    input  logic      cq_stat_overrun,
    input  logic      cq_stat_error,
    input  idx_t      cq_stat_err_idx,
    input  idx_t      cq_stat_pi,

    // Initialisation
    input  logic [NUM_UNITS-1:0] unit_init_done,
    input  logic                 sweep_done,
    input  logic                 cmpl_init_done,
    output logic                 init_done,

    // Counter increments
    input nv_cnt_vec_t                          unit_cnt,
    input logic        [NUM_CNT-1:0][INC_W-1:0] host_cnt
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int unsigned CNT_W = 32;
  localparam int unsigned CNT_SEL_W = $clog2(NUM_CNT);
  localparam int unsigned CNT_SLOTS = 1 << CNT_SEL_W;  // slots above NUM_CNT read zero
  localparam int unsigned SUM_W = INC_W + 2;
  localparam int unsigned MTU_LOG_MIN = 8;
  localparam int unsigned MTU_LOG_MAX = 12;
  localparam int unsigned CQE_LOG = 5;
  // The completion writer has no done signal for ring commands. It applies one within four
  // cycles of the pulse, so their write response waits that long to keep accesses in order.
  localparam int unsigned CQ_SETTLE = 4;
  localparam int unsigned SETTLE_W = $clog2(CQ_SETTLE + 1);

  typedef enum logic [2:0] {
    S_IDLE,
    S_CMD,
    S_RSP,
    S_CQ_STAT,
    S_SETTLE,
    S_BRESP,
    S_RRESP
  } state_e;

  // CHANNEL HOLDING REGISTERS
  // Each channel is taken into its own register, so the ready outputs come from flops. They
  // stay low until the first clock edge after reset, because the holding registers cannot
  // take a transfer while rst_n holds them.
  logic                  out_of_reset;
  logic                  aw_full;
  logic   [        15:0] aw_addr;
  logic                  w_full;
  logic   [        31:0] w_data;
  logic                  ar_full;
  logic   [        15:0] ar_addr;
  state_e                state;
  logic                  serving_write;
  logic                  prefer_read;
  logic                  start_write;
  logic                  start_read;
  logic   [SETTLE_W-1:0] settle;

  assign s_axil_awready = out_of_reset && !aw_full;
  assign s_axil_wready  = out_of_reset && !w_full;
  assign s_axil_arready = out_of_reset && !ar_full;
  assign start_write    = (state == S_IDLE) && aw_full && w_full && !(ar_full && prefer_read);
  assign start_read     = (state == S_IDLE) && ar_full && !start_write;

  // REGISTERS
  typedef struct packed {
    logic [15:0] addr;
    logic [31:0] reset;
    logic [31:0] mask;
  } reg_def_t;

  localparam int unsigned NUM_RW = 28;
  localparam reg_def_t RW_DEFS[NUM_RW] = '{
      '{NV_REG_LOCAL_MAC_LO, NV_REG_LOCAL_MAC_LO_RESET, NV_REG_LOCAL_MAC_LO_MASK},
      '{NV_REG_LOCAL_MAC_HI, NV_REG_LOCAL_MAC_HI_RESET, NV_REG_LOCAL_MAC_HI_MASK},
      '{NV_REG_GW_MAC_LO, NV_REG_GW_MAC_LO_RESET, NV_REG_GW_MAC_LO_MASK},
      '{NV_REG_GW_MAC_HI, NV_REG_GW_MAC_HI_RESET, NV_REG_GW_MAC_HI_MASK},
      '{NV_REG_LOCAL_IP, NV_REG_LOCAL_IP_RESET, NV_REG_LOCAL_IP_MASK},
      '{NV_REG_UDP_PORT, NV_REG_UDP_PORT_RESET, NV_REG_UDP_PORT_MASK},
      '{NV_REG_TIMER_DIV, NV_REG_TIMER_DIV_RESET, NV_REG_TIMER_DIV_MASK},
      '{NV_REG_TIMEOUT_BASE, NV_REG_TIMEOUT_BASE_RESET, NV_REG_TIMEOUT_BASE_MASK},
      '{NV_REG_RETRY_LIMIT, NV_REG_RETRY_LIMIT_RESET, NV_REG_RETRY_LIMIT_MASK},
      '{NV_REG_ACK_COALESCE, NV_REG_ACK_COALESCE_RESET, NV_REG_ACK_COALESCE_MASK},
      '{NV_REG_DUP_THRESH, NV_REG_DUP_THRESH_RESET, NV_REG_DUP_THRESH_MASK},
      '{NV_REG_QP_CAP, NV_REG_QP_CAP_RESET, NV_REG_QP_CAP_MASK},
      '{NV_REG_QP_SQ_BASE_LO, NV_REG_QP_SQ_BASE_LO_RESET, NV_REG_QP_SQ_BASE_LO_MASK},
      '{NV_REG_QP_SQ_BASE_HI, NV_REG_QP_SQ_BASE_HI_RESET, NV_REG_QP_SQ_BASE_HI_MASK},
      '{NV_REG_QP_RQ_BASE_LO, NV_REG_QP_RQ_BASE_LO_RESET, NV_REG_QP_RQ_BASE_LO_MASK},
      '{NV_REG_QP_RQ_BASE_HI, NV_REG_QP_RQ_BASE_HI_RESET, NV_REG_QP_RQ_BASE_HI_MASK},
      '{NV_REG_QP_RING_LOG, NV_REG_QP_RING_LOG_RESET, NV_REG_QP_RING_LOG_MASK},
      '{NV_REG_QP_PEER_QPN, NV_REG_QP_PEER_QPN_RESET, NV_REG_QP_PEER_QPN_MASK},
      '{NV_REG_QP_PEER_IP, NV_REG_QP_PEER_IP_RESET, NV_REG_QP_PEER_IP_MASK},
      '{NV_REG_QP_MTU_LOG, NV_REG_QP_MTU_LOG_RESET, NV_REG_QP_MTU_LOG_MASK},
      '{NV_REG_QP_SQ_PSN, NV_REG_QP_SQ_PSN_RESET, NV_REG_QP_SQ_PSN_MASK},
      '{NV_REG_QP_RQ_PSN, NV_REG_QP_RQ_PSN_RESET, NV_REG_QP_RQ_PSN_MASK},
      '{NV_REG_QP_CQ, NV_REG_QP_CQ_RESET, NV_REG_QP_CQ_MASK},
      '{NV_REG_QP_STAT_SEL, NV_REG_QP_STAT_SEL_RESET, NV_REG_QP_STAT_SEL_MASK},
      '{NV_REG_CQ_BASE_LO, NV_REG_CQ_BASE_LO_RESET, NV_REG_CQ_BASE_LO_MASK},
      '{NV_REG_CQ_BASE_HI, NV_REG_CQ_BASE_HI_RESET, NV_REG_CQ_BASE_HI_MASK},
      '{NV_REG_CQ_LOG, NV_REG_CQ_LOG_RESET, NV_REG_CQ_LOG_MASK},
      '{NV_REG_CQ_STAT_SEL, NV_REG_CQ_STAT_SEL_RESET, NV_REG_CQ_STAT_SEL_MASK}
  };

  // Index of a read-write register, NUM_RW for any other offset
  function automatic int unsigned rw(input logic [15:0] addr);
    for (int i = 0; i < NUM_RW; i++) begin
      if (RW_DEFS[i].addr == addr) begin
        return i;
      end
    end
    return NUM_RW;
  endfunction

  logic [31:0] rw_reg        [NUM_RW];
  logic [ 1:0] qp_cmd_status;

  // CONFIGURATION OUTPUTS
  always_comb begin
    csr.local_mac    = {rw_reg[rw(NV_REG_LOCAL_MAC_HI)][15:0], rw_reg[rw(NV_REG_LOCAL_MAC_LO)]};
    csr.gw_mac       = {rw_reg[rw(NV_REG_GW_MAC_HI)][15:0], rw_reg[rw(NV_REG_GW_MAC_LO)]};
    csr.local_ip     = rw_reg[rw(NV_REG_LOCAL_IP)];
    csr.udp_port     = rw_reg[rw(NV_REG_UDP_PORT)][15:0];
    csr.timer_div    = rw_reg[rw(NV_REG_TIMER_DIV)][15:0];
    csr.timeout_base = tick_t'(rw_reg[rw(NV_REG_TIMEOUT_BASE)]);
    csr.retry_limit  = rw_reg[rw(NV_REG_RETRY_LIMIT)][3:0];
    csr.ack_coalesce = rw_reg[rw(NV_REG_ACK_COALESCE)][7:0];
    csr.dup_thresh   = rw_reg[rw(NV_REG_DUP_THRESH)][6:0];
    csr.qp_cap       = rw_reg[rw(NV_REG_QP_CAP)][15:0];
  end

  always_comb begin
    setup          = '0;
    setup.sq_base  = {rw_reg[rw(NV_REG_QP_SQ_BASE_HI)], rw_reg[rw(NV_REG_QP_SQ_BASE_LO)]};
    setup.rq_base  = {rw_reg[rw(NV_REG_QP_RQ_BASE_HI)], rw_reg[rw(NV_REG_QP_RQ_BASE_LO)]};
    setup.sq_log   = rw_reg[rw(NV_REG_QP_RING_LOG)][NV_QP_RING_LOG_SQ_LOG_LSB+:RING_LOG_W];
    setup.rq_log   = rw_reg[rw(NV_REG_QP_RING_LOG)][NV_QP_RING_LOG_RQ_LOG_LSB+:RING_LOG_W];
    setup.peer_qpn = rw_reg[rw(NV_REG_QP_PEER_QPN)][23:0];
    setup.peer_ip  = rw_reg[rw(NV_REG_QP_PEER_IP)];
    setup.mtu_log  = rw_reg[rw(NV_REG_QP_MTU_LOG)][MTU_LOG_W-1:0];
    setup.sq_psn   = rw_reg[rw(NV_REG_QP_SQ_PSN)][PSN_W-1:0];
    setup.rq_psn   = rw_reg[rw(NV_REG_QP_RQ_PSN)][PSN_W-1:0];
    setup.send_cq  = rw_reg[rw(NV_REG_QP_CQ)][NV_QP_CQ_SEND_CQ_LSB+:CQN_W];
    setup.recv_cq  = rw_reg[rw(NV_REG_QP_CQ)][NV_QP_CQ_RECV_CQ_LSB+:CQN_W];
  end

  logic  [RING_LOG_W-1:0] cq_log;
  addr_t                  cq_base;

  assign cq_stat_cqn = rw_reg[rw(NV_REG_CQ_STAT_SEL)][CQN_W-1:0];
  assign cq_log      = rw_reg[rw(NV_REG_CQ_LOG)][RING_LOG_W-1:0];
  assign cq_base     = {rw_reg[rw(NV_REG_CQ_BASE_HI)], rw_reg[rw(NV_REG_CQ_BASE_LO)]};

  // SETUP CHECKS
  // Registered from the setup registers, which cannot change in the cycle a command is taken.
  logic setup_ok;
  logic cq_ok;

  function automatic logic aligned(input addr_t base, input int unsigned bytes_log);
    return (base & ((addr_t'(1) << bytes_log) - 1'b1)) == '0;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_ok <= 1'b0;
      cq_ok    <= 1'b0;
    end else begin
      setup_ok <= (setup.sq_log != '0) && (setup.rq_log != '0) &&
                  (32'(setup.mtu_log) >= MTU_LOG_MIN) && (32'(setup.mtu_log) <= MTU_LOG_MAX) &&
                  (32'(setup.send_cq) < CFG.num_cq) && (32'(setup.recv_cq) < CFG.num_cq) &&
                  aligned(
          setup.sq_base, 32'(setup.sq_log) + WQE_LOG
      ) && aligned(
          setup.rq_base, 32'(setup.rq_log) + WQE_LOG
      );
      cq_ok <= (cq_log != '0) && aligned(cq_base, 32'(cq_log) + CQE_LOG);
    end
  end

  // WRITE DECODE
  logic [15:0] cmd_qpn_field;
  logic [ 3:0] cmd_code;
  logic [15:0] db_qpn_field;
  logic [ 7:0] db_cq_field;
  logic        qp_cmd_known;
  logic        qp_cmd_go;
  logic        db_go;
  logic        cq_cmd_go;
  logic        cq_db_go;
  logic        own_refused;
  logic        own_db_ignored;
  logic [ 1:0] wr_resp;
  logic        wr_issue;
  cmd_t        wr_cmd;

  assign cmd_qpn_field = w_data[NV_QP_CMD_QPN_LSB+:NV_QP_CMD_QPN_W];
  assign cmd_code = w_data[NV_QP_CMD_CMD_LSB+:NV_QP_CMD_CMD_W];
  assign db_qpn_field = 16'(w_data[NV_SQ_DOORBELL_QPN_LSB+:NV_SQ_DOORBELL_QPN_W]);
  assign db_cq_field = w_data[NV_CQ_DOORBELL_CQ_LSB+:NV_CQ_DOORBELL_CQ_W];
  assign qp_cmd_known = ((cmd_code == NV_QP_CMD_OPEN) && setup_ok) || (cmd_code == NV_QP_CMD_RESET);
  assign qp_cmd_go = init_done && qp_cmd_known && (32'(cmd_qpn_field) < CFG.num_qp);
  assign db_go = init_done && (32'(db_qpn_field) < CFG.num_qp);
  assign cq_cmd_go     = init_done && cq_ok &&
                         (32'(w_data[NV_CQ_CMD_CQ_LSB+:NV_CQ_CMD_CQ_W]) < CFG.num_cq);
  assign cq_db_go = init_done && (32'(db_cq_field) < CFG.num_cq);

  always_comb begin
    wr_resp        = RESP_OKAY;
    wr_issue       = 1'b0;
    wr_cmd         = '0;
    own_refused    = 1'b0;
    own_db_ignored = 1'b0;
    unique case (aw_addr)
      NV_REG_QP_CMD: begin
        wr_issue    = qp_cmd_go;
        wr_cmd.kind = (cmd_code == NV_QP_CMD_OPEN) ? HC_OPEN : HC_RESET;
        wr_cmd.qpn  = qpn_t'(cmd_qpn_field);
        own_refused = !qp_cmd_go;
      end
      NV_REG_SQ_DOORBELL, NV_REG_RQ_DOORBELL: begin
        wr_issue       = db_go;
        wr_cmd.kind    = (aw_addr == NV_REG_SQ_DOORBELL) ? HC_SQ_DB : HC_RQ_DB;
        wr_cmd.qpn     = qpn_t'(db_qpn_field);
        wr_cmd.pi      = w_data[NV_SQ_DOORBELL_PI_LSB+:IDX_W];
        own_db_ignored = !db_go;
      end
      NV_REG_CQ_CMD: begin
        own_refused = !cq_cmd_go;
      end
      NV_REG_CQ_DOORBELL: begin
        own_db_ignored = !cq_db_go;
      end
      default: begin
        wr_resp = (rw(aw_addr) < NUM_RW) ? RESP_OKAY : RESP_SLVERR;
      end
    endcase
  end

  // READ DECODE
  logic [     31:0] rd_value;
  logic [      1:0] rd_resp;
  logic             rd_stat;
  logic             rd_cq_stat;
  logic             rd_counter;
  logic [     15:0] cnt_offset;
  logic [CNT_W-1:0] counter    [  NUM_CNT];
  logic [CNT_W-1:0] cnt_slot   [CNT_SLOTS];

  assign cnt_offset = ar_addr - NV_CNT_BASE;
  assign rd_counter = (ar_addr >= NV_CNT_BASE) && (cnt_offset < 16'(4 * NUM_CNT)) &&
                      (ar_addr[1:0] == 2'b00);

  always_comb begin
    rd_value   = '0;
    rd_resp    = RESP_OKAY;
    rd_stat    = 1'b0;
    rd_cq_stat = 1'b0;
    unique case (ar_addr)
      NV_REG_ID: rd_value = NV_REG_ID_RESET;
      NV_REG_STATUS: rd_value = 32'(init_done) << NV_STATUS_INIT_DONE_LSB;
      NV_REG_QP_CMD_STATUS: rd_value = 32'(qp_cmd_status);
      NV_REG_QP_STAT: rd_stat = init_done && (rw_reg[rw(NV_REG_QP_STAT_SEL)] < CFG.num_qp);
      NV_REG_CQ_STAT, NV_REG_CQ_ERR_INDEX: rd_cq_stat = 1'b1;
      // Write-only registers read as zero
      NV_REG_QP_CMD, NV_REG_QP_STAT_SEL, NV_REG_CQ_CMD, NV_REG_CQ_STAT_SEL,
      NV_REG_SQ_DOORBELL, NV_REG_RQ_DOORBELL, NV_REG_CQ_DOORBELL: begin
      end
      default: begin
        if (rw(ar_addr) < NUM_RW) begin
          rd_value = rw_reg[rw(ar_addr)];
        end else if (rd_counter) begin
          rd_value = cnt_slot[cnt_offset[2+:CNT_SEL_W]];
        end else begin
          rd_resp = RESP_SLVERR;
        end
      end
    endcase
  end

  // ACCESS SEQUENCE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset  <= 1'b0;
      aw_full       <= 1'b0;
      aw_addr       <= '0;
      w_full        <= 1'b0;
      w_data        <= '0;
      ar_full       <= 1'b0;
      ar_addr       <= '0;
      state         <= S_IDLE;
      serving_write <= 1'b0;
      prefer_read   <= 1'b0;
      cmd_valid     <= 1'b0;
      cmd           <= '0;
      s_axil_bvalid <= 1'b0;
      s_axil_bresp  <= RESP_OKAY;
      s_axil_rvalid <= 1'b0;
      s_axil_rresp  <= RESP_OKAY;
      s_axil_rdata  <= '0;
      qp_cmd_status <= '0;
      settle        <= '0;
    end else begin
      out_of_reset <= 1'b1;
      if (s_axil_awvalid && s_axil_awready) begin
        aw_full <= 1'b1;
        aw_addr <= s_axil_awaddr;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_full <= 1'b1;
        w_data <= s_axil_wdata;
      end
      if (s_axil_arvalid && s_axil_arready) begin
        ar_full <= 1'b1;
        ar_addr <= s_axil_araddr;
      end

      unique case (state)
        S_IDLE: begin
          if (start_write) begin
            serving_write <= 1'b1;
            prefer_read   <= 1'b1;
            s_axil_bresp  <= wr_resp;
            if (wr_issue) begin
              cmd_valid <= 1'b1;
              cmd       <= wr_cmd;
              state     <= S_CMD;
            end else if ((aw_addr == NV_REG_CQ_CMD) || (aw_addr == NV_REG_CQ_DOORBELL)) begin
              settle <= SETTLE_W'(CQ_SETTLE);
              state  <= S_SETTLE;
            end else begin
              s_axil_bvalid <= 1'b1;
              state         <= S_BRESP;
              if (aw_addr == NV_REG_QP_CMD) begin
                qp_cmd_status <= 2'b10;
              end
            end
          end else if (start_read) begin
            serving_write <= 1'b0;
            prefer_read   <= 1'b0;
            s_axil_rresp  <= rd_resp;
            s_axil_rdata  <= rd_value;
            if (rd_stat) begin
              cmd_valid <= 1'b1;
              cmd       <= '{kind: HC_STAT, qpn: qpn_t'(rw_reg[rw(NV_REG_QP_STAT_SEL)]), pi: '0};
              state     <= S_CMD;
            end else if (rd_cq_stat) begin
              state <= S_CQ_STAT;
            end else begin
              s_axil_rvalid <= 1'b1;
              state         <= S_RRESP;
            end
          end
        end

        S_CMD: begin
          if (cmd_ready) begin
            cmd_valid <= 1'b0;
            state     <= S_RSP;
          end
        end

        S_RSP: begin
          if (rsp_valid) begin
            if (serving_write) begin
              if (cmd.kind == HC_OPEN || cmd.kind == HC_RESET) begin
                qp_cmd_status <= rsp.ok ? 2'b01 : 2'b10;
              end
              s_axil_bvalid <= 1'b1;
              state         <= S_BRESP;
            end else begin
              s_axil_rdata <= (32'(rsp.state) << NV_QP_STAT_STATE_LSB) |
                              (32'(rsp.cause) << NV_QP_STAT_CAUSE_LSB);
              s_axil_rvalid <= 1'b1;
              state <= S_RRESP;
            end
          end
        end

        // The completion writer answers CQ_STAT_SEL one cycle after it changes
        S_CQ_STAT: begin
          if (ar_addr == NV_REG_CQ_ERR_INDEX) begin
            s_axil_rdata <= 32'(cq_stat_err_idx) << NV_CQ_ERR_INDEX_INDEX_LSB;
          end else begin
            s_axil_rdata <= (32'(cq_stat_pi) << NV_CQ_STAT_PI_LSB) |
                            (32'(cq_stat_error) << NV_CQ_STAT_ERROR_LSB) |
                            (32'(cq_stat_overrun) << NV_CQ_STAT_OVERRUN_LSB);
          end
          s_axil_rvalid <= 1'b1;
          state <= S_RRESP;
        end

        S_SETTLE: begin
          settle <= settle - 1'b1;
          if (settle == SETTLE_W'(1)) begin
            s_axil_bvalid <= 1'b1;
            state         <= S_BRESP;
          end
        end

        S_BRESP: begin
          if (s_axil_bready) begin
            s_axil_bvalid <= 1'b0;
            aw_full       <= 1'b0;
            w_full        <= 1'b0;
            state         <= S_IDLE;
          end
        end

        S_RRESP: begin
          if (s_axil_rready) begin
            s_axil_rvalid <= 1'b0;
            ar_full       <= 1'b0;
            state         <= S_IDLE;
          end
        end

        default: state <= S_IDLE;
      endcase
    end
  end

  // REGISTER WRITES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_RW; i++) begin
        rw_reg[i] <= RW_DEFS[i].reset;
      end
    end else if (start_write) begin
      for (int i = 0; i < NUM_RW; i++) begin
        if (aw_addr == RW_DEFS[i].addr) begin
          rw_reg[i] <= w_data & RW_DEFS[i].mask;
        end
      end
    end
  end

  // RING COMMANDS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_setup_valid <= 1'b0;
      cq_db_valid    <= 1'b0;
    end else begin
      cq_setup_valid <= start_write && (aw_addr == NV_REG_CQ_CMD) && cq_cmd_go;
      cq_db_valid    <= start_write && (aw_addr == NV_REG_CQ_DOORBELL) && cq_db_go;
    end
  end

  always_ff @(posedge clk) begin
    if (start_write) begin
      cq_setup          <= '0;
      cq_setup.cqn      <= w_data[NV_CQ_CMD_CQ_LSB+:CQN_W];
      cq_setup.base     <= cq_base;
      cq_setup.size_log <= cq_log;
      cq_db_cqn         <= db_cq_field[CQN_W-1:0];
      cq_db_ci          <= w_data[NV_CQ_DOORBELL_CI_LSB+:IDX_W];
    end
  end

  // INITIALISATION
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done <= 1'b0;
    end else begin
      init_done <= (&unit_init_done) && sweep_done && cmpl_init_done;
    end
  end

  // COUNTERS
  logic [NUM_CNT-1:0][INC_W-1:0] own_cnt;
  logic [NUM_CNT-1:0][SUM_W-1:0] cnt_inc;

  always_comb begin
    for (int i = 0; i < NUM_CNT; i++) begin
      cnt_inc[i] = SUM_W'(unit_cnt[i]) + SUM_W'(host_cnt[i]) + SUM_W'(own_cnt[i]);
    end
  end

  always_comb begin
    own_cnt                     = '0;
    own_cnt[CNT_HI_CMD_REFUSED] = INC_W'(start_write && own_refused);
    own_cnt[CNT_HI_DB_IGNORED]  = INC_W'(start_write && own_db_ignored);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_CNT; i++) begin
        counter[i] <= '0;
      end
    end else begin
      for (int i = 0; i < NUM_CNT; i++) begin
        counter[i] <= counter[i] + CNT_W'(cnt_inc[i]);
      end
    end
  end

  // Counter read table of a power-of-two size, so the read index stays in range
  for (genvar slot = 0; slot < CNT_SLOTS; slot++) begin : g_cnt_slot
    if (slot < NUM_CNT) begin : g_counter
      assign cnt_slot[slot] = counter[slot];
    end else begin : g_unused
      assign cnt_slot[slot] = '0;
    end
  end

`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  property held(valid, ready, data);
    valid && !ready |=> valid && $stable(
        data
    );
  endproperty

  a_bvalid_held :
  assert property (held(s_axil_bvalid, s_axil_bready, s_axil_bresp));
  a_rvalid_held :
  assert property (held(s_axil_rvalid, s_axil_rready, {s_axil_rdata, s_axil_rresp}));
  a_rsp_expected :
  assert property (rsp_valid |-> state == S_RSP);
  a_one_access :
  assert property (!(s_axil_bvalid && s_axil_rvalid));
  a_setup_stable :
  assert property ((state == S_CMD) || (state == S_RSP) |-> $stable(setup));

  // Reset
  a_no_ready_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !s_axil_awready && !s_axil_wready &&
    !s_axil_arready && !init_done);
`endif

endmodule
