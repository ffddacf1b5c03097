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
    output logic         retx_dropped
);

  localparam int unsigned NQ = CFG.num_qp;
  localparam int unsigned FIRST_SHADOW = 3;
  localparam int unsigned LAST_STAGE = 7;
  localparam int unsigned MASK_W = SACK_W;
  localparam int unsigned SHIFT_W = $clog2(MASK_W);
  localparam int unsigned HIGH_W = PSN_W - SHIFT_W;
  localparam int unsigned GROUP = 8;  // mask bits searched at once for the picked PSN
  localparam int unsigned GROUP_LOG = $clog2(GROUP);
  localparam int unsigned GROUPS = MASK_W / GROUP;
  localparam int unsigned TURN_SHARE = 4;  // a waiting turn takes at least one cycle in four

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
    logic [HIGH_W-1:0]  una_carry;   // upper bits of una plus one
  } t2_t;

  typedef struct packed {
    nv_pg_op_e   kind;
    qidx_t       qpn;
    logic        issue;     // a chunk is expected from the locate datapath
    logic        retx;
    logic        probe;
    logic        killed;    // a later OPEN or FLUSH of the QP passed T2
    psn_t        psn;
    nv_pg_ctl_t  ctl;       // una follows later writes
    nv_pg_next_t next;      // follows every earlier T7 write
    psn_t        open_psn;
    logic        has_id;
    read_id_t    read_id;
  } shadow_t;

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
  logic                    stage_valid      [FIRST_SHADOW:LAST_STAGE];
  shadow_t                 stage            [FIRST_SHADOW:LAST_STAGE];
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
  logic                    data_ring_push;

  // T0 SELECT
  nv_pg_op_e               instr_kind;
  logic                    instr_table_op;
  logic                    take_instr;
  logic                    t1_may_fast;
  logic                    retx_spare_ok;
  logic                    retx_pop_allowed;
  logic                    turn_waiting;
  logic                    turn_due;
  logic        [      1:0] turn_wait;
  logic                    pop_retx;
  logic                    pop_data;
  logic                    t0_valid;
  nv_pg_op_e               t0_kind;
  qidx_t                   t0_qpn;

  always_comb begin
    instr_table_op = 1'b1;
    instr_kind     = OPK_OPEN;
    unique case (instr.op)
      GI_OPEN:   instr_kind = OPK_OPEN;
      GI_POST:   instr_kind = OPK_POST;
      GI_UPDATE: instr_kind = OPK_UPDATE;
      GI_PROBE:  instr_kind = OPK_PROBE;
      GI_FLUSH:  instr_kind = OPK_FLUSH;
      default:   instr_table_op = 1'b0;
    endcase
  end

  // A resend pop leaves the first free spare to a POST, UPDATE or PROBE at T1, any of which
  // issues a pending resend of its QP itself, so resends move while instructions fill T0.
  assign t1_may_fast      = t1_valid &&
      ((t1.kind == OPK_POST) || (t1.kind == OPK_UPDATE) || (t1.kind == OPK_PROBE));
  assign retx_spare_ok = t1_may_fast ? (int'(retx_avail) >= 2) : (int'(retx_avail) >= 1);
  assign retx_pop_allowed = pool_ok || retx_spare_ok;

  // Turn share: a turn that has waited behind table instructions for three cycles takes T0 in
  // the fourth, so one sending QP keeps its rate under an instruction every cycle.
  assign turn_waiting = init_done &&
      ((retx_ring_valid && retx_pop_allowed) || (data_ring_valid && pool_ok));
  assign turn_due = turn_waiting && (turn_wait == 2'(TURN_SHARE - 1));

  assign instr_ready = init_done && !(instr_table_op && turn_due) &&
      ((instr.op != GI_ACK) || ack_push_ready);
  assign ack_push_valid = instr_valid && init_done && (instr.op == GI_ACK);
  assign ack_push = '{
          qpn: instr.qpn,
          psn: instr.psn_a,
          high: instr.psn_b,
          msn: instr.msn,
          sack: instr.mask
      };
  assign take_instr = instr_valid && instr_ready && instr_table_op;

  assign pop_retx = init_done && !take_instr && retx_ring_valid && retx_pop_allowed;
  assign pop_data = init_done && !take_instr && !pop_retx && data_ring_valid && pool_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_wait <= '0;
    end else if (pop_retx || pop_data || !turn_waiting) begin
      turn_wait <= '0;
    end else if (take_instr) begin
      turn_wait <= turn_wait + 1'b1;
    end
  end

  assign t0_valid = take_instr || pop_retx || pop_data;
  assign t0_kind = take_instr ? instr_kind : (pop_retx ? OPK_RETX_TURN : OPK_DATA_TURN);
  assign t0_qpn = take_instr ? qidx_t'(instr.qpn) : (pop_retx ? retx_ring_qpn : data_ring_qpn);

  // Every turn holds a read ID from T0: a pool ID first, a resend spare when the pool is full.
  assign pop_reserve = pop_retx || pop_data;
  assign pop_id = pool_ok ? pool_id : (t1_may_fast ? retx_free_second : retx_free_first);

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
    end else if (((t2.kind == OPK_POST) || (t2.kind == OPK_UPDATE) || (t2.kind == OPK_PROBE)) &&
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

  // SHADOW STAGES T3 TO T7
  // Each stage follows T7 writes of the next word, and the una, OPEN and FLUSH of later ops at T2.
  shadow_t t3_in;

  always_comb begin
    t3_in.kind     = t2.kind;
    t3_in.qpn      = t2.qpn;
    t3_in.issue    = t2.data_issue || t2.pick;
    t3_in.retx     = t2.pick;
    t3_in.probe    = t2.pick_probe;
    t3_in.killed   = 1'b0;
    t3_in.psn      = t2_psn;
    t3_in.ctl      = t2.ctl;
    t3_in.next     = (t7_write && (t7_qpn == t2.qpn)) ? t7_next : t2.next;
    t3_in.open_psn = t2.open_psn;
    t3_in.has_id   = t2.has_id;
    t3_in.read_id  = t2.read_id;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = FIRST_SHADOW; s <= LAST_STAGE; s++) begin
        stage_valid[s] <= 1'b0;
      end
    end else begin
      stage_valid[FIRST_SHADOW] <= t2_valid;
      for (int s = FIRST_SHADOW + 1; s <= LAST_STAGE; s++) begin
        stage_valid[s] <= stage_valid[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    stage[FIRST_SHADOW] <= t3_in;
    for (int s = FIRST_SHADOW + 1; s <= LAST_STAGE; s++) begin
      stage[s] <= stage[s-1];
      if (t2_valid && (t2.qpn == stage[s-1].qpn)) begin
        stage[s].ctl.una <= t2.ctl.una;
        if ((t2.kind == OPK_OPEN) || (t2.kind == OPK_FLUSH)) begin
          stage[s].killed <= 1'b1;
        end
      end
      if (t7_write && (t7_qpn == stage[s-1].qpn)) begin
        stage[s].next <= t7_next;
      end
    end
  end

  // T7 COMMIT
  shadow_t                 s7;
  logic                    s7_valid;
  logic                    s7_data;
  logic                    data_ok;
  logic                    retx_live;
  logic                    retx_in_bounds;
  logic                    retx_ok;
  psn_t                    new_tx_next;
  logic                    eligible;
  logic      [ LINE_LOG:0] line_sum_low;
  logic      [PKT_LEN_W:0] line_span;
  line_cnt_t               lines_total;
  line_cnt_t               lines_to_page;

  assign s7 = stage[LAST_STAGE];
  assign s7_valid = stage_valid[LAST_STAGE];
  assign s7_data = s7_valid && (s7.kind == OPK_DATA_TURN);
  assign data_ok = s7_data && s7.issue && !s7.killed && loc_found && (s7.psn == s7.next.tx_next);

  assign retx_live = s7_valid && s7.retx && s7.issue && !s7.killed;
  assign retx_in_bounds = loc_found && (s7.probe || !psn_lt(
      s7.psn, s7.ctl.una
  )) && psn_lt(
      s7.psn, s7.next.tx_next
  );
  assign retx_ok = retx_live && retx_in_bounds;
  assign retx_dropped = retx_live && !retx_in_bounds;

  always_comb begin
    if (data_ok) begin
      new_tx_next = s7.psn + psn_t'(loc_npkts);
    end else if (s7.kind == OPK_OPEN) begin
      new_tx_next = s7.open_psn;
    end else begin
      new_tx_next = s7.next.tx_next;
    end
  end

  assign eligible = s7.ctl.enabled && !s7.killed && psn_lt(new_tx_next, s7.ctl.tx_limit);

  // A data turn owns its ring entry. Any other op adds the QP only when it is off the ring.
  always_comb begin
    t7_write        = s7_valid;
    t7_qpn          = s7.qpn;
    t7_next.tx_next = new_tx_next;
    if (s7_data) begin
      t7_next.on_ring = eligible;
      data_ring_push  = eligible;
    end else begin
      data_ring_push  = s7_valid && !s7.next.on_ring && eligible;
      t7_next.on_ring = s7.next.on_ring || data_ring_push;
    end
  end

  nv_pkt_gen_ramq #(
      .T       (qidx_t),
      .DEPTH   (NQ),
      .LATE_POP(1'b1)
  ) u_data_ring (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (data_ring_push),
      .in_data  (s7.qpn),
      .out_valid(data_ring_valid),
      .out_ready(pop_data),
      .out_data (data_ring_qpn)
  );

  // Chunk lines
  assign line_sum_low     = {1'b0, loc_addr[LINE_LOG-1:0]} + (LINE_LOG + 1)'(LINE_BYTES - 1);
  assign line_span        = (PKT_LEN_W + 1)'(loc_bytes) + (PKT_LEN_W + 1)'(line_sum_low);
  assign lines_total      = (loc_bytes == '0) ? '0 : line_cnt_t'(line_span >> LINE_LOG);
  assign lines_to_page    = line_cnt_t'(PAGE_LINES) - line_cnt_t'(loc_addr[PAGE_LOG-1:LINE_LOG]);

  assign commit_valid     = data_ok || retx_ok;
  assign commit.retx      = !data_ok;
  assign commit.id        = s7.read_id;
  assign commit.qpn       = qpn_t'(s7.qpn);
  assign commit.psn       = s7.psn;
  assign commit.msn       = loc_msn;
  assign commit.offset    = loc_offset;
  assign commit.msg_len   = loc_msg_len;
  assign commit.mtu_log   = s7.ctl.mtu_log;
  assign commit.npkts     = loc_npkts;
  assign commit.align     = loc_addr[LINE_LOG-1:0];
  assign commit.line_addr = loc_addr[ADDR_W-1:LINE_LOG];
  assign commit.split     = loc_split;
  assign commit.lines1    = loc_split ? lines_to_page : lines_total;
  assign commit.lines     = lines_total;

  assign id_release       = s7_valid && s7.has_id && !commit_valid;
  assign id_release_slot  = s7.read_id;
  assign flush_mark_valid = s7_valid && (s7.kind == OPK_FLUSH);
  assign flush_mark_qpn   = qpn_t'(s7.qpn);

`ifndef SYNTHESIS
  a_instr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    instr_valid && !instr_ready |=> instr_valid && $stable(
      instr
  ));
  a_instr_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    instr_valid && instr_ready |-> instr_table_op || (instr.op == GI_ACK));
  a_instr_qpn_range :
  assert property (@(posedge clk) disable iff (!rst_n) instr_valid |-> (32'(instr.qpn) < NQ));
  a_retx_turn_owns_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
    t1_valid && (t1.kind == OPK_RETX_TURN) |-> f_pend.on_ring);
  a_data_turn_owns_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
    t1_valid && (t1.kind == OPK_DATA_TURN) |-> f_next.on_ring);
  a_data_lane_found :
  assert property (@(posedge clk) disable iff (!rst_n)
    s7_data && s7.issue && !s7.killed && (s7.psn == s7.next.tx_next) |-> loc_found);
  a_one_fast_reserve :
  assert property (@(posedge clk) disable iff (!rst_n)
    retx_reserve_fast && pop_reserve |-> (retx_fast_slot != pop_id));
  a_turn_has_id :
  assert property (@(posedge clk) disable iff (!rst_n) (retx_live || s7_data) |-> s7.has_id);
  a_fast_spare :
  assert property (@(posedge clk) disable iff (!rst_n)
    retx_reserve_fast |-> (int'(retx_avail) >= 1));
`endif

endmodule
