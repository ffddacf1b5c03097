// Payload reads: staging space, AXI read requests and returned data
module nv_pkt_gen_read
  import nv_pkg::*;
  import nv_pkt_gen_pkg::*;
#(
    parameter nv_cfg_t CFG = NV_CFG_DEFAULT,
    parameter type ar_t = nv_axi_a_t,
    parameter type r_t = nv_axi_r_t,
    parameter type dma_err_t = nv_dma_err_t,
    localparam int unsigned NDATA = CFG.max_reads,
    localparam int unsigned NRETX = CFG.retx_slots,
    localparam int unsigned NID = NDATA + NRETX,
    localparam int unsigned RETX_CNT_W = $clog2(NRETX + 1)
) (
    input logic clk,
    input logic rst_n,

    // Reservations by the table pipeline
    input  logic                        data_reserve,
    input  logic                        data_release,
    output logic                        data_pop_ok,
    // Slot numbers span every resend ID of the ID map, and only the configured slots occur.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                        retx_reserve_pop,
    input  retx_slot_t                  retx_pop_slot,
    input  logic                        retx_reserve_fast,
    input  retx_slot_t                  retx_fast_slot,
    input  logic                        retx_release,
    input  retx_slot_t                  retx_release_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       [RETX_CNT_W-1:0] retx_avail,
    output retx_slot_t                  retx_free_first,
    output retx_slot_t                  retx_free_second,

    // Committed chunks
    input  logic         commit_valid,
    // The chunk word is shared with the framer, which uses the fields left unread here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  nv_pg_chunk_t commit,
    /* verilator lint_on UNUSEDSIGNAL */
    output stg_addr_t    commit_line,
    input  logic         flush_mark_valid,
    input  qpn_t         flush_mark_qpn,
    output logic         flush_done_valid,
    output qpn_t         flush_done_qpn,

    // AXI read channels
    output logic ar_valid,
    input  logic ar_ready,
    output ar_t  ar,
    input  logic r_valid,
    output logic r_ready,
    input  r_t   r,

    // Staging writes
    output logic                   stg_we,
    output stg_addr_t              stg_waddr,
    output logic      [DATA_W-1:0] stg_wdata,

    // Chunk state for the framer
    output logic       [NID-1:0] chunk_done,
    output logic       [NID-1:0] chunk_err,
    input  logic                 data_free,
    input  logic                 retx_free,
    // Only the configured slots occur.
    /* verilator lint_off UNUSEDSIGNAL */
    input  retx_slot_t           retx_free_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 pkt_start,
    input  logic                 pkt_sent,

    // Errors and fence
    output logic     dma_err_valid,
    output dma_err_t dma_err,
    input  logic     fence_req,
    output logic     fence_done
);

  localparam int unsigned DATA_LINES = NDATA * PAGE_LINES;
  localparam int unsigned DL_W = $clog2(DATA_LINES + 1);
  localparam int unsigned DID_W = (NDATA > 1) ? $clog2(NDATA) : 1;
  localparam int unsigned ID_IDX_W = $clog2(NID);
  localparam int unsigned CHUNK_CNT_W = $clog2(NDATA + 1);
  localparam int unsigned RSV_W = 4;  // data turns in the table pipeline, at most 8
  localparam int unsigned FLUSH_DEPTH = 4;
  localparam int unsigned FLUSH_AW = $clog2(FLUSH_DEPTH);
  localparam int unsigned PKT_CNT_W = 8;  // packets between the emitter and the TX port

  localparam int unsigned RS_W = (NRETX > 1) ? $clog2(NRETX) : 1;

  typedef logic [DID_W-1:0] did_t;
  typedef logic [ID_IDX_W-1:0] idx_t;
  typedef logic [RS_W-1:0] rs_t;

  typedef struct packed {
    did_t       id;
    line_addr_t line_addr;
    logic       split;
    line_cnt_t  lines1;
    line_cnt_t  lines2;
  } data_ar_t;

  typedef struct packed {
    line_addr_t line_addr;
    logic       split;
    line_cnt_t  lines1;
    line_cnt_t  lines2;
  } retx_ar_t;

  function automatic stg_addr_t retx_base(input retx_slot_t slot);
    return stg_addr_t'(DATA_LINES) + stg_addr_t'(slot) * stg_addr_t'(CHUNK_LINES_MAX);
  endfunction

  localparam int unsigned PAGE_LINE_LOG = PAGE_LOG - LINE_LOG;

  function automatic line_addr_t next_page(input line_addr_t line);
    return (line | {{(LINE_ADDR_W - PAGE_LINE_LOG) {1'b0}}, {PAGE_LINE_LOG{1'b1}}}) + 1'b1;
  endfunction

  // Room for every read is reserved before it is issued.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_ready <= 1'b0;
    end else begin
      r_ready <= 1'b1;
    end
  end

  // DATA SPACE
  did_t                        alloc_id;
  did_t                        free_id;
  stg_addr_t                   alloc_line;
  logic      [CHUNK_CNT_W-1:0] chunks_out;
  logic      [       DL_W-1:0] lines_used;
  logic      [      RSV_W-1:0] reserved;
  logic                        commit_data;
  logic                        commit_retx;
  logic      [CHUNK_CNT_W-1:0] chunks_next;
  logic      [       DL_W-1:0] lines_next;
  logic      [      RSV_W-1:0] reserved_next;
  logic      [       DL_W+2:0] lines_claimed;
  stg_addr_t                   alloc_line_sum;
  stg_addr_t                   alloc_line_next;

  // PER-ID STATE
  qpn_t                        id_qpn          [NID];
  stg_addr_t                   id_base         [NID];
  line_cnt_t                   id_lines        [NID];
  line_cnt_t                   id_count        [NID];
  logic      [        NID-1:0] id_busy;
  logic      [        NID-1:0] id_err_seen;
  logic      [        NID-1:0] id_fenced;
  logic      [        NID-1:0] freed;
  logic      [        NID-1:0] committing;
  idx_t                        commit_idx;
  idx_t                        free_retx_idx;

  assign commit_data   = commit_valid && !commit.retx;
  assign commit_retx   = commit_valid && commit.retx;
  assign commit_idx    = commit.retx ? idx_t'(NDATA + int'(rs_t'(commit.slot))) : idx_t'(alloc_id);
  assign commit_line   = commit.retx ? retx_base(commit.slot) : alloc_line;
  assign free_retx_idx = idx_t'(NDATA + int'(rs_t'(retx_free_slot)));

  always_comb begin
    freed      = '0;
    committing = '0;
    if (data_free) begin
      freed[idx_t'(free_id)] = 1'b1;
    end
    if (retx_free) begin
      freed[free_retx_idx] = 1'b1;
    end
    if (commit_valid) begin
      committing[commit_idx] = 1'b1;
    end
  end

  assign alloc_line_sum = alloc_line + stg_addr_t'(commit.lines);
  assign alloc_line_next = (32'(alloc_line_sum) >= DATA_LINES) ?
      alloc_line_sum - stg_addr_t'(DATA_LINES) : alloc_line_sum;

  assign chunks_next = chunks_out + CHUNK_CNT_W'(commit_data) - CHUNK_CNT_W'(data_free);
  assign lines_next    = lines_used + (commit_data ? DL_W'(commit.lines) : '0) -
      (data_free ? DL_W'(id_lines[idx_t'(free_id)]) : '0);
  assign reserved_next = reserved + RSV_W'(data_reserve) - RSV_W'(commit_data) -
      RSV_W'(data_release);
  // Every data turn in flight holds room for the largest chunk.
  assign lines_claimed = (DL_W + 3)'(lines_next) +
      (DL_W + 3)'(reserved_next) * (DL_W + 3)'(CHUNK_LINES_MAX);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_id    <= '0;
      free_id     <= '0;
      alloc_line  <= '0;
      chunks_out  <= '0;
      lines_used  <= '0;
      reserved    <= '0;
      data_pop_ok <= 1'b0;
    end else begin
      if (commit_data) begin
        alloc_id   <= (alloc_id == did_t'(NDATA - 1)) ? '0 : alloc_id + 1'b1;
        alloc_line <= alloc_line_next;
      end
      if (data_free) begin
        free_id <= (free_id == did_t'(NDATA - 1)) ? '0 : free_id + 1'b1;
      end
      chunks_out <= chunks_next;
      lines_used <= lines_next;
      reserved <= reserved_next;
      data_pop_ok <= (32'(chunks_next) + 32'(reserved_next) < NDATA) &&
          (32'(lines_claimed) + CHUNK_LINES_MAX <= DATA_LINES);
    end
  end

  // RESEND SLOTS
  logic [NRETX-1:0] slot_taken;
  logic [NRETX-1:0] slot_taken_next;

  always_comb begin
    slot_taken_next = slot_taken;
    if (retx_reserve_pop) begin
      slot_taken_next[rs_t'(retx_pop_slot)] = 1'b1;
    end
    if (retx_reserve_fast) begin
      slot_taken_next[rs_t'(retx_fast_slot)] = 1'b1;
    end
    if (retx_release) begin
      slot_taken_next[rs_t'(retx_release_slot)] = 1'b0;
    end
    if (retx_free) begin
      slot_taken_next[rs_t'(retx_free_slot)] = 1'b0;
    end
  end

  retx_slot_t first_next;
  retx_slot_t second_next;

  always_comb begin
    logic found_first;
    logic found_second;
    found_first  = 1'b0;
    found_second = 1'b0;
    first_next   = '0;
    second_next  = '0;
    for (int slot = 0; slot < NRETX; slot++) begin
      if (!slot_taken_next[slot]) begin
        if (!found_first) begin
          first_next  = retx_slot_t'(slot);
          found_first = 1'b1;
        end else if (!found_second) begin
          second_next  = retx_slot_t'(slot);
          found_second = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_taken       <= '0;
      retx_avail       <= RETX_CNT_W'(NRETX);
      retx_free_first  <= '0;
      retx_free_second <= retx_slot_t'(1);
    end else begin
      slot_taken       <= slot_taken_next;
      retx_avail       <= RETX_CNT_W'($countones(~slot_taken_next));
      retx_free_first  <= first_next;
      retx_free_second <= second_next;
    end
  end

  // PER-ID BOOKKEEPING
  logic beat_valid;
  idx_t beat_idx;
  logic beat_last;
  logic r_take;
  logic r_data_id;
  idx_t r_idx;
  int   r_line;
  logic r_error;

  assign r_take = r_valid && r_ready;
  assign r_data_id = (int'(r.id) < NDATA);
  // Both halves stay inside the table, whatever ID arrives.
  assign r_idx     = r_data_id ? idx_t'(did_t'(r.id)) :
      idx_t'(NDATA + int'(rs_t'(r.id - AXI_ID_RETX_BASE)));
  assign r_error = (r.resp != AXI_OKAY);

  // State of the returning ID, selected with constant indices
  stg_addr_t r_base;
  line_cnt_t r_count;
  line_cnt_t r_lines;
  qpn_t      r_qpn;
  logic      r_err_seen;
  logic      r_busy;

  always_comb begin
    r_base     = '0;
    r_count    = '0;
    r_lines    = '0;
    r_qpn      = '0;
    r_err_seen = 1'b0;
    r_busy     = 1'b0;
    for (int idx = 0; idx < NID; idx++) begin
      if (r_idx == idx_t'(idx)) begin
        r_base     = id_base[idx];
        r_count    = id_count[idx];
        r_lines    = id_lines[idx];
        r_qpn      = id_qpn[idx];
        r_err_seen = id_err_seen[idx];
        r_busy     = id_busy[idx];
      end
    end
  end

  always_comb begin
    r_line = int'(r_base) + int'(r_count);
    if (r_data_id && (r_line >= DATA_LINES)) begin
      r_line = r_line - DATA_LINES;
    end
  end

  logic [NID-1:0] busy_next;
  logic [NID-1:0] done_next;
  logic [NID-1:0] err_next;
  logic [NID-1:0] err_seen_next;
  logic [NID-1:0] fenced_next;

  always_comb begin
    busy_next     = (id_busy | committing) & ~freed;
    done_next     = chunk_done & ~freed;
    err_next      = chunk_err & ~freed;
    err_seen_next = id_err_seen;
    fenced_next   = id_fenced & ~freed;
    if (fence_req) begin
      fenced_next = (id_fenced | id_busy | committing) & ~freed;
    end
    if (beat_valid && beat_last) begin
      done_next[beat_idx] = 1'b1;
    end
    if (r_take && r_error) begin
      err_next[r_idx]      = 1'b1;
      err_seen_next[r_idx] = 1'b1;
    end
    if (commit_valid) begin
      done_next[commit_idx]     = (commit.lines == '0);
      err_next[commit_idx]      = 1'b0;
      err_seen_next[commit_idx] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_busy     <= '0;
      chunk_done  <= '0;
      chunk_err   <= '0;
      id_err_seen <= '0;
      id_fenced   <= '0;
      for (int idx = 0; idx < NID; idx++) begin
        id_count[idx] <= '0;
        id_lines[idx] <= '0;
      end
    end else begin
      id_busy     <= busy_next;
      chunk_done  <= done_next;
      chunk_err   <= err_next;
      id_err_seen <= err_seen_next;
      id_fenced   <= fenced_next;
      if (r_take) begin
        id_count[r_idx] <= r_count + 1'b1;
      end
      if (commit_valid) begin
        id_lines[commit_idx] <= commit.lines;
        id_count[commit_idx] <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (commit_valid) begin
      id_qpn[commit_idx]  <= commit.qpn;
      id_base[commit_idx] <= commit_line;
    end
  end

  assign fence_done = (id_fenced == '0);

  // RETURNED DATA
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid    <= 1'b0;
      dma_err_valid <= 1'b0;
    end else begin
      beat_valid    <= r_take;
      dma_err_valid <= r_take && r_error && !r_err_seen;
    end
  end

  always_ff @(posedge clk) begin
    beat_idx    <= r_idx;
    beat_last   <= (r_count + 1'b1 == r_lines);
    stg_waddr   <= stg_addr_t'(r_line);
    stg_wdata   <= r.data;
    dma_err.qpn <= r_qpn;
  end

  assign stg_we = beat_valid;

  // READ REQUESTS
  logic                   ar_take;
  logic                   retx_q_valid;
  retx_slot_t             retx_q_slot;
  logic                   retx_q_pop;
  logic                   retx_q_push;
  logic                   retx_q_ready;
  logic                   retx_bypass;
  retx_ar_t               retx_ar         [NRETX];
  logic       [NRETX-1:0] retx_second;
  logic                   data_q_valid;
  data_ar_t               data_q_head;
  logic                   data_q_pop;
  logic                   data_second;
  retx_ar_t               retx_sel;
  logic                   retx_sel_second;
  data_ar_t               data_q_in;

  assign ar_take = !ar_valid || ar_ready;
  assign retx_bypass = ar_take && !retx_q_valid && commit_retx && (commit.lines != '0);
  assign retx_q_push = commit_retx && (commit.lines != '0) && (!retx_bypass || commit.split);
  assign retx_sel = retx_ar[rs_t'(retx_q_slot)];
  assign retx_sel_second = retx_second[rs_t'(retx_q_slot)];
  assign retx_q_pop = ar_take && retx_q_valid && (retx_sel_second || !retx_sel.split);
  assign data_q_pop   = ar_take && !retx_q_valid && !retx_bypass && data_q_valid &&
      (data_second || !data_q_head.split);

  assign data_q_in.id = did_t'(alloc_id);
  assign data_q_in.line_addr = commit.line_addr;
  assign data_q_in.split = commit.split;
  assign data_q_in.lines1 = commit.lines1;
  assign data_q_in.lines2 = commit.lines - commit.lines1;

  // One entry a slot, so the queue never fills.
  /* verilator lint_off PINCONNECTEMPTY */
  nv_fifo #(
      .T    (retx_slot_t),
      .DEPTH(NRETX)
  ) u_retx_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (retx_q_push),
      .in_ready (retx_q_ready),
      .in_data  (commit.slot),
      .out_valid(retx_q_valid),
      .out_ready(retx_q_pop),
      .out_data (retx_q_slot),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  nv_pkt_gen_ramq #(
      .T    (data_ar_t),
      .DEPTH(NDATA)
  ) u_data_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (commit_data && (commit.lines != '0)),
      .in_data  (data_q_in),
      .out_valid(data_q_valid),
      .out_ready(data_q_pop),
      .out_data (data_q_head)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid    <= 1'b0;
      retx_second <= '0;
      data_second <= 1'b0;
    end else begin
      if (commit_retx) begin
        retx_second[rs_t'(commit.slot)] <= retx_bypass;
      end
      if (ar_take) begin
        ar_valid <= retx_q_valid || retx_bypass || data_q_valid;
        if (retx_q_valid) begin
          retx_second[rs_t'(retx_q_slot)] <= !retx_sel_second;
        end else if (!retx_bypass && data_q_valid) begin
          data_second <= !data_second && data_q_head.split;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (commit_retx) begin
      retx_ar[rs_t'(commit.slot)].line_addr <= commit.line_addr;
      retx_ar[rs_t'(commit.slot)].split     <= commit.split;
      retx_ar[rs_t'(commit.slot)].lines1    <= commit.lines1;
      retx_ar[rs_t'(commit.slot)].lines2    <= commit.lines - commit.lines1;
    end
    if (ar_take) begin
      if (retx_q_valid) begin
        ar.id <= axi_id_t'(AXI_ID_RETX_BASE + axi_id_t'(retx_q_slot));
        ar.addr <= {
          retx_sel_second ? next_page(retx_sel.line_addr) : retx_sel.line_addr, {LINE_LOG{1'b0}}
        };
        ar.len <= 8'(retx_sel_second ? retx_sel.lines2 : retx_sel.lines1) - 8'd1;
      end else if (retx_bypass) begin
        ar.id   <= axi_id_t'(AXI_ID_RETX_BASE + axi_id_t'(commit.slot));
        ar.addr <= {commit.line_addr, {LINE_LOG{1'b0}}};
        ar.len  <= 8'(commit.lines1) - 8'd1;
      end else begin
        ar.id <= axi_id_t'(data_q_head.id);
        ar.addr <= {
          data_second ? next_page(data_q_head.line_addr) : data_q_head.line_addr, {LINE_LOG{1'b0}}
        };
        ar.len <= 8'(data_second ? data_q_head.lines2 : data_q_head.lines1) - 8'd1;
      end
    end
  end

  // FLUSH TRACKING
  // A flush waits for the chunks of its QP, then for every packet started by then to leave.
  logic                 flush_valid  [FLUSH_DEPTH];
  qpn_t                 flush_qpn    [FLUSH_DEPTH];
  logic [      NID-1:0] flush_wait   [FLUSH_DEPTH];
  logic [ FLUSH_AW-1:0] flush_head;
  logic [ FLUSH_AW-1:0] flush_tail;
  logic [      NID-1:0] flush_match;
  logic                 flush_drain;
  logic                 flush_pop;
  logic [PKT_CNT_W-1:0] pkts_started;
  logic [PKT_CNT_W-1:0] pkts_sent;
  logic [PKT_CNT_W-1:0] drain_target;
  logic [PKT_CNT_W-1:0] drain_left;

  always_comb begin
    for (int idx = 0; idx < NID; idx++) begin
      flush_match[idx] = id_busy[idx] && (id_qpn[idx] == flush_mark_qpn);
    end
  end

  assign drain_left = drain_target - pkts_sent;
  assign flush_pop  = flush_drain && (drain_left[PKT_CNT_W-1] || (drain_left == '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_head       <= '0;
      flush_tail       <= '0;
      flush_drain      <= 1'b0;
      flush_done_valid <= 1'b0;
      pkts_started     <= '0;
      pkts_sent        <= '0;
      drain_target     <= '0;
      for (int entry = 0; entry < FLUSH_DEPTH; entry++) begin
        flush_valid[entry] <= 1'b0;
      end
    end else begin
      pkts_started     <= pkts_started + PKT_CNT_W'(pkt_start);
      pkts_sent        <= pkts_sent + PKT_CNT_W'(pkt_sent);
      flush_done_valid <= flush_pop;
      if (!flush_drain && flush_valid[flush_head] && (flush_wait[flush_head] == '0)) begin
        flush_drain  <= 1'b1;
        drain_target <= pkts_started;
      end
      if (flush_pop) begin
        flush_drain             <= 1'b0;
        flush_valid[flush_head] <= 1'b0;
        flush_head              <= flush_head + 1'b1;
      end
      if (flush_mark_valid) begin
        flush_valid[flush_tail] <= 1'b1;
        flush_tail              <= flush_tail + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (flush_pop) begin
      flush_done_qpn <= flush_qpn[flush_head];
    end
    for (int entry = 0; entry < FLUSH_DEPTH; entry++) begin
      flush_wait[entry] <= flush_wait[entry] & ~freed;
    end
    if (flush_mark_valid) begin
      flush_qpn[flush_tail]  <= flush_mark_qpn;
      flush_wait[flush_tail] <= flush_match & ~freed;
    end
  end

`ifndef SYNTHESIS
  a_retx_q_room :
  assert property (@(posedge clk) disable iff (!rst_n) retx_q_push |-> retx_q_ready);
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ar_valid && !ar_ready |=> ar_valid && $stable(
      ar
  ));
  a_r_known_id :
  assert property (@(posedge clk) disable iff (!rst_n)
    r_valid |-> (r_data_id || ((int'(r.id) >= int'(AXI_ID_RETX_BASE)) &&
                               (int'(r.id) < int'(AXI_ID_RETX_BASE) + NRETX))));
  a_r_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    r_take && (r_count + 1'b1 == r_lines) |-> r.last);
  a_r_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid |-> r_busy && (r_count < r_lines));
  a_chunks_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(chunks_out) + 32'(reserved) <= NDATA);
  a_lines_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(lines_used) <= DATA_LINES);
  a_commit_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) commit_data |-> (reserved != '0));
  a_free_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    data_free |-> id_busy[idx_t'(free_id)] && chunk_done[idx_t'(free_id)]);
  a_flush_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    flush_mark_valid |-> !flush_valid[flush_tail]);
  a_retx_commit_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_retx |-> slot_taken[rs_t'(commit.slot)] && !id_busy[commit_idx]);
  a_chunk_lines :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_valid |-> (32'(commit.lines) <= CHUNK_LINES_MAX) &&
                     (32'(commit.lines1) <= PAGE_LINES));
`endif

endmodule
