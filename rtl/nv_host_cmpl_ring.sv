// Completion writer front: CQ ring state, register commands and slot allocation
module nv_host_cmpl_ring
  import nv_pkg::*;
  import nv_host_cmpl_pkg::*;
#(
    parameter nv_cfg_t CFG = NV_CFG_DEFAULT,
    parameter type job_t = nv_cpl_job_t,
    parameter type setup_t = nv_cq_setup_t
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
    output logic   cq_stat_error,
    output idx_t   cq_stat_err_idx,
    output idx_t   cq_stat_pi,

    // Jobs
    input  logic job_valid,
    output logic job_ready,
    input  job_t job,
    input  logic trk_free,   // the tracker has room for one more job
    output logic admit,      // a job or rewrite takes a tracker entry

    // Rewrites from the done stage
    input  logic       rw_valid,
    input  logic       rw_answered,  // the QP pipeline has answered for the rewrite
    input  logic       rw_due,
    input  job_t       rw_job,
    input  slot_addr_t rw_slot,
    input  logic       rw_phase,
    input  idx_t       rw_ring_idx,
    output logic       rw_taken,

    // Ring error: set by a failed rewrite, looked up by the entry write
    input  logic set_err_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // High bits are unused when num_cq is below 256, as for cq_stat_cqn
    input  cqn_t set_err_cqn,
    input  cqn_t out_cqn,
    /* verilator lint_on UNUSEDSIGNAL */
    input  idx_t set_err_idx,
    output logic out_err,

    // Allocated entries
    output logic     s2_valid,
    output logic     s2_rewrite,
    output logic     s2_drop,
    output logic     s2_phase,
    output job_t     s2_job,
    output trk_cqe_t s2_cqe,

    // Counters
    output logic cnt_overrun,
    output logic cnt_cq_error
);

  localparam int unsigned NUM_CQ = CFG.num_cq;
  localparam int unsigned CQ_AW = (NUM_CQ > 1) ? $clog2(NUM_CQ) : 1;
  localparam int unsigned CQ_SLOTS = 1 << CQ_AW;

  typedef enum logic [2:0] {
    CQ_OP_JOB = 3'd0,
    CQ_OP_SETUP = 3'd1,
    CQ_OP_DOORBELL = 3'd2,
    CQ_OP_REWRITE = 3'd3
  } cq_op_e;

  typedef struct packed {
    slot_addr_t            base;
    logic [RING_LOG_W-1:0] size_log;
    idx_t                  pi;
    idx_t                  ci;
    logic                  overrun;
  } cq_state_t;

  typedef struct packed {
    logic overrun;
    idx_t pi;
  } cq_stat_t;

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
  logic                        cmd_valid;
  logic                        cmd_setup;
  cqn_t                        cmd_cqn;
  slot_addr_t                  cmd_base;
  logic       [RING_LOG_W-1:0] cmd_size_log;
  idx_t                        cmd_ci;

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

  // S0: ADMIT AND READ CQ STATE
  // A rewrite goes in after register commands and ahead of new jobs, once the QP pipeline has
  // answered for it.
  logic s0_cmd;
  logic s0_rewrite;
  logic s0_job;
  logic s0_valid;
  cqn_t s0_cqn;

  assign job_ready  = init_done && !cmd_valid && trk_free && !rw_valid && !rw_due;
  assign s0_cmd     = cmd_valid && init_done;
  assign s0_rewrite = rw_valid && rw_answered && init_done && !cmd_valid && trk_free;
  assign s0_job     = job_valid && job_ready;
  assign s0_valid   = s0_cmd || s0_rewrite || s0_job;
  assign s0_cqn     = s0_cmd ? cmd_cqn : s0_rewrite ? rw_job.cqn : job.cqn;
  assign admit      = s0_job || s0_rewrite;
  assign rw_taken   = s0_rewrite;

  logic                        s1_valid;
  cq_op_e                      s1_op;
  cqn_t                        s1_cqn;
  logic                        s1_fwd;  // previous op wrote this CQ
  job_t                        s1_job;
  slot_addr_t                  s1_base;
  logic       [RING_LOG_W-1:0] s1_size_log;
  idx_t                        s1_ci;
  slot_addr_t                  s1_rw_slot;
  logic                        s1_rw_phase;
  idx_t                        s1_rw_ring_idx;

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
      s1_cqn         <= s0_cqn;
      s1_job         <= s0_rewrite ? rw_job : job;
      s1_base        <= cmd_base;
      s1_size_log    <= cmd_size_log;
      s1_ci          <= cmd_ci;
      s1_rw_slot     <= rw_slot;
      s1_rw_phase    <= rw_phase;
      s1_rw_ring_idx <= rw_ring_idx;
      if (s0_rewrite) begin
        s1_op <= CQ_OP_REWRITE;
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
  logic                  s1_err;  // the ring is in error
  logic                  s1_drop;
  logic                  s1_phase;
  logic                  st_we;
  logic      [CQ_AW-1:0] st_waddr;
  cq_state_t             st_wdata;
  cq_stat_t              stat_wdata;
  cq_stat_t              stat_rdata;

  assign s1_cur = s1_fwd ? fwd_state : st_rdata;
  assign s1_mask = ~(IDX_W'({IDX_W{1'b1}}) << s1_cur.size_log);
  assign s1_used = s1_cur.pi - s1_cur.ci;
  assign s1_pi_next = s1_cur.pi + 1'b1;
  assign s1_full = (s1_used > s1_mask);
  assign s1_phase = !s1_cur.pi[s1_cur.size_log];
  assign s1_drop    = ((s1_op == CQ_OP_JOB) && (s1_full || s1_err)) ||
                      ((s1_op == CQ_OP_REWRITE) && s1_err);

  always_comb begin
    s1_next = s1_cur;
    unique case (s1_op)
      CQ_OP_SETUP: begin
        s1_next.base     = s1_base;
        s1_next.size_log = s1_size_log;
        s1_next.pi       = '0;
        s1_next.ci       = '0;
        s1_next.overrun  = 1'b0;
      end
      CQ_OP_DOORBELL: begin
        s1_next.ci = s1_ci;
      end
      CQ_OP_REWRITE: begin
      end
      default: begin
        // A ring in error keeps its producer index and overrun flag
        if (s1_full && !s1_err) begin
          s1_next.overrun = 1'b1;
        end else if (!s1_err) begin
          s1_next.pi = s1_pi_next;
        end
      end
    endcase
  end

  assign st_we              = s1_valid || !init_done;
  assign st_waddr           = init_done ? s1_cqn[CQ_AW-1:0] : sweep_addr;
  assign st_wdata           = init_done ? s1_next : '0;
  assign stat_wdata.overrun = st_wdata.overrun;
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
  assign cq_stat_pi      = stat_rdata.pi;

  // RING ERROR
  // The flags are flops rather than a field of the ring state, so a failed rewrite stops the
  // next entry write of its ring in the cycle after its response. The index is kept from the
  // first failure and reads zero while the flag is clear.
  logic [CQ_SLOTS-1:0] ring_err;
  logic                stat_err;
  idx_t                err_idx_rdata;
  logic                err_first;

  assign s1_err    = ring_err[s1_cqn[CQ_AW-1:0]];
  assign out_err   = ring_err[out_cqn[CQ_AW-1:0]];
  assign err_first = set_err_valid && !ring_err[set_err_cqn[CQ_AW-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_err <= '0;
      stat_err <= 1'b0;
    end else begin
      if (set_err_valid) begin
        ring_err[set_err_cqn[CQ_AW-1:0]] <= 1'b1;
      end
      if (s1_valid && (s1_op == CQ_OP_SETUP)) begin
        ring_err[s1_cqn[CQ_AW-1:0]] <= 1'b0;
      end
      if (init_done) begin
        stat_err <= ring_err[cq_stat_cqn[CQ_AW-1:0]];
      end
    end
  end

  nv_ram_1r1w #(
      .DEPTH(NUM_CQ),
      .WIDTH(IDX_W)
  ) u_err_idx (
      .clk  (clk),
      .we   (err_first),
      .waddr(set_err_cqn[CQ_AW-1:0]),
      .wdata(set_err_idx),
      .re   (init_done),
      .raddr(cq_stat_cqn[CQ_AW-1:0]),
      .rdata(err_idx_rdata)
  );

  assign cq_stat_error   = stat_err;
  assign cq_stat_err_idx = stat_err ? err_idx_rdata : '0;

  // S2: SLOT ADDRESS
  logic       [SLOT_IDX_W-1:0] s2_slot;
  slot_addr_t                  s2_base;
  idx_t                        s2_ring_idx;
  logic                        s2_in_error;  // dropped because the ring is in error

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
      s2_rewrite  <= (s1_op == CQ_OP_REWRITE);
      s2_drop     <= s1_drop;
      s2_in_error <= s1_err;
      s2_job      <= s1_job;
      if (s1_op == CQ_OP_REWRITE) begin
        s2_phase    <= s1_rw_phase;
        s2_slot     <= '0;
        s2_base     <= s1_rw_slot;
        s2_ring_idx <= s1_rw_ring_idx;
      end else begin
        s2_phase    <= s1_phase;
        s2_slot     <= SLOT_IDX_W'(s1_cur.pi & s1_mask);
        s2_base     <= s1_cur.base;
        s2_ring_idx <= s1_cur.pi;
      end
    end
  end

  always_comb begin
    s2_cqe.cqn       = s2_job.cqn;
    s2_cqe.rewrite   = s2_rewrite;
    s2_cqe.ring_idx  = s2_ring_idx;
    s2_cqe.slot_addr = s2_base | SLOT_ADDR_W'(s2_slot);  // base aligned to the ring
    s2_cqe.phase     = s2_phase;
    s2_cqe.qpn       = s2_job.qpn;
    s2_cqe.idx       = s2_job.idx;
    s2_cqe.is_recv   = s2_job.is_recv;
    s2_cqe.status    = s2_job.status;
    s2_cqe.bytes     = s2_job.bytes;
    s2_cqe.wr_id     = s2_job.wr_id;
  end

  // A rewrite dropped for a ring error is not counted, because its entry was written once
  assign cnt_overrun  = s2_valid && s2_drop && !s2_in_error;
  assign cnt_cq_error = s2_valid && s2_drop && s2_in_error && !s2_rewrite;

`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  property held(valid, ready, data);
    valid && !ready |=> valid && $stable(
        data
    );
  endproperty

  a_cmd_one_at_a_time :
  assert property (!(cq_setup_valid && cq_db_valid));
  a_cmd_after_init :
  assert property (cq_setup_valid || cq_db_valid |-> init_done);
  a_setup_cqn :
  assert property (cq_setup_valid |-> (32'(cq_setup.cqn) < NUM_CQ) && (cq_setup.size_log != '0));
  a_db_cqn :
  assert property (cq_db_valid |-> 32'(cq_db_cqn) < NUM_CQ);
  a_job_cqn :
  assert property (job_valid |-> 32'(job.cqn) < NUM_CQ);
  a_job_held :
  assert property (held(job_valid, job_ready, job));
  a_no_job_in_sweep :
  assert property (!init_done |-> !s0_valid);
  a_error_holds_state :
  assert property (s1_valid && s1_err && (s1_op == CQ_OP_JOB) |-> s1_next == s1_cur);
  a_error_index_zero :
  assert property (!cq_stat_error |-> cq_stat_err_idx == '0);
`endif

endmodule
