// Completion writer: CQ ring state and in-order completion entry writes
module nv_host_cmpl
  import nv_pkg::*;
#(
    parameter nv_cfg_t CFG = NV_CFG_DEFAULT,
    parameter type job_t = nv_cpl_job_t,
    parameter type setup_t = nv_cq_setup_t,
    parameter type a_t = nv_axi_a_t,
    parameter type w_t = nv_axi_w_t,
    parameter type b_t = nv_axi_b_t,
    parameter type r_t = nv_axi_r_t
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    // Register side
    input  logic   cq_setup_valid,
    input  setup_t cq_setup,
    input  logic   cq_db_valid,
    input  cqn_t   cq_db_cqn,
    input  idx_t   cq_db_ci,
    /* verilator lint_off UNUSEDSIGNAL */
    // High bits are unused when num_cq is below 256, and such a CQ aliases.
    input  cqn_t   cq_stat_cqn,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic   cq_stat_overrun,
    output logic   cq_stat_lost,
    output idx_t   cq_stat_pi,

    // Jobs
    input  logic job_valid,
    output logic job_ready,
    input  job_t job,
    output logic done_valid,
    output job_t done,
    output logic err_valid,
    input  logic err_ready,
    output qpn_t err_qpn,
    output logic err_send,
    input  logic err_first,   // two cycles after an error is taken: its QP was ready

    // AXI
    output logic cpl_ar_valid,
    input  logic cpl_ar_ready,
    output a_t   cpl_ar,
    input  logic cpl_r_valid,
    output logic cpl_r_ready,
    input  r_t   cpl_r,
    output logic cpl_aw_valid,
    input  logic cpl_aw_ready,
    output a_t   cpl_aw,
    output logic cpl_w_valid,
    input  logic cpl_w_ready,
    output w_t   cpl_w,
    input  logic cpl_b_valid,
    output logic cpl_b_ready,
    input  b_t   cpl_b,

    // Counters
    output logic cnt_overrun,
    output logic cnt_axi_error
);

  localparam int unsigned NUM_CQ = CFG.num_cq;
  localparam int unsigned CQ_AW = (NUM_CQ > 1) ? $clog2(NUM_CQ) : 1;
  localparam int unsigned TRK_DEPTH = 512;  // jobs between admission and done
  localparam int unsigned TRK_AW = $clog2(TRK_DEPTH);
  localparam int unsigned TRK_PW = TRK_AW + 1;  // tracker pointer with wrap bit
  localparam int unsigned RING_LOG_W = 4;
  localparam int unsigned SLOT_IDX_W = 15;  // slot in the largest ring
  localparam int unsigned CQE_LOG = 5;
  localparam int unsigned CQE_W = 256;
  localparam int unsigned CQE_LANES = DATA_W / CQE_W;
  localparam int unsigned LANE_W = $clog2(CQE_LANES);
  localparam int unsigned CQE_BYTES = CQE_W / 8;
  localparam int unsigned SLOT_ADDR_W = ADDR_W - CQE_LOG;
  localparam int unsigned LINE_W = ADDR_W - BEAT_LOG;
  localparam int unsigned WQE_LOG = 6;
  localparam int unsigned WQE_ADDR_W = ADDR_W - WQE_LOG;
  localparam int unsigned WQE_BITS = 512;
  localparam int unsigned WRID_W = 64;
  localparam int unsigned WQE_LEN_BIT = 128;  // bytes 16 to 19 of the work entry
  localparam int unsigned GATHER_WAIT = 15;  // idle cycles an open beat waits for its next entry

  typedef logic [TRK_PW-1:0] trk_ptr_t;

  typedef enum logic [2:0] {
    CQ_OP_JOB = 3'd0,
    CQ_OP_SETUP = 3'd1,
    CQ_OP_DOORBELL = 3'd2,
    CQ_OP_REWRITE = 3'd3,
    CQ_OP_LOST = 3'd4
  } cq_op_e;

  typedef struct packed {
    logic [SLOT_ADDR_W-1:0] base;
    logic [RING_LOG_W-1:0]  size_log;
    idx_t                   pi;
    idx_t                   ci;
    logic                   overrun;
    logic                   lost;
  } cq_state_t;

  typedef struct packed {
    logic overrun;
    logic lost;
    idx_t pi;
  } cq_stat_t;

  // Per job fields the entry write needs
  typedef struct packed {
    logic [SLOT_ADDR_W-1:0] slot_addr;
    logic                   phase;
    qpn_t                   qpn;
    idx_t                   idx;
    logic                   is_recv;
    nv_status_e             status;
    len_t                   bytes;
    logic [WRID_W-1:0]      wr_id;
  } trk_cqe_t;

  // Per job fields the done stage needs, and the slot for a rewrite
  typedef struct packed {
    job_t                   job;
    logic [SLOT_ADDR_W-1:0] slot_addr;
    logic                   phase;
    logic                   rewrite;
  } trk_job_t;

  typedef struct packed {
    logic              err;
    len_t              length;
    logic [WRID_W-1:0] wr_id;
  } rd_result_t;

  // Completion entry, byte 0 in the low bits
  typedef struct packed {
    logic [6:0]        pad_phase;
    logic              phase;
    logic [103:0]      zero;
    logic [6:0]        pad_recv;
    logic              is_recv;
    logic [4:0]        pad_status;
    nv_status_e        status;
    logic [15-QPN_W:0] pad_qpn;
    qpn_t              qpn;
    idx_t              idx;
    len_t              bytes;
    logic [WRID_W-1:0] wr_id;
  } cqe_t;

  // RESET SWEEP
  logic [CQ_AW-1:0] sweep_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_addr <= '0;
      init_done  <= 1'b0;
    end else if (!init_done) begin
      sweep_addr <= sweep_addr + 1'b1;
      if (32'(sweep_addr) == NUM_CQ - 1) begin
        init_done <= 1'b1;
      end
    end
  end

  // REGISTER COMMANDS
  // Setup and doorbell come from register writes, one at a time, and have
  // no ready. They are held one cycle and take the front of the pipeline
  // ahead of any job.
  logic                   cmd_valid;
  logic                   cmd_setup;
  cqn_t                   cmd_cqn;
  logic [SLOT_ADDR_W-1:0] cmd_base;
  logic [ RING_LOG_W-1:0] cmd_size_log;
  idx_t                   cmd_ci;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid <= 1'b0;
    end else begin
      cmd_valid <= cq_setup_valid || cq_db_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (cq_setup_valid) begin
      cmd_setup    <= 1'b1;
      cmd_cqn      <= cq_setup.cqn;
      cmd_base     <= cq_setup.base[ADDR_W-1:CQE_LOG];
      cmd_size_log <= cq_setup.size_log;
    end else if (cq_db_valid) begin
      cmd_setup <= 1'b0;
      cmd_cqn   <= cq_db_cqn;
      cmd_ci    <= cq_db_ci;
    end
  end

  // REWRITE
  // An entry whose write failed is written once more, to the same slot, because software
  // polls the slots in order and would wait on the hole for ever. It carries DMA_ERROR when
  // the QP pipeline answers that its error found the QP ready, so a QP reports one write
  // failure. The rewrite goes into the pipeline after register commands and ahead of new
  // jobs, once the answer is in. A rewrite that fails as well marks its CQ lost.
  logic                       rw_valid;
  logic                       rw_due;  // a failed write waits at the done stage
  logic     [            1:0] rw_wait;  // cycles until the QP pipeline answers
  job_t                       rw_job;
  logic     [SLOT_ADDR_W-1:0] rw_slot;
  logic                       rw_phase;
  logic                       lost_valid;
  logic                       lost_due;  // a failed rewrite waits at the done stage
  cqn_t                       lost_cqn;

  // S0: ADMIT AND READ CQ STATE
  logic                       s0_cmd;
  logic                       s0_rewrite;
  logic                       s0_lost;
  logic                       s0_job;
  logic                       s0_valid;
  cqn_t                       s0_cqn;
  trk_ptr_t                   inflight;  // admitted jobs not yet done
  logic                       trk_free;

  assign trk_free   = (32'(inflight) < TRK_DEPTH);
  assign job_ready  = init_done && !cmd_valid && trk_free && !rw_valid && !rw_due && !lost_valid;
  assign s0_cmd     = cmd_valid && init_done;
  assign s0_rewrite = rw_valid && (rw_wait == '0) && init_done && !cmd_valid && trk_free;
  assign s0_lost    = lost_valid && init_done && !cmd_valid && !s0_rewrite;
  assign s0_job     = job_valid && job_ready;
  assign s0_valid   = s0_cmd || s0_rewrite || s0_lost || s0_job;
  assign s0_cqn     = s0_cmd ? cmd_cqn : s0_rewrite ? rw_job.cqn : s0_lost ? lost_cqn : job.cqn;

  logic                     s1_valid;
  cq_op_e                   s1_op;
  cqn_t                     s1_cqn;
  logic                     s1_fwd;  // previous op wrote this CQ
  job_t                     s1_job;
  logic   [SLOT_ADDR_W-1:0] s1_base;
  logic   [ RING_LOG_W-1:0] s1_size_log;
  idx_t                     s1_ci;
  logic   [SLOT_ADDR_W-1:0] s1_rw_slot;
  logic                     s1_rw_phase;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_fwd   <= 1'b0;
    end else begin
      s1_valid <= s0_valid;
      s1_fwd   <= s0_valid && s1_valid && (s1_cqn == s0_cqn);
    end
  end

  always_ff @(posedge clk) begin
    if (s0_valid) begin
      s1_cqn      <= s0_cqn;
      s1_job      <= s0_rewrite ? rw_job : job;
      s1_base     <= cmd_base;
      s1_size_log <= cmd_size_log;
      s1_ci       <= cmd_ci;
      s1_rw_slot  <= rw_slot;
      s1_rw_phase <= rw_phase;
      if (s0_rewrite) begin
        s1_op <= CQ_OP_REWRITE;
      end else if (s0_lost) begin
        s1_op <= CQ_OP_LOST;
      end else if (!s0_cmd) begin
        s1_op <= CQ_OP_JOB;
      end else if (cmd_setup) begin
        s1_op <= CQ_OP_SETUP;
      end else begin
        s1_op <= CQ_OP_DOORBELL;
      end
    end
  end

  // S1: UPDATE CQ STATE
  // The state RAM returns the old word when the previous op writes the same
  // CQ, so that op's result is forwarded. Back-to-back jobs on one CQ then
  // take consecutive slots.
  cq_state_t             st_rdata;
  cq_state_t             fwd_state;
  cq_state_t             s1_cur;
  cq_state_t             s1_next;
  idx_t                  s1_mask;
  idx_t                  s1_used;
  idx_t                  s1_pi_next;  // found beside the full check, not after it
  logic                  s1_full;
  logic                  s1_drop;
  logic                  s1_phase;
  logic                  st_we;
  logic      [CQ_AW-1:0] st_waddr;
  cq_state_t             st_wdata;
  cq_stat_t              stat_wdata;
  cq_stat_t              stat_rdata;

  assign s1_cur     = s1_fwd ? fwd_state : st_rdata;
  assign s1_mask    = ~(IDX_W'({IDX_W{1'b1}}) << s1_cur.size_log);
  assign s1_used    = s1_cur.pi - s1_cur.ci;
  assign s1_pi_next = s1_cur.pi + 1'b1;
  assign s1_full    = (s1_used > s1_mask);
  assign s1_phase   = !s1_cur.pi[s1_cur.size_log];
  assign s1_drop    = (s1_op == CQ_OP_JOB) && s1_full;

  always_comb begin
    s1_next = s1_cur;
    unique case (s1_op)
      CQ_OP_SETUP: begin
        s1_next.base     = s1_base;
        s1_next.size_log = s1_size_log;
        s1_next.pi       = '0;
        s1_next.ci       = '0;
        s1_next.overrun  = 1'b0;
        s1_next.lost     = 1'b0;
      end
      CQ_OP_DOORBELL: begin
        s1_next.ci = s1_ci;
      end
      CQ_OP_REWRITE: begin
      end
      CQ_OP_LOST: begin
        s1_next.lost = 1'b1;
      end
      default: begin
        if (s1_full) begin
          s1_next.overrun = 1'b1;
        end else begin
          s1_next.pi = s1_pi_next;
        end
      end
    endcase
  end

  assign st_we              = s1_valid || !init_done;
  assign st_waddr           = init_done ? s1_cqn[CQ_AW-1:0] : sweep_addr;
  assign st_wdata           = init_done ? s1_next : '0;
  assign stat_wdata.overrun = st_wdata.overrun;
  assign stat_wdata.lost    = st_wdata.lost;
  assign stat_wdata.pi      = st_wdata.pi;

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      fwd_state <= s1_next;
    end
  end

  nv_ram_1r1w #(
      .DEPTH(NUM_CQ),
      .WIDTH($bits(cq_state_t))
  ) u_state (
      .clk  (clk),
      .we   (st_we),
      .waddr(st_waddr),
      .wdata(st_wdata),
      .re   (s0_valid),
      .raddr(s0_cqn[CQ_AW-1:0]),
      .rdata(st_rdata)
  );

  // Copy of the producer index and overrun flag for CQ_STAT
  // The read waits for the sweep. A reset held low from power-up leaves the CQ_STAT select
  // unknown until the first clock edge, and the RAM checks its read address at that edge.
  nv_ram_1r1w #(
      .DEPTH(NUM_CQ),
      .WIDTH($bits(cq_stat_t))
  ) u_stat (
      .clk  (clk),
      .we   (st_we),
      .waddr(st_waddr),
      .wdata(stat_wdata),
      .re   (init_done),
      .raddr(cq_stat_cqn[CQ_AW-1:0]),
      .rdata(stat_rdata)
  );

  assign cq_stat_overrun = stat_rdata.overrun;
  assign cq_stat_lost    = stat_rdata.lost;
  assign cq_stat_pi      = stat_rdata.pi;

  // S2: SLOT ADDRESS AND TRACKER ALLOCATION
  logic                       s2_valid;
  logic                       s2_rewrite;
  logic                       s2_drop;
  logic                       s2_phase;
  logic     [ SLOT_IDX_W-1:0] s2_slot;
  logic     [SLOT_ADDR_W-1:0] s2_base;
  job_t                       s2_job;
  trk_cqe_t                   s2_cqe;
  trk_ptr_t                   tail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid && ((s1_op == CQ_OP_JOB) || (s1_op == CQ_OP_REWRITE));
    end
  end

  // A rewrite brings its slot address, which goes in as the base of slot 0
  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_rewrite <= (s1_op == CQ_OP_REWRITE);
      s2_drop    <= s1_drop;
      s2_job     <= s1_job;
      if (s1_op == CQ_OP_REWRITE) begin
        s2_phase <= s1_rw_phase;
        s2_slot  <= '0;
        s2_base  <= s1_rw_slot;
      end else begin
        s2_phase <= s1_phase;
        s2_slot  <= SLOT_IDX_W'(s1_cur.pi & s1_mask);
        s2_base  <= s1_cur.base;
      end
    end
  end

  always_comb begin
    s2_cqe.slot_addr = s2_base | SLOT_ADDR_W'(s2_slot);  // base aligned to the ring
    s2_cqe.phase     = s2_phase;
    s2_cqe.qpn       = s2_job.qpn;
    s2_cqe.idx       = s2_job.idx;
    s2_cqe.is_recv   = s2_job.is_recv;
    s2_cqe.status    = s2_job.status;
    s2_cqe.bytes     = s2_job.bytes;
    s2_cqe.wr_id     = s2_job.wr_id;
  end

  assign cnt_overrun = s2_valid && s2_drop;

  // TRACKER
  // Every job holds one entry from S2 until its done. Dropped entries are
  // skipped by the read and write walkers, and entries with wr_id on chip by
  // the read walker.
  logic dropped[TRK_DEPTH];
  logic no_read[TRK_DEPTH];  // dropped, or wr_id already known
  logic [WQE_ADDR_W-1:0] line_rdata;
  trk_cqe_t cqe_rdata;
  trk_job_t job_wdata;
  trk_job_t job_rdata;
  trk_ptr_t ar_ptr;
  trk_ptr_t aw_ptr;
  trk_ptr_t head;
  logic ar_issue;
  logic aw_issue;
  logic aw_read;  // the entry at aw_ptr takes a read result
  logic done_issue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail <= '0;
    end else if (s2_valid) begin
      tail <= tail + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      dropped[tail[TRK_AW-1:0]] <= s2_drop;
      no_read[tail[TRK_AW-1:0]] <= s2_drop || !s2_job.read_back;
    end
  end

  nv_ram_1r1w #(
      .DEPTH(TRK_DEPTH),
      .WIDTH(WQE_ADDR_W)
  ) u_trk_line (
      .clk  (clk),
      .we   (s2_valid),
      .waddr(tail[TRK_AW-1:0]),
      .wdata(s2_job.wqe_addr[ADDR_W-1:WQE_LOG]),
      .re   (ar_issue),
      .raddr(ar_ptr[TRK_AW-1:0]),
      .rdata(line_rdata)
  );

  nv_ram_1r1w #(
      .DEPTH(TRK_DEPTH),
      .WIDTH($bits(trk_cqe_t))
  ) u_trk_cqe (
      .clk  (clk),
      .we   (s2_valid),
      .waddr(tail[TRK_AW-1:0]),
      .wdata(s2_cqe),
      .re   (aw_issue),
      .raddr(aw_ptr[TRK_AW-1:0]),
      .rdata(cqe_rdata)
  );

  assign job_wdata = '{
          job: s2_job,
          slot_addr: s2_cqe.slot_addr,
          phase: s2_phase,
          rewrite: s2_rewrite
      };

  nv_ram_1r1w #(
      .DEPTH(TRK_DEPTH),
      .WIDTH($bits(trk_job_t))
  ) u_trk_job (
      .clk  (clk),
      .we   (s2_valid),
      .waddr(tail[TRK_AW-1:0]),
      .wdata(job_wdata),
      .re   (done_issue),
      .raddr(head[TRK_AW-1:0]),
      .rdata(job_rdata)
  );

  // WR_ID READ ADDRESS
  // Only drain jobs read their work entry back.
  logic ar_pending;
  logic ar_skip;
  logic ar_free;
  logic ar_out_valid;
  trk_ptr_t rd_issued;  // reads accepted by the bus
  logic rd_half[TRK_DEPTH];  // work entry in the upper half of its line

  assign ar_pending = (ar_ptr != tail);
  assign ar_skip    = no_read[ar_ptr[TRK_AW-1:0]];
  assign ar_free    = !ar_out_valid || cpl_ar_ready;
  assign ar_issue   = ar_pending && !ar_skip && ar_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_ptr       <= '0;
      ar_out_valid <= 1'b0;
      rd_issued    <= '0;
    end else begin
      if (ar_pending && (ar_skip || ar_free)) begin
        ar_ptr <= ar_ptr + 1'b1;
      end
      if (ar_free) begin
        ar_out_valid <= ar_issue;
      end
      if (cpl_ar_valid && cpl_ar_ready) begin
        rd_issued <= rd_issued + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cpl_ar_valid && cpl_ar_ready) begin
      rd_half[rd_issued[TRK_AW-1:0]] <= line_rdata[0];
    end
  end

  always_comb begin
    cpl_ar      = '0;
    cpl_ar.id   = AXI_ID_WRID_READ;
    cpl_ar.addr = {line_rdata[WQE_ADDR_W-1:1], BEAT_LOG'(0)};
    cpl_ar.len  = 8'd0;
  end

  assign cpl_ar_valid = ar_out_valid;

  // WR_ID READ DATA
  // Reads on one ID return in order, so results are kept in arrival order
  // and consumed in order by the write walker. Every read owns a tracker
  // entry, so the result store never overflows and R is never stalled.
  logic       r_half;
  rd_result_t r_result;
  rd_result_t result_rdata;
  trk_ptr_t   rd_returned;
  trk_ptr_t   rd_used;

  assign cpl_r_ready     = 1'b1;
  assign r_half          = rd_half[rd_returned[TRK_AW-1:0]];
  assign r_result.err    = (cpl_r.resp != AXI_OKAY);
  assign r_result.wr_id  = cpl_r.data[(r_half?WQE_BITS : 0)+:WRID_W];
  assign r_result.length = cpl_r.data[(r_half?WQE_BITS : 0)+WQE_LEN_BIT+:LEN_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_returned <= '0;
    end else if (cpl_r_valid) begin
      rd_returned <= rd_returned + 1'b1;
    end
  end

  nv_ram_1r1w #(
      .DEPTH(TRK_DEPTH),
      .WIDTH($bits(rd_result_t))
  ) u_rd_result (
      .clk  (clk),
      .we   (cpl_r_valid),
      .waddr(rd_returned[TRK_AW-1:0]),
      .wdata(r_result),
      .re   (aw_issue && aw_read),
      .raddr(rd_used[TRK_AW-1:0]),
      .rdata(result_rdata)
  );

  // ENTRY BUILD
  logic                  aw_pending;
  logic                  aw_drop;
  logic                  aw_step;  // the write walker moves on
  trk_ptr_t              aw_ptr_step;
  logic                  result_ready;
  logic                  build_valid;
  logic                  build_read;
  logic     [TRK_AW-1:0] build_ptr;
  logic                  build_free;
  logic                  build_load;
  logic                  build_err;
  cqe_t                  build_cqe;
  logic     [LINE_W-1:0] build_line;
  logic     [LANE_W-1:0] build_lane;

  assign aw_pending   = (aw_ptr != tail);
  assign result_ready = (rd_returned != rd_used);
  assign build_free   = !build_valid || build_load;
  assign aw_issue     = aw_pending && !aw_drop && (!aw_read || result_ready) && build_free;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_ptr      <= '0;
      rd_used     <= '0;
      build_valid <= 1'b0;
    end else begin
      if (aw_step) begin
        aw_ptr <= aw_ptr_step;
      end
      if (aw_issue && aw_read) begin
        rd_used <= rd_used + 1'b1;
      end
      if (build_free) begin
        build_valid <= aw_issue;
      end
    end
  end

  // FLAGS AT THE WRITE WALKER
  // The flags of the entry at aw_ptr are held in registers and loaded from the next entry as
  // the walker moves, because indexing the flag arrays with aw_ptr lay on the path into
  // rd_used. An entry written in the same cycle is taken from S2.
  assign aw_ptr_step = aw_ptr + 1'b1;
  assign aw_step     = aw_issue || (aw_pending && aw_drop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_drop <= 1'b0;
      aw_read <= 1'b0;
    end else if (aw_step) begin
      if (s2_valid && (tail == aw_ptr_step)) begin
        aw_drop <= s2_drop;
        aw_read <= s2_job.read_back && !s2_drop;
      end else begin
        aw_drop <= dropped[aw_ptr_step[TRK_AW-1:0]];
        aw_read <= !no_read[aw_ptr_step[TRK_AW-1:0]];
      end
    end else if (s2_valid && (tail == aw_ptr)) begin
      aw_drop <= s2_drop;
      aw_read <= s2_job.read_back && !s2_drop;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_issue) begin
      build_read <= aw_read;
      build_ptr  <= aw_ptr[TRK_AW-1:0];
    end
  end

  // A failed read leaves wr_id and a send's length at zero. The drain entry keeps its status,
  // because the drain has already given its QP the one error completion.
  assign build_err = build_read && result_rdata.err;

  always_comb begin
    build_cqe         = '0;
    build_cqe.wr_id   = cqe_rdata.wr_id;
    build_cqe.bytes   = cqe_rdata.bytes;
    build_cqe.idx     = cqe_rdata.idx;
    build_cqe.qpn     = cqe_rdata.qpn;
    build_cqe.status  = cqe_rdata.status;
    build_cqe.is_recv = cqe_rdata.is_recv;
    build_cqe.phase   = cqe_rdata.phase;
    if (build_read) begin
      build_cqe.wr_id = build_err ? '0 : result_rdata.wr_id;
      if (!cqe_rdata.is_recv) begin
        build_cqe.bytes = build_err ? '0 : result_rdata.length;
      end
    end
  end

  assign build_line = cqe_rdata.slot_addr[SLOT_ADDR_W-1:LANE_W];
  assign build_lane = cqe_rdata.slot_addr[LANE_W-1:0];

  // ENTRY WRITE
  // Entries gather in the output beat while the next one goes to the following slot of the
  // same line. The beat is offered once that fails, with one strobe group an entry, or after
  // GATHER_WAIT cycles without a next entry. Payload and completion writes share one write
  // channel, so at small messages a beat of one entry costs as much as a packet.
  logic out_valid;
  logic out_open;  // still taking entries
  logic aw_out_valid;
  logic w_out_valid;
  logic [LINE_W-1:0] out_line;
  logic [LANE_W-1:0] out_lane;  // lane of the newest entry
  logic [CQE_LANES-1:0] out_lanes;
  cqe_t out_cqe[CQE_LANES];
  logic [TRK_AW-1:0] out_ptr;  // tracker entry of the newest entry
  logic out_merge;
  logic out_offer;
  logic out_full;  // newest entry in the last lane
  logic [$clog2(GATHER_WAIT+1)-1:0] out_wait;
  logic out_done;
  logic wr_last[TRK_DEPTH];  // by job: last entry of its write
  logic rd_err[TRK_DEPTH];  // by job: the entry carries DMA_ERROR

  assign out_merge  = out_open && build_valid && (build_line == out_line) && !out_full &&
                      (build_lane == out_lane + 1'b1);
  assign out_full = (32'(out_lane) == CQE_LANES - 1);
  assign out_offer  = out_open && !out_merge &&
                      (build_valid || out_full || (32'(out_wait) == GATHER_WAIT));
  assign out_done   = out_valid && !out_open && (!aw_out_valid || cpl_aw_ready) &&
                      (!w_out_valid || cpl_w_ready);
  assign build_load = build_valid && (!out_valid || out_done || out_merge);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid    <= 1'b0;
      out_open     <= 1'b0;
      out_wait     <= '0;
      aw_out_valid <= 1'b0;
      w_out_valid  <= 1'b0;
    end else begin
      if (build_load) begin
        out_wait <= '0;
      end else if (out_open && !aw_issue && !build_valid) begin
        out_wait <= out_wait + 1'b1;
      end
      if (build_load) begin
        out_valid <= 1'b1;
        out_open  <= 1'b1;
      end else if (out_done) begin
        out_valid <= 1'b0;
      end else if (out_offer) begin
        out_open <= 1'b0;
      end
      if (out_offer) begin
        aw_out_valid <= 1'b1;
      end else if (cpl_aw_ready) begin
        aw_out_valid <= 1'b0;
      end
      if (out_offer) begin
        w_out_valid <= 1'b1;
      end else if (cpl_w_ready) begin
        w_out_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (build_load) begin
      out_line            <= build_line;
      out_lane            <= build_lane;
      out_ptr             <= build_ptr;
      out_cqe[build_lane] <= build_cqe;
      wr_last[build_ptr]  <= 1'b0;
      rd_err[build_ptr]   <= build_err;
      if (out_merge) begin
        out_lanes[build_lane] <= 1'b1;
      end else begin
        out_lanes <= CQE_LANES'(1) << build_lane;
      end
    end
    if (out_offer) begin
      wr_last[out_ptr] <= 1'b1;
    end
  end

  always_comb begin
    cpl_aw      = '0;
    cpl_aw.id   = AXI_ID_CQE_WRITE;
    cpl_aw.addr = {out_line, BEAT_LOG'(0)};
    cpl_aw.len  = 8'd0;
  end

  always_comb begin
    cpl_w = '0;
    for (int lane = 0; lane < CQE_LANES; lane++) begin
      cpl_w.data[lane*CQE_W+:CQE_W]         = out_cqe[lane];
      cpl_w.strb[lane*CQE_BYTES+:CQE_BYTES] = {CQE_BYTES{out_lanes[lane]}};
    end
    cpl_w.last = 1'b1;
  end

  assign cpl_aw_valid = aw_out_valid;
  assign cpl_w_valid  = w_out_valid;

  // WRITE RESPONSES
  logic     wr_resp_err[TRK_DEPTH];  // by write order: the write failed
  trk_ptr_t wr_issued;
  trk_ptr_t wr_acked;
  trk_ptr_t wr_retired;

  assign cpl_b_ready = 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_issued <= '0;
      wr_acked  <= '0;
    end else begin
      if (out_offer) begin
        wr_issued <= wr_issued + 1'b1;
      end
      if (cpl_b_valid) begin
        wr_acked <= wr_acked + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cpl_b_valid) begin
      wr_resp_err[wr_acked[TRK_AW-1:0]] <= (cpl_b.resp != AXI_OKAY);
    end
  end

  // DONE
  // A failed job waits here until the QP pipeline takes its error, and a failed write also
  // until the rewrite before it has gone in. The done of a failed write comes with its
  // rewrite. A failed write counts once, with the last of its entries. A job with both a read
  // and a write error counts two responses, so the next done waits one cycle for the second
  // pulse.
  logic done_pending;
  logic done_drop;
  logic done_acked;
  logic done_err;
  logic done_wait;
  logic done_retire;
  logic done_free;
  logic done_double;
  logic done_q_valid;
  logic done_q_read_err;
  logic done_q_write_err;
  logic done_q_last;  // last entry of its write
  logic extra_err;

  assign done_pending = (head != tail);
  assign done_drop    = dropped[head[TRK_AW-1:0]];
  assign done_acked   = (wr_acked != wr_retired);
  assign rw_due       = done_q_valid && done_q_write_err && !job_rdata.rewrite;
  assign lost_due     = done_q_valid && done_q_write_err && job_rdata.rewrite;
  assign done_err     = done_q_valid && !job_rdata.rewrite && (done_q_read_err || done_q_write_err);
  assign done_wait    = (rw_due && rw_valid) || (lost_due && lost_valid);
  assign done_retire  = done_q_valid && !done_wait && (!done_err || err_ready);
  assign done_free    = !done_q_valid || done_retire;
  assign done_double  = done_retire && done_q_read_err && done_q_write_err && done_q_last;
  assign done_issue   = done_pending && (done_drop || done_acked) && done_free && !done_double;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head             <= '0;
      wr_retired       <= '0;
      inflight         <= '0;
      done_q_valid     <= 1'b0;
      done_q_read_err  <= 1'b0;
      done_q_write_err <= 1'b0;
      done_q_last      <= 1'b0;
      extra_err        <= 1'b0;
    end else begin
      if (done_issue) begin
        head <= head + 1'b1;
      end
      if (done_issue && !done_drop && wr_last[head[TRK_AW-1:0]]) begin
        wr_retired <= wr_retired + 1'b1;
      end
      inflight <= inflight + trk_ptr_t'(s0_job || s0_rewrite) - trk_ptr_t'(done_issue);
      if (done_free) begin
        done_q_valid     <= done_issue;
        done_q_read_err  <= done_issue && !done_drop && rd_err[head[TRK_AW-1:0]];
        done_q_write_err <= done_issue && !done_drop && wr_resp_err[wr_retired[TRK_AW-1:0]];
        done_q_last      <= done_issue && !done_drop && wr_last[head[TRK_AW-1:0]];
      end
      extra_err <= done_double;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rw_valid   <= 1'b0;
      rw_wait    <= '0;
      lost_valid <= 1'b0;
    end else begin
      rw_wait <= {rw_wait[0], done_retire && rw_due};
      if (done_retire && rw_due) begin
        rw_valid <= 1'b1;
      end else if (s0_rewrite) begin
        rw_valid <= 1'b0;
      end
      if (done_retire && lost_due) begin
        lost_valid <= 1'b1;
      end else if (s0_lost) begin
        lost_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (done_retire && rw_due) begin
      rw_job   <= job_rdata.job;
      rw_slot  <= job_rdata.slot_addr;
      rw_phase <= job_rdata.phase;
    end else if (rw_wait[1] && err_first) begin
      rw_job.status <= ST_DMA_ERROR;
    end
    if (done_retire && lost_due) begin
      lost_cqn <= job_rdata.job.cqn;
    end
  end

  assign done_valid = done_retire && !rw_due;
  assign done = job_rdata.job;
  assign err_valid = done_err && !done_wait;
  assign err_qpn = job_rdata.job.qpn;
  assign err_send = !job_rdata.job.is_recv;
  assign cnt_axi_error = (done_retire && (done_q_read_err || (done_q_write_err && done_q_last))) ||
                         extra_err;

`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  property held(valid, ready, data);
    valid && !ready |=> valid && $stable(
        data
    );
  endproperty

  // Register side
  a_cmd_one_at_a_time :
  assert property (!(cq_setup_valid && cq_db_valid));
  a_cmd_after_init :
  assert property (cq_setup_valid || cq_db_valid |-> init_done);
  a_setup_cqn :
  assert property (cq_setup_valid |-> (32'(cq_setup.cqn) < NUM_CQ) && (cq_setup.size_log != '0));
  a_db_cqn :
  assert property (cq_db_valid |-> 32'(cq_db_cqn) < NUM_CQ);

  // Handshakes
  a_job_cqn :
  assert property (job_valid |-> 32'(job.cqn) < NUM_CQ);
  a_job_held :
  assert property (held(job_valid, job_ready, job));
  a_ar_held :
  assert property (held(cpl_ar_valid, cpl_ar_ready, cpl_ar));
  a_aw_held :
  assert property (held(cpl_aw_valid, cpl_aw_ready, cpl_aw));
  a_w_held :
  assert property (held(cpl_w_valid, cpl_w_ready, cpl_w));
  a_err_held :
  assert property (held(err_valid, err_ready, err_qpn));
  a_r_expected :
  assert property (cpl_r_valid |-> (rd_returned != rd_issued) && cpl_r.last &&
    (cpl_r.id == AXI_ID_WRID_READ));
  a_b_expected :
  assert property (cpl_b_valid |-> (wr_acked != wr_issued) && (cpl_b.id == AXI_ID_CQE_WRITE));

  // Tracker order: done, entry write, read, allocation
  a_inflight :
  assert property (32'(inflight) <= TRK_DEPTH);
  a_tail_head :
  assert property (32'(trk_ptr_t'(tail - head)) <= TRK_DEPTH);
  a_aw_behind_ar :
  assert property (trk_ptr_t'(aw_ptr - head) <= trk_ptr_t'(ar_ptr - head));
  a_ar_behind_tail :
  assert property (trk_ptr_t'(ar_ptr - head) <= trk_ptr_t'(tail - head));
  a_results_bounded :
  assert property (32'(trk_ptr_t'(rd_issued - rd_used)) <= TRK_DEPTH);
  a_writes_bounded :
  assert property (32'(trk_ptr_t'(wr_issued - wr_retired)) <= TRK_DEPTH);
  a_beat_has_entry :
  assert property (out_valid |-> (out_lanes != '0));
  a_beat_held :
  assert property (out_valid && !out_open && !out_done |=> out_valid && !out_open && $stable(
      out_lanes
  ));
  a_no_job_in_sweep :
  assert property (!init_done |-> !s0_valid);
  a_answer_awaited :
  assert property (rw_wait != '0 |-> rw_valid && !s0_rewrite);
`endif

endmodule
