// Transmit tables and the pipeline that applies instructions and service turns
module nv_pkt_gen_table
  import nv_pkg::*;
  import nv_pkt_gen_pkg::*;
#(
    parameter nv_cfg_t CFG = NV_CFG_DEFAULT,
    parameter type instr_t = nv_gen_instr_t,
    localparam int unsigned QW = $clog2(CFG.num_qp),
    localparam int unsigned RETX_CNT_W = $clog2(CFG.retx_slots + 1)
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    // Instructions
    input  logic       instr_valid,
    output logic       instr_ready,
    input  instr_t     instr,
    output logic       ack_push_valid,
    input  logic       ack_push_ready,
    output nv_pg_ack_t ack_push,

    // tx_next read port
    input  logic txn_rd_valid,
    // QPN bits above the table index are zero below 4,096 QPs
    /* verilator lint_off UNUSEDSIGNAL */
    input  qpn_t txn_rd_qpn,
    /* verilator lint_on UNUSEDSIGNAL */
    output psn_t txn_rd_psn,

    // Read IDs
    input  logic                      pool_ok,
    input  read_id_t                  pool_id,
    input  logic     [RETX_CNT_W-1:0] retx_avail,
    input  read_id_t                  retx_free_first,
    input  read_id_t                  retx_free_second,
    output logic                      pop_reserve,
    output read_id_t                  pop_id,
    output logic                      retx_reserve_fast,
    output read_id_t                  retx_fast_slot,
    output logic                      id_release,
    output read_id_t                  id_release_slot,

    // Locate datapath, issued at T2 and answered at T7
    output logic                    loc_valid,
    output logic        [   QW-1:0] loc_qpn,
    output psn_t                    loc_psn,
    output nv_pg_lane_t [LANES-1:0] loc_lanes,
    output mtu_log_t                loc_mtu_log,
    output logic                    loc_data,
    output psn_t                    loc_tx_limit,
    input  logic                    loc_found,
    input  msn_t                    loc_msn,
    input  len_t                    loc_offset,
    input  len_t                    loc_msg_len,
    input  addr_t                   loc_addr,
    input  npkt_t                   loc_npkts,
    input  logic                    loc_split,
    input  pkt_len_t                loc_bytes,

    // Chunk commit
    output logic         commit_valid,
    output nv_pg_chunk_t commit,
    output logic         flush_mark_valid,
    output qpn_t         flush_mark_qpn,
    output logic         confirm_mark_valid,
    output qpn_t         confirm_mark_qpn,
    output psn_t         confirm_mark_una,
    output cq_tag_t      confirm_mark_tag,
    output logic         retx_dropped
);

  localparam int unsigned NQ = CFG.num_qp;
  localparam int unsigned MASK_W = SACK_W;
  localparam int unsigned SHIFT_W = $clog2(MASK_W);
  localparam int unsigned HIGH_W = PSN_W - SHIFT_W;
  localparam int unsigned GROUP = 8;  // mask bits searched at once for the picked PSN
  localparam int unsigned GROUP_LOG = $clog2(GROUP);
  localparam int unsigned GROUPS = MASK_W / GROUP;

  typedef logic [QW-1:0] qidx_t;

  // Words written at T2, in one table
  typedef struct packed {
    nv_pg_lane_t [LANES-1:0] lanes;
    nv_pg_pend_t             pend;
    nv_pg_ctl_t              ctl;
  } state_t;

  typedef struct packed {
    nv_pg_op_e          kind;
    qidx_t              qpn;
    psn_t               psn_a;
    psn_t               psn_b;
    psn_t               psn_c;
    logic [HIGH_W-1:0]  psn_c_lower;   // upper bits of psn_c less the mask width
    msn_t               msn;
    slot_t              slot;
    mtu_log_t           mtu_log;
    cq_tag_t            tag;
    sack_t              mask;          // based at psn_a
    logic               rebase_up;     // mask moves to higher bits
    logic               rebase_down;
    logic [SHIFT_W-1:0] rebase_shift;
    logic               has_id;
    read_id_t           read_id;
    logic               fwd_t2;        // T2 holds the same QP
    logic               fwd_wb;        // the last T2 write was the same QP
    logic               snoop_hit;
    nv_pg_next_t        snoop;
  } t1_t;

  typedef struct packed {
    nv_pg_op_e          kind;
    qidx_t              qpn;
    nv_pg_ctl_t         ctl;
    nv_pg_pend_t        pend;        // mask before the pick, on_ring as T1 found it
    logic [LANES-1:0]   lane_we;
    nv_pg_lane_t        lane_wdata;
    nv_pg_next_t        next;
    logic               data_issue;
    logic               pick;
    logic               pick_probe;
    logic [SHIFT_W-1:0] pick_index;  // lowest set bit of the mask
    logic               has_id;
    read_id_t           read_id;
    psn_t               open_psn;
    cq_tag_t            tag;
    logic [HIGH_W-1:0]  una_carry;   // upper bits of una plus one
  } t2_t;

  // INIT SWEEP
  qidx_t sweep_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_addr <= '0;
      init_done  <= 1'b0;
    end else if (!init_done) begin
      sweep_addr <= sweep_addr + 1'b1;
      if (sweep_addr == QW'(NQ - 1)) begin
        init_done <= 1'b1;
      end
    end
  end

  // PIPELINE REGISTERS
  logic                    t1_valid;
  t1_t                     t1;
  logic                    t2_valid;
  t2_t                     t2;
  nv_pg_lane_t [LANES-1:0] t2_lanes;
  nv_pg_pend_t             t2_pend;

  // Last write at T2, for reads issued in the same cycle
  nv_pg_ctl_t              wb_ctl;
  nv_pg_pend_t             wb_pend;
  logic        [LANES-1:0] wb_lane_we;
  nv_pg_lane_t             wb_lane_wdata;

  // T7 write of the next word
  logic                    t7_write;
  qidx_t                   t7_qpn;
  nv_pg_next_t             t7_next;

  // RINGS
  logic                    retx_ring_valid;
  qidx_t                   retx_ring_qpn;
  logic                    data_ring_valid;
  qidx_t                   data_ring_qpn;

  // T0 SELECT
  logic                    t1_may_fast;
  logic                    pop_retx;
  logic                    pop_data;
  logic                    t0_valid;
  nv_pg_op_e               t0_kind;
  qidx_t                   t0_qpn;

  nv_pkt_gen_table_intake #(
      .CFG    (CFG),
      .instr_t(instr_t)
  ) u_intake (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (init_done),
      .instr_valid     (instr_valid),
      .instr_ready     (instr_ready),
      .instr           (instr),
      .ack_push_valid  (ack_push_valid),
      .ack_push_ready  (ack_push_ready),
      .ack_push        (ack_push),
      .retx_ring_valid (retx_ring_valid),
      .retx_ring_qpn   (retx_ring_qpn),
      .data_ring_valid (data_ring_valid),
      .data_ring_qpn   (data_ring_qpn),
      .pool_ok         (pool_ok),
      .pool_id         (pool_id),
      .retx_avail      (retx_avail),
      .retx_free_first (retx_free_first),
      .retx_free_second(retx_free_second),
      .pop_reserve     (pop_reserve),
      .pop_id          (pop_id),
      .t1_valid        (t1_valid),
      .t1_kind         (t1.kind),
      .t1_may_fast     (t1_may_fast),
      .pop_retx        (pop_retx),
      .pop_data        (pop_data),
      .t0_valid        (t0_valid),
      .t0_kind         (t0_kind),
      .t0_qpn          (t0_qpn)
  );

  // TABLES
  logic                    sweeping;
  nv_pg_ctl_t              ctl_rdata;
  nv_pg_pend_t             pend_rdata;
  nv_pg_next_t             next_rdata;
  nv_pg_lane_t [LANES-1:0] lane_rdata;
  qidx_t                   t2_waddr;
  qidx_t                   t7_waddr;

  assign sweeping = !init_done;
  assign t2_waddr = sweeping ? sweep_addr : t2.qpn;
  assign t7_waddr = sweeping ? sweep_addr : t7_qpn;

  // A POST writes one lane, and the others are written back as T1 found them.
  state_t state_wdata;
  state_t state_rdata;

  always_comb begin
    state_wdata.ctl  = t2.ctl;
    state_wdata.pend = t2_pend;
    for (int lane = 0; lane < LANES; lane++) begin
      state_wdata.lanes[lane] = t2.lane_we[lane] ? t2.lane_wdata : t2_lanes[lane];
    end
  end

  nv_ram_1r1w #(
      .DEPTH(NQ),
      .WIDTH($bits(state_t))
  ) u_state (
      .clk  (clk),
      .we   (sweeping || t2_valid),
      .waddr(t2_waddr),
      .wdata(sweeping ? '0 : state_wdata),
      .re   (t0_valid),
      .raddr(t0_qpn),
      .rdata(state_rdata)
  );

  assign ctl_rdata  = state_rdata.ctl;
  assign pend_rdata = state_rdata.pend;
  assign lane_rdata = state_rdata.lanes;

  nv_ram_1r1w #(
      .DEPTH(NQ),
      .WIDTH($bits(nv_pg_next_t))
  ) u_next (
      .clk  (clk),
      .we   (sweeping || t7_write),
      .waddr(t7_waddr),
      .wdata(sweeping ? '0 : t7_next),
      .re   (t0_valid),
      .raddr(t0_qpn),
      .rdata(next_rdata)
  );

  // Copy of tx_next for the protocol pipeline
  nv_ram_1r1w #(
      .DEPTH(NQ),
      .WIDTH(PSN_W)
  ) u_next_copy (
      .clk  (clk),
      .we   (sweeping || t7_write),
      .waddr(t7_waddr),
      .wdata(sweeping ? '0 : t7_next.tx_next),
      .re   (txn_rd_valid),
      .raddr(qidx_t'(txn_rd_qpn)),
      .rdata(txn_rd_psn)
  );

  // T0 REBASE
  // Resend mask moved from base psn_a to base psn_c. The PSN distance is taken here and only the
  // shift is left to T1, so that no subtract sits in series with the resend pick.
  psn_t rebase_dist;
  psn_t rebase_back;
  logic rebase_up;
  logic rebase_down;

  assign rebase_dist = instr.psn_a - instr.psn_c;
  assign rebase_back = instr.psn_c - instr.psn_a;
  assign rebase_up   = !rebase_dist[PSN_W-1] && (rebase_dist < psn_t'(MASK_W));
  assign rebase_down = rebase_dist[PSN_W-1] && (rebase_back < psn_t'(MASK_W));

  // T0 TO T1
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t1_valid <= 1'b0;
    end else begin
      t1_valid <= t0_valid;
    end
  end

  always_ff @(posedge clk) begin
    t1.kind         <= t0_kind;
    t1.qpn          <= t0_qpn;
    t1.psn_a        <= instr.psn_a;
    t1.psn_b        <= instr.psn_b;
    t1.psn_c        <= instr.psn_c;
    t1.psn_c_lower  <= instr.psn_c[PSN_W-1:SHIFT_W] - 1'b1;
    t1.msn          <= instr.msn;
    t1.slot         <= instr.slot;
    t1.mtu_log      <= instr.mtu_log;
    t1.tag          <= instr.tag;
    t1.mask         <= instr.mask;
    t1.rebase_up    <= rebase_up;
    t1.rebase_down  <= rebase_down;
    t1.rebase_shift <= rebase_dist[PSN_W-1] ? rebase_back[SHIFT_W-1:0] : rebase_dist[SHIFT_W-1:0];
    t1.has_id       <= pop_reserve;
    t1.read_id      <= pop_id;
    t1.fwd_t2       <= t1_valid && (t1.qpn == t0_qpn);
    t1.fwd_wb       <= t2_valid && (t2.qpn == t0_qpn);
    t1.snoop_hit    <= t7_write && (t7_qpn == t0_qpn);
    t1.snoop        <= t7_next;
  end

  // T1 REBASE
  sack_t t1_mask;

  always_comb begin
    t1_mask = '0;
    if (t1.rebase_up) begin
      t1_mask = t1.mask << t1.rebase_shift;
    end else if (t1.rebase_down) begin
      t1_mask = t1.mask >> t1.rebase_shift;
    end
  end

  // T1 FORWARDING
  logic                    fwd_t2;
  logic                    fwd_wb;
  nv_pg_ctl_t              f_ctl;
  nv_pg_pend_t             f_pend;
  nv_pg_next_t             f_next;
  nv_pg_lane_t [LANES-1:0] f_lanes;

  // The matches are taken a cycle early, when this op was at T0 and the others one stage behind.
  assign fwd_t2 = t1.fwd_t2;
  assign fwd_wb = t1.fwd_wb;
  assign f_ctl  = fwd_t2 ? t2.ctl : (fwd_wb ? wb_ctl : ctl_rdata);
  assign f_pend = fwd_t2 ? t2_pend : (fwd_wb ? wb_pend : pend_rdata);

  always_comb begin
    if (t7_write && (t7_qpn == t1.qpn)) begin
      f_next = t7_next;
    end else if (t1.snoop_hit) begin
      f_next = t1.snoop;
    end else begin
      f_next = next_rdata;
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (fwd_t2 && t2.lane_we[lane]) begin
        f_lanes[lane] = t2.lane_wdata;
      end else if (fwd_wb && wb_lane_we[lane]) begin
        f_lanes[lane] = wb_lane_wdata;
      end else begin
        f_lanes[lane] = lane_rdata[lane];
      end
    end
  end

  // T1 KEPT MASK
  // Advance of una over psn_c, kept when below the mask width. The upper PSN bits are compared
  // for equality against psn_c and psn_c less one, chosen by the borrow of the lower bits, so
  // that no full-width subtract sits in series with the resend pick.
  function automatic logic [SHIFT_W:0] una_advance(
      input psn_t psn_c, input logic [HIGH_W-1:0] psn_c_lower, input psn_t una);
    logic [SHIFT_W:0] low_diff;
    logic             same_high;
    low_diff = {1'b0, psn_c[SHIFT_W-1:0]} - {1'b0, una[SHIFT_W-1:0]};
    if (low_diff[SHIFT_W]) begin
      same_high = (psn_c_lower == una[PSN_W-1:SHIFT_W]);
    end else begin
      same_high = (psn_c[PSN_W-1:SHIFT_W] == una[PSN_W-1:SHIFT_W]);
    end
    return {same_high, low_diff[SHIFT_W-1:0]};
  endfunction

  logic  [  SHIFT_W:0] advance_t2;
  logic  [  SHIFT_W:0] advance_wb;
  logic  [  SHIFT_W:0] advance_read;
  logic                kept_any;
  logic  [SHIFT_W-1:0] kept_shift;
  sack_t               kept_mask;

  // Each source of the forwarded una has its own compare, selected afterwards.
  assign advance_t2 = una_advance(t1.psn_c, t1.psn_c_lower, t2.ctl.una);
  assign advance_wb = una_advance(t1.psn_c, t1.psn_c_lower, wb_ctl.una);
  assign advance_read = una_advance(t1.psn_c, t1.psn_c_lower, ctl_rdata.una);
  assign {kept_any, kept_shift} = fwd_t2 ? advance_t2 : (fwd_wb ? advance_wb : advance_read);
  assign kept_mask = kept_any ? (f_pend.mask >> kept_shift) : '0;

  // The lowest set bit is searched in groups, first within each group and then across them, to
  // keep a long priority chain out of T1.
  function automatic logic [SHIFT_W-1:0] lowest_index(input sack_t mask);
    logic [GROUPS-1:0] group_any;
    logic [GROUP_LOG-1:0] group_index[GROUPS];
    logic [SHIFT_W-GROUP_LOG-1:0] first_group;
    for (int group = 0; group < GROUPS; group++) begin
      group_any[group]   = (mask[group*GROUP+:GROUP] != '0);
      group_index[group] = '0;
      for (int bit_index = GROUP - 1; bit_index >= 0; bit_index--) begin
        if (mask[group*GROUP+bit_index]) begin
          group_index[group] = GROUP_LOG'(bit_index);
        end
      end
    end
    first_group = '0;
    for (int group = GROUPS - 1; group >= 0; group--) begin
      if (group_any[group]) begin
        first_group = (SHIFT_W - GROUP_LOG)'(group);
      end
    end
    return {first_group, group_index[first_group]};
  endfunction

  // T1 APPLY
  nv_pg_ctl_t                n_ctl;
  nv_pg_pend_t               n_pend;
  logic        [  LANES-1:0] n_lane_we;
  nv_pg_lane_t               n_lane_wdata;
  logic                      n_work;
  logic                      n_fast;
  logic                      n_pick;
  logic                      n_pick_probe;
  logic        [SHIFT_W-1:0] n_pick_index;
  logic                      n_data_issue;

  always_comb begin
    n_ctl        = f_ctl;
    n_pend       = f_pend;
    n_lane_we    = '0;
    n_lane_wdata = '0;

    unique case (t1.kind)
      OPK_OPEN: begin
        n_ctl.tx_limit = t1.psn_a;
        n_ctl.una      = t1.psn_a;
        n_ctl.mtu_log  = t1.mtu_log;
        n_ctl.enabled  = 1'b1;
        n_pend.mask    = '0;
        n_pend.probe   = 1'b0;
        n_lane_we      = '1;
      end
      OPK_POST: begin
        n_ctl.tx_limit     = t1.psn_b;
        n_lane_we[t1.slot] = 1'b1;
        n_lane_wdata.valid = 1'b1;
        n_lane_wdata.start = t1.psn_a;
        n_lane_wdata.msn   = t1.msn;
      end
      OPK_UPDATE: begin
        n_ctl.tx_limit = t1.psn_b;
        n_ctl.una      = t1.psn_c;
        n_pend.mask    = kept_mask | (f_ctl.enabled ? t1_mask : '0);
      end
      // A confirmation ends the probe's exemption from the lower bound, because the probe's
      // message may be among those confirmed.
      OPK_CONFIRM: begin
        n_ctl.tx_limit = t1.psn_b;
        n_ctl.una      = t1.psn_c;
        n_pend.mask    = kept_mask | (f_ctl.enabled ? t1_mask : '0);
        if (psn_lt(f_pend.probe_psn, t1.psn_c)) begin
          n_pend.probe = 1'b0;
        end
      end
      OPK_PROBE: begin
        if (f_ctl.enabled) begin
          n_pend.probe     = 1'b1;
          n_pend.probe_psn = t1.psn_a;
        end
      end
      OPK_FLUSH: begin
        n_ctl.tx_limit = f_next.tx_next;
        n_ctl.enabled  = 1'b0;
        n_pend.mask    = '0;
        n_pend.probe   = 1'b0;
      end
      default: ;
    endcase

    // Resend pick: the probe first, then the lowest PSN, whose bit is cleared at T2
    n_work       = (n_pend.mask != '0) || n_pend.probe;
    n_fast       = t1_may_fast && (int'(retx_avail) >= 1);
    n_pick       = n_ctl.enabled && n_work && ((t1.kind == OPK_RETX_TURN) || n_fast);
    n_pick_probe = n_pick && n_pend.probe;
    n_pick_index = lowest_index(n_pend.mask);
    if (n_pick_probe) begin
      n_pend.probe = 1'b0;
    end

    n_data_issue = (t1.kind == OPK_DATA_TURN) && f_ctl.enabled &&
        psn_lt(f_next.tx_next, f_ctl.tx_limit);
  end

  assign retx_reserve_fast = t1_valid && n_pick && (t1.kind != OPK_RETX_TURN);
  assign retx_fast_slot    = retx_free_first;

  // T1 TO T2
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t2_valid <= 1'b0;
    end else begin
      t2_valid <= t1_valid;
    end
  end

  always_ff @(posedge clk) begin
    t2.kind       <= t1.kind;
    t2.qpn        <= t1.qpn;
    t2.ctl        <= n_ctl;
    t2.pend       <= n_pend;
    t2.lane_we    <= n_lane_we;
    t2.lane_wdata <= n_lane_wdata;
    t2.next       <= f_next;
    t2.data_issue <= n_data_issue;
    t2.pick       <= n_pick;
    t2.pick_probe <= n_pick_probe;
    t2.pick_index <= n_pick_index;
    t2.has_id     <= t1.has_id || retx_reserve_fast;
    t2.read_id    <= t1.has_id ? t1.read_id : retx_free_first;
    t2.open_psn   <= t1.psn_a;
    t2.tag        <= t1.tag;
    t2.una_carry  <= n_ctl.una[PSN_W-1:SHIFT_W] + 1'b1;
    t2_lanes      <= f_lanes;
    wb_ctl        <= t2.ctl;
    wb_pend       <= t2_pend;
    wb_lane_we    <= t2.lane_we;
    wb_lane_wdata <= t2.lane_wdata;
  end

  // T2 RESEND PICK
  // Bit j of lower_any is set when the mask has a set bit below j. The pick clears the lowest
  // set bit, which is the one set bit without it.
  sack_t lower_any;
  logic  pick_mask;
  logic  remaining;
  logic  push_retx;
  psn_t  t2_psn;

  always_comb begin
    lower_any = t2.pend.mask << 1;
    for (int span = 1; span < MASK_W; span *= 2) begin
      lower_any = lower_any | (lower_any << span);
    end
  end

  assign pick_mask = t2.pick && !t2.pick_probe;

  always_comb begin
    t2_pend   = t2.pend;
    remaining = (t2.pend.mask != '0) || t2.pend.probe;
    if (pick_mask) begin
      t2_pend.mask = t2.pend.mask & lower_any;
      remaining    = ((t2.pend.mask & lower_any) != '0) || t2.pend.probe;
    end

    push_retx = 1'b0;
    if (t2.kind == OPK_RETX_TURN) begin
      t2_pend.on_ring = t2.ctl.enabled && remaining;
      push_retx       = t2_pend.on_ring;
    end else if (((t2.kind == OPK_POST) || (t2.kind == OPK_UPDATE) ||
                  (t2.kind == OPK_CONFIRM) || (t2.kind == OPK_PROBE)) &&
                 !t2.pend.on_ring && t2.ctl.enabled && remaining) begin
      t2_pend.on_ring = 1'b1;
      push_retx       = 1'b1;
    end
  end

  // T2 PSN OF THE TURN
  // una is added to the index by halves, to keep loc_psn early for the lane search.
  logic [SHIFT_W:0] psn_low;

  assign psn_low = {1'b0, t2.ctl.una[SHIFT_W-1:0]} + {1'b0, t2.pick_index};

  always_comb begin
    if (t2.kind == OPK_DATA_TURN) begin
      t2_psn = t2.next.tx_next;
    end else if (t2.pick_probe) begin
      t2_psn = t2.pend.probe_psn;
    end else if (psn_low[SHIFT_W]) begin
      t2_psn = {t2.una_carry, psn_low[SHIFT_W-1:0]};
    end else begin
      t2_psn = {t2.ctl.una[PSN_W-1:SHIFT_W], psn_low[SHIFT_W-1:0]};
    end
  end

  assign loc_valid    = t2_valid && (t2.data_issue || t2.pick);
  assign loc_qpn      = t2.qpn;
  assign loc_psn      = t2_psn;
  assign loc_lanes    = t2_lanes;
  assign loc_mtu_log  = t2.ctl.mtu_log;
  assign loc_data     = (t2.kind == OPK_DATA_TURN);
  assign loc_tx_limit = t2.ctl.tx_limit;

  // RESEND RING
  nv_pkt_gen_ramq #(
      .T       (qidx_t),
      .DEPTH   (NQ),
      .LATE_POP(1'b1)
  ) u_retx_ring (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (t2_valid && push_retx),
      .in_data  (t2.qpn),
      .out_valid(retx_ring_valid),
      .out_ready(pop_retx),
      .out_data (retx_ring_qpn)
  );

  // T3 TO T7 AND COMMIT
  nv_pkt_gen_table_commit #(
      .CFG(CFG)
  ) u_commit (
      .clk               (clk),
      .rst_n             (rst_n),
      .t2_valid          (t2_valid),
      .t2_kind           (t2.kind),
      .t2_qpn            (t2.qpn),
      .t2_issue          (t2.data_issue || t2.pick),
      .t2_retx           (t2.pick),
      .t2_probe          (t2.pick_probe),
      .t2_psn            (t2_psn),
      .t2_ctl            (t2.ctl),
      .t2_next           (t2.next),
      .t2_open_psn       (t2.open_psn),
      .t2_tag            (t2.tag),
      .t2_has_id         (t2.has_id),
      .t2_read_id        (t2.read_id),
      .loc_found         (loc_found),
      .loc_msn           (loc_msn),
      .loc_offset        (loc_offset),
      .loc_msg_len       (loc_msg_len),
      .loc_addr          (loc_addr),
      .loc_npkts         (loc_npkts),
      .loc_split         (loc_split),
      .loc_bytes         (loc_bytes),
      .t7_write          (t7_write),
      .t7_qpn            (t7_qpn),
      .t7_next           (t7_next),
      .data_ring_valid   (data_ring_valid),
      .data_ring_qpn     (data_ring_qpn),
      .pop_data          (pop_data),
      .commit_valid      (commit_valid),
      .commit            (commit),
      .id_release        (id_release),
      .id_release_slot   (id_release_slot),
      .flush_mark_valid  (flush_mark_valid),
      .flush_mark_qpn    (flush_mark_qpn),
      .confirm_mark_valid(confirm_mark_valid),
      .confirm_mark_qpn  (confirm_mark_qpn),
      .confirm_mark_una  (confirm_mark_una),
      .confirm_mark_tag  (confirm_mark_tag),
      .retx_dropped      (retx_dropped)
  );

`ifndef SYNTHESIS
  a_retx_turn_owns_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
    t1_valid && (t1.kind == OPK_RETX_TURN) |-> f_pend.on_ring);
  a_data_turn_owns_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
    t1_valid && (t1.kind == OPK_DATA_TURN) |-> f_next.on_ring);
  a_one_fast_reserve :
  assert property (@(posedge clk) disable iff (!rst_n)
    retx_reserve_fast && pop_reserve |-> (retx_fast_slot != pop_id));
  a_fast_spare :
  assert property (@(posedge clk) disable iff (!rst_n)
    retx_reserve_fast |-> (int'(retx_avail) >= 1));
`endif

endmodule
