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

    // Read IDs reserved by the table pipeline
    input  logic                      pop_reserve,
    input  read_id_t                  pop_id,
    input  logic                      retx_reserve_fast,
    input  read_id_t                  retx_fast_slot,
    input  logic                      id_release,
    input  read_id_t                  id_release_slot,
    output logic                      pool_ok,
    output read_id_t                  pool_id,
    output logic     [RETX_CNT_W-1:0] retx_avail,
    output read_id_t                  retx_free_first,
    output read_id_t                  retx_free_second,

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

    // Returned new data of one QP not yet sent, answered one cycle later
    input  qpn_t held_qpn,
    input  logic held_frame,
    output logic held,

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

    // Chunk state for the framer and the confirmations
    output logic     [NID-1:0] id_busy,
    output qpn_t               id_qpn      [NID],
    output logic     [NID-1:0] chunk_done,
    output logic     [NID-1:0] chunk_err,
    output logic     [NID-1:0] chunk_stop,
    input  logic               data_free,
    input  read_id_t           data_free_id,
    input  logic               retx_free,
    input  read_id_t           retx_free_id,

    // Frame holding the transmit stream
    input logic stream_held,
    input qpn_t stream_qpn,

    // Errors and fence
    output logic     dma_err_valid,
    output dma_err_t dma_err,
    input  logic     fence_req,
    output logic     fence_done
);

  localparam int unsigned ID_IDX_W = $clog2(NID);
  localparam int unsigned FLUSH_DEPTH = 4;

  localparam int unsigned RS_W = (NRETX > 1) ? $clog2(NRETX) : 1;

  typedef logic [ID_IDX_W-1:0] idx_t;
  typedef logic [RS_W-1:0] rs_t;

  typedef struct packed {
    read_id_t   id;
    line_addr_t line_addr;
    logic       split;
    logic       first_sent;  // the first read of a split chunk left on the bypass
    line_cnt_t  lines1;
    line_cnt_t  lines2;
  } read_ar_t;

  localparam int unsigned PAGE_LINE_LOG = PAGE_LOG - LINE_LOG;

  function automatic line_addr_t next_page(input line_addr_t line);
    return (line | {{(LINE_ADDR_W - PAGE_LINE_LOG) {1'b0}}, {PAGE_LINE_LOG{1'b1}}}) + 1'b1;
  endfunction

  // Pool IDs keep their AXI ID, the spares take the resend IDs from 0x20.
  function automatic axi_id_t axi_id_of(input read_id_t id);
    if (int'(id) < NDATA) begin
      return axi_id_t'(id);
    end
    return axi_id_t'(AXI_ID_RETX_BASE) + axi_id_t'(int'(id) - NDATA);
  endfunction

  // Each ID owns CHUNK_LINES_MAX lines of staging.
  function automatic stg_addr_t base_of(input idx_t idx);
    return stg_addr_t'(idx) * stg_addr_t'(CHUNK_LINES_MAX);
  endfunction

  // Room for every read is reserved before it is issued.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_ready <= 1'b0;
    end else begin
      r_ready <= 1'b1;
    end
  end

  // READ IDS
  // A turn takes its ID at T0 and gives it back at T7 unless it commits a chunk.
  logic [NID-1:0] id_taken;
  logic [NID-1:0] taken_next;
  logic           commit_data;
  logic           commit_retx;
  idx_t           commit_idx;

  assign commit_data = commit_valid && !commit.retx;
  assign commit_retx = commit_valid && commit.retx;
  assign commit_idx  = idx_t'(commit.id);
  assign commit_line = base_of(commit_idx);

  always_comb begin
    taken_next = id_taken;
    if (pop_reserve) begin
      taken_next[idx_t'(pop_id)] = 1'b1;
    end
    if (retx_reserve_fast) begin
      taken_next[idx_t'(retx_fast_slot)] = 1'b1;
    end
    if (id_release) begin
      taken_next[idx_t'(id_release_slot)] = 1'b0;
    end
    if (data_free) begin
      taken_next[idx_t'(data_free_id)] = 1'b0;
    end
    if (retx_free) begin
      taken_next[idx_t'(retx_free_id)] = 1'b0;
    end
  end

  read_id_t pool_next;
  logic     pool_any;
  read_id_t first_next;
  read_id_t second_next;

  always_comb begin
    logic found_first;
    logic found_second;
    pool_any  = 1'b0;
    pool_next = '0;
    for (int idx = NDATA - 1; idx >= 0; idx--) begin
      if (!taken_next[idx]) begin
        pool_any  = 1'b1;
        pool_next = read_id_t'(idx);
      end
    end
    found_first  = 1'b0;
    found_second = 1'b0;
    first_next   = read_id_t'(NDATA);
    second_next  = read_id_t'(NDATA);
    for (int idx = NDATA; idx < NID; idx++) begin
      if (!taken_next[idx]) begin
        if (!found_first) begin
          first_next  = read_id_t'(idx);
          found_first = 1'b1;
        end else if (!found_second) begin
          second_next  = read_id_t'(idx);
          found_second = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_taken         <= '0;
      pool_ok          <= 1'b0;
      pool_id          <= '0;
      retx_avail       <= RETX_CNT_W'(NRETX);
      retx_free_first  <= read_id_t'(NDATA);
      retx_free_second <= read_id_t'(NDATA + 1);
    end else begin
      id_taken         <= taken_next;
      pool_ok          <= pool_any;
      pool_id          <= pool_next;
      retx_avail       <= RETX_CNT_W'($countones(~taken_next[NID-1:NDATA]));
      retx_free_first  <= first_next;
      retx_free_second <= second_next;
    end
  end

  // PER-ID STATE
  line_cnt_t           id_lines    [NID];
  line_cnt_t           id_count    [NID];
  logic      [NID-1:0] id_err_seen;
  logic      [NID-1:0] id_fenced;
  logic      [NID-1:0] freed;
  logic      [NID-1:0] committing;

  always_comb begin
    freed      = '0;
    committing = '0;
    if (data_free) begin
      freed[idx_t'(data_free_id)] = 1'b1;
    end
    if (retx_free) begin
      freed[idx_t'(retx_free_id)] = 1'b1;
    end
    if (commit_valid) begin
      committing[commit_idx] = 1'b1;
    end
  end

  // PER-ID BOOKKEEPING
  logic      beat_valid;
  idx_t      beat_idx;
  logic      beat_last;
  logic      r_take;
  logic      r_data_id;
  idx_t      r_idx;
  stg_addr_t r_line;
  logic      r_error;

  assign r_take = r_valid && r_ready;
  assign r_data_id = (int'(r.id) < NDATA);
  // Both halves stay inside the table, whatever ID arrives.
  assign r_idx = r_data_id ? idx_t'(r.id) : idx_t'(NDATA + int'(rs_t'(r.id - AXI_ID_RETX_BASE)));
  assign r_error = (r.resp != AXI_OKAY);

  // State of the returning ID, selected with constant indices
  stg_addr_t r_base;
  line_cnt_t r_count;
  line_cnt_t r_lines;
  qpn_t      r_qpn;
  logic      r_err_seen;
  logic      r_busy;

  assign r_base = base_of(r_idx);

  always_comb begin
    r_count    = '0;
    r_lines    = '0;
    r_qpn      = '0;
    r_err_seen = 1'b0;
    r_busy     = 1'b0;
    for (int idx = 0; idx < NID; idx++) begin
      if (r_idx == idx_t'(idx)) begin
        r_count    = id_count[idx];
        r_lines    = id_lines[idx];
        r_qpn      = id_qpn[idx];
        r_err_seen = id_err_seen[idx];
        r_busy     = id_busy[idx];
      end
    end
  end

  assign r_line = r_base + stg_addr_t'(r_count);

  logic [NID-1:0] busy_next;
  logic [NID-1:0] done_next;
  logic [NID-1:0] err_next;
  logic [NID-1:0] err_seen_next;
  logic [NID-1:0] fenced_next;
  logic [NID-1:0] stop_next;
  logic [NID-1:0] flush_match;

  always_comb begin
    busy_next     = (id_busy | committing) & ~freed;
    done_next     = chunk_done & ~freed;
    err_next      = chunk_err & ~freed;
    err_seen_next = id_err_seen;
    fenced_next   = id_fenced & ~freed;
    stop_next     = chunk_stop & ~freed;
    if (flush_mark_valid) begin
      stop_next = (chunk_stop | flush_match) & ~freed;
    end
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
      stop_next[commit_idx]     = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_busy     <= '0;
      chunk_done  <= '0;
      chunk_err   <= '0;
      id_err_seen <= '0;
      id_fenced   <= '0;
      chunk_stop  <= '0;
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
      chunk_stop  <= stop_next;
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
      id_qpn[commit_idx] <= commit.qpn;
    end
  end

  assign fence_done = (id_fenced == '0);

  // NEW DATA HELD FOR ONE QP
  // A chunk counts once its read data has fully returned. When the framer frees its ID at the
  // last beat of its last packet, that packet's frame counts in its place until the last beat is
  // taken at the TX port. A chunk still being read is left out, so that a QP reaches its retry
  // limit while its reads are in flight. Resends are left out, so that the retry limit still
  // ends a recovery whose resends cannot leave, as under a MAC pause.
  logic [NDATA-1:0] held_match;

  always_comb begin
    for (int idx = 0; idx < NDATA; idx++) begin
      held_match[idx] = id_busy[idx] && chunk_done[idx] && (id_qpn[idx] == held_qpn);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= 1'b0;
    end else begin
      held <= (held_match != '0) || held_frame;
    end
  end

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
    stg_waddr   <= r_line;
    stg_wdata   <= r.data;
    dma_err.qpn <= r_qpn;
  end

  assign stg_we = beat_valid;

  // READ REQUESTS
  // Resends go first and in commit order, then new data in commit order.
  logic     ar_take;
  logic     retx_q_valid;
  read_ar_t retx_q_head;
  logic     retx_q_pop;
  logic     retx_q_push;
  logic     retx_q_ready;
  logic     retx_bypass;
  logic     retx_second;
  logic     retx_half2;
  logic     data_q_valid;
  // New data never takes the bypass, so its first_sent flag stays clear.
  /* verilator lint_off UNUSEDSIGNAL */
  read_ar_t data_q_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     data_q_pop;
  logic     data_second;
  read_ar_t ar_in;

  assign ar_take = !ar_valid || ar_ready;
  assign retx_bypass = ar_take && !retx_q_valid && commit_retx && (commit.lines != '0);
  assign retx_q_push = commit_retx && (commit.lines != '0) && (!retx_bypass || commit.split);
  assign retx_half2 = retx_second || retx_q_head.first_sent;
  assign retx_q_pop = ar_take && retx_q_valid && (retx_half2 || !retx_q_head.split);
  assign data_q_pop   = ar_take && !retx_q_valid && !retx_bypass && data_q_valid &&
      (data_second || !data_q_head.split);

  assign ar_in.id = commit.id;
  assign ar_in.line_addr = commit.line_addr;
  assign ar_in.split = commit.split;
  assign ar_in.first_sent = retx_bypass;
  assign ar_in.lines1 = commit.lines1;
  assign ar_in.lines2 = commit.lines - commit.lines1;

  // One entry an ID, so the queue never fills.
  /* verilator lint_off PINCONNECTEMPTY */
  nv_fifo #(
      .T    (read_ar_t),
      .DEPTH(NID)
  ) u_retx_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (retx_q_push),
      .in_ready (retx_q_ready),
      .in_data  (ar_in),
      .out_valid(retx_q_valid),
      .out_ready(retx_q_pop),
      .out_data (retx_q_head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  nv_pkt_gen_ramq #(
      .T    (read_ar_t),
      .DEPTH(NDATA)
  ) u_data_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (commit_data && (commit.lines != '0)),
      .in_data  (ar_in),
      .out_valid(data_q_valid),
      .out_ready(data_q_pop),
      .out_data (data_q_head)
  );

  // FIRST READ LINES
  // The second read of a split chunk takes the page after the line of its first read, which
  // is kept here, so that no page increment follows the queue heads.
  line_addr_t retx_first_line;
  line_addr_t data_first_line;

  always_ff @(posedge clk) begin
    if (ar_take) begin
      if (retx_q_valid) begin
        retx_first_line <= retx_q_head.line_addr;
      end else if (retx_bypass) begin
        retx_first_line <= commit.line_addr;
      end else begin
        data_first_line <= data_q_head.line_addr;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid    <= 1'b0;
      retx_second <= 1'b0;
      data_second <= 1'b0;
    end else begin
      if (ar_take) begin
        ar_valid <= retx_q_valid || retx_bypass || data_q_valid;
        if (retx_q_valid) begin
          retx_second <= !retx_half2 && retx_q_head.split;
        end else if (!retx_bypass && data_q_valid) begin
          data_second <= !data_second && data_q_head.split;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_take) begin
      if (retx_q_valid) begin
        ar.id <= axi_id_of(retx_q_head.id);
        ar.addr <= {
          retx_half2 ? next_page(retx_first_line) : retx_q_head.line_addr, {LINE_LOG{1'b0}}
        };
        ar.len <= 8'(retx_half2 ? retx_q_head.lines2 : retx_q_head.lines1) - 8'd1;
      end else if (retx_bypass) begin
        ar.id   <= axi_id_of(commit.id);
        ar.addr <= {commit.line_addr, {LINE_LOG{1'b0}}};
        ar.len  <= 8'(commit.lines1) - 8'd1;
      end else begin
        ar.id <= axi_id_of(data_q_head.id);
        ar.addr <= {
          data_second ? next_page(data_first_line) : data_q_head.line_addr, {LINE_LOG{1'b0}}
        };
        ar.len <= 8'(data_second ? data_q_head.lines2 : data_q_head.lines1) - 8'd1;
      end
    end
  end

  // FLUSH TRACKING
  // A flush waits for the chunks of its QP, then for a frame of the QP that holds the stream.
  // The other frames of the QP were marked at the flush and never reach the stream.
  qpn_t flush_head_qpn;

  always_comb begin
    for (int idx = 0; idx < NID; idx++) begin
      flush_match[idx] = id_busy[idx] && (id_qpn[idx] == flush_mark_qpn);
    end
  end

  nv_pkt_gen_waitq #(
      .DEPTH (FLUSH_DEPTH),
      .NID   (NID),
      .data_t(qpn_t)
  ) u_flush_wait (
      .clk       (clk),
      .rst_n     (rst_n),
      .mark_valid(flush_mark_valid),
      .mark_data (flush_mark_qpn),
      .mark_wait (flush_match & ~freed),
      .clear     (freed),
      .head_data (flush_head_qpn),
      .head_hold (stream_held && (stream_qpn == flush_head_qpn)),
      .done_valid(flush_done_valid),
      .done_data (flush_done_qpn)
  );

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
  a_data_pool :
  assert property (@(posedge clk) disable iff (!rst_n) commit_data |-> (int'(commit.id) < NDATA));
  a_free_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    data_free |-> id_busy[idx_t'(data_free_id)] && chunk_done[idx_t'(data_free_id)]);
  a_reserve_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pop_reserve |-> !id_taken[idx_t'(pop_id)]) and
    (retx_reserve_fast |-> !id_taken[idx_t'(retx_fast_slot)]));
  a_release_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    id_release |-> id_taken[idx_t'(id_release_slot)] && !id_busy[idx_t'(id_release_slot)]);
  a_commit_id :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_valid |-> id_taken[commit_idx] && !id_busy[commit_idx]);
  a_chunk_lines :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_valid |-> (32'(commit.lines) <= CHUNK_LINES_MAX) &&
                     (32'(commit.lines1) <= PAGE_LINES));
`endif

endmodule
