// Packet generator: transmit tables, payload reads and the framer
module nv_pkt_gen
  import nv_pkg::*;
  import nv_pkt_gen_pkg::*;
#(
    parameter nv_cfg_t CFG = NV_CFG_DEFAULT,
    parameter type instr_t = nv_gen_instr_t,
    parameter type sq_fill_t = nv_sq_fill_t,
    parameter type tmpl_wr_t = nv_tmpl_wr_t,
    parameter type ar_t = nv_axi_a_t,
    parameter type r_t = nv_axi_r_t,
    parameter type dma_err_t = nv_dma_err_t
) (
    input  logic        clk,
    input  logic        rst_n,
    input  nv_csr_cfg_t csr,
    output logic        init_done,

    // Instructions from the protocol pipeline
    input  logic   instr_valid,
    output logic   instr_ready,
    input  instr_t instr,

    // Host interface writes
    input logic     sq_fill_valid,
    input sq_fill_t sq_fill,
    input logic     tmpl_wr_valid,
    input tmpl_wr_t tmpl_wr,

    // tx_next read, answered one cycle later
    input  logic txn_rd_valid,
    input  qpn_t txn_rd_qpn,
    output psn_t txn_rd_psn,

    // Returned new data of one QP not yet sent, answered one cycle later
    input  qpn_t held_qpn,
    output logic held,

    // AXI read channels
    output logic ar_valid,
    input  logic ar_ready,
    output ar_t  ar,
    input  logic r_valid,
    output logic r_ready,
    input  r_t   r,

    // Transmit stream
    output logic              tx_tvalid,
    input  logic              tx_tready,
    output logic [DATA_W-1:0] tx_tdata,
    output logic [KEEP_W-1:0] tx_tkeep,
    output logic              tx_tlast,

    // Lifecycle
    output logic        flush_done_valid,
    output qpn_t        flush_done_qpn,
    output logic        confirm_done_valid,
    output nv_confirm_t confirm_done,
    output logic        dma_err_valid,
    output dma_err_t    dma_err,
    input  logic        fence_req,
    output logic        fence_done,

    output nv_cnt_vec_t cnt_inc,
    output logic        cnt_not_ready_drop
);

  localparam int unsigned QW = $clog2(CFG.num_qp);
  localparam int unsigned NDATA = CFG.max_reads;
  localparam int unsigned NRETX = CFG.retx_slots;
  localparam int unsigned NID = NDATA + NRETX;
  localparam int unsigned RETX_CNT_W = $clog2(NRETX + 1);
  localparam int unsigned STG_DEPTH = NID * CHUNK_LINES_MAX;

  // TABLE TO READ ENGINE
  logic                          pool_ok;
  read_id_t                      pool_id;
  logic         [RETX_CNT_W-1:0] retx_avail;
  read_id_t                      retx_free_first;
  read_id_t                      retx_free_second;
  logic                          pop_reserve;
  read_id_t                      pop_id;
  logic                          retx_reserve_fast;
  read_id_t                      retx_fast_slot;
  logic                          id_release;
  read_id_t                      id_release_slot;
  logic                          commit_valid;
  nv_pg_chunk_t                  commit;
  stg_addr_t                     commit_line;
  logic                          flush_mark_valid;
  qpn_t                          flush_mark_qpn;
  logic                          confirm_mark_valid;
  qpn_t                          confirm_mark_qpn;
  psn_t                          confirm_mark_una;
  cq_tag_t                       confirm_mark_tag;
  logic                          retx_dropped;

  // TABLE TO LOCATE
  logic                          loc_valid;
  logic         [        QW-1:0] loc_qpn;
  psn_t                          loc_psn;
  nv_pg_lane_t  [     LANES-1:0] loc_lanes;
  mtu_log_t                      loc_mtu_log;
  logic                          loc_data;
  psn_t                          loc_tx_limit;
  logic                          loc_found;
  msn_t                          loc_msn;
  len_t                          loc_offset;
  len_t                          loc_msg_len;
  addr_t                         loc_addr;
  npkt_t                         loc_npkts;
  logic                          loc_split;
  pkt_len_t                      loc_bytes;

  // FRAMER
  logic                          ack_push_valid;
  logic                          ack_push_ready;
  nv_pg_ack_t                    ack_push;
  logic         [       NID-1:0] id_busy;
  qpn_t                          id_qpn             [NID];
  logic         [       NID-1:0] chunk_done;
  logic         [       NID-1:0] chunk_err;
  logic         [       NID-1:0] chunk_stop;
  logic                          data_free;
  read_id_t                      data_free_id;
  logic                          retx_free;
  read_id_t                      retx_free_id;
  logic                          stream_held;
  qpn_t                          stream_qpn;
  logic                          held_frame;
  logic                          cnt_data;
  logic                          cnt_retx;
  logic                          cnt_ack;

  // STAGING
  logic                          stg_we;
  stg_addr_t                     stg_waddr;
  logic         [    DATA_W-1:0] stg_wdata;
  logic                          stg_re;
  stg_addr_t                     stg_raddr;
  logic         [    DATA_W-1:0] stg_rdata;

  nv_pkt_gen_table #(
      .CFG    (CFG),
      .instr_t(instr_t)
  ) u_table (
      .clk               (clk),
      .rst_n             (rst_n),
      .init_done         (init_done),
      .instr_valid       (instr_valid),
      .instr_ready       (instr_ready),
      .instr             (instr),
      .ack_push_valid    (ack_push_valid),
      .ack_push_ready    (ack_push_ready),
      .ack_push          (ack_push),
      .txn_rd_valid      (txn_rd_valid),
      .txn_rd_qpn        (txn_rd_qpn),
      .txn_rd_psn        (txn_rd_psn),
      .pool_ok           (pool_ok),
      .pool_id           (pool_id),
      .retx_avail        (retx_avail),
      .retx_free_first   (retx_free_first),
      .retx_free_second  (retx_free_second),
      .pop_reserve       (pop_reserve),
      .pop_id            (pop_id),
      .retx_reserve_fast (retx_reserve_fast),
      .retx_fast_slot    (retx_fast_slot),
      .id_release        (id_release),
      .id_release_slot   (id_release_slot),
      .loc_valid         (loc_valid),
      .loc_qpn           (loc_qpn),
      .loc_psn           (loc_psn),
      .loc_lanes         (loc_lanes),
      .loc_mtu_log       (loc_mtu_log),
      .loc_data          (loc_data),
      .loc_tx_limit      (loc_tx_limit),
      .loc_found         (loc_found),
      .loc_msn           (loc_msn),
      .loc_offset        (loc_offset),
      .loc_msg_len       (loc_msg_len),
      .loc_addr          (loc_addr),
      .loc_npkts         (loc_npkts),
      .loc_split         (loc_split),
      .loc_bytes         (loc_bytes),
      .commit_valid      (commit_valid),
      .commit            (commit),
      .flush_mark_valid  (flush_mark_valid),
      .flush_mark_qpn    (flush_mark_qpn),
      .confirm_mark_valid(confirm_mark_valid),
      .confirm_mark_qpn  (confirm_mark_qpn),
      .confirm_mark_una  (confirm_mark_una),
      .confirm_mark_tag  (confirm_mark_tag),
      .retx_dropped      (retx_dropped)
  );

  nv_pkt_gen_locate #(
      .CFG      (CFG),
      .sq_fill_t(sq_fill_t)
  ) u_locate (
      .clk          (clk),
      .rst_n        (rst_n),
      .sq_fill_valid(sq_fill_valid),
      .sq_fill      (sq_fill),
      .in_valid     (loc_valid),
      .in_qpn       (loc_qpn),
      .in_psn       (loc_psn),
      .in_lanes     (loc_lanes),
      .in_mtu_log   (loc_mtu_log),
      .in_data      (loc_data),
      .in_tx_limit  (loc_tx_limit),
      .found        (loc_found),
      .msn          (loc_msn),
      .offset       (loc_offset),
      .msg_len      (loc_msg_len),
      .addr         (loc_addr),
      .npkts        (loc_npkts),
      .split        (loc_split),
      .bytes        (loc_bytes)
  );

  nv_pkt_gen_read #(
      .CFG      (CFG),
      .ar_t     (ar_t),
      .r_t      (r_t),
      .dma_err_t(dma_err_t)
  ) u_read (
      .clk              (clk),
      .rst_n            (rst_n),
      .pop_reserve      (pop_reserve),
      .pop_id           (pop_id),
      .retx_reserve_fast(retx_reserve_fast),
      .retx_fast_slot   (retx_fast_slot),
      .id_release       (id_release),
      .id_release_slot  (id_release_slot),
      .pool_ok          (pool_ok),
      .pool_id          (pool_id),
      .retx_avail       (retx_avail),
      .retx_free_first  (retx_free_first),
      .retx_free_second (retx_free_second),
      .commit_valid     (commit_valid),
      .commit           (commit),
      .commit_line      (commit_line),
      .flush_mark_valid (flush_mark_valid),
      .flush_mark_qpn   (flush_mark_qpn),
      .flush_done_valid (flush_done_valid),
      .flush_done_qpn   (flush_done_qpn),
      .held_qpn         (held_qpn),
      .held_frame       (held_frame),
      .held             (held),
      .ar_valid         (ar_valid),
      .ar_ready         (ar_ready),
      .ar               (ar),
      .r_valid          (r_valid),
      .r_ready          (r_ready),
      .r                (r),
      .stg_we           (stg_we),
      .stg_waddr        (stg_waddr),
      .stg_wdata        (stg_wdata),
      .id_busy          (id_busy),
      .id_qpn           (id_qpn),
      .chunk_done       (chunk_done),
      .chunk_err        (chunk_err),
      .chunk_stop       (chunk_stop),
      .data_free        (data_free),
      .data_free_id     (data_free_id),
      .retx_free        (retx_free),
      .retx_free_id     (retx_free_id),
      .stream_held      (stream_held),
      .stream_qpn       (stream_qpn),
      .dma_err_valid    (dma_err_valid),
      .dma_err          (dma_err),
      .fence_req        (fence_req),
      .fence_done       (fence_done)
  );

  nv_pkt_gen_done #(
      .CFG(CFG)
  ) u_done (
      .clk               (clk),
      .rst_n             (rst_n),
      .commit_valid      (commit_valid),
      .commit            (commit),
      .id_busy           (id_busy),
      .id_qpn            (id_qpn),
      .chunk_done        (chunk_done),
      .confirm_mark_valid(confirm_mark_valid),
      .confirm_mark_qpn  (confirm_mark_qpn),
      .confirm_mark_una  (confirm_mark_una),
      .confirm_mark_tag  (confirm_mark_tag),
      .confirm_done_valid(confirm_done_valid),
      .confirm_done      (confirm_done)
  );

  nv_ram_1r1w #(
      .DEPTH(STG_DEPTH),
      .WIDTH(DATA_W)
  ) u_staging (
      .clk  (clk),
      .we   (stg_we),
      .waddr(stg_waddr),
      .wdata(stg_wdata),
      .re   (stg_re),
      .raddr(stg_raddr),
      .rdata(stg_rdata)
  );

  nv_pkt_gen_frame #(
      .CFG      (CFG),
      .tmpl_wr_t(tmpl_wr_t)
  ) u_frame (
      .clk           (clk),
      .rst_n         (rst_n),
      .csr           (csr),
      .tmpl_wr_valid (tmpl_wr_valid),
      .tmpl_wr       (tmpl_wr),
      .ack_push_valid(ack_push_valid),
      .ack_push_ready(ack_push_ready),
      .ack_push      (ack_push),
      .commit_valid  (commit_valid),
      .commit        (commit),
      .commit_line   (commit_line),
      .chunk_done    (chunk_done),
      .chunk_err     (chunk_err),
      .chunk_stop    (chunk_stop),
      .data_free     (data_free),
      .data_free_id  (data_free_id),
      .retx_free     (retx_free),
      .retx_free_id  (retx_free_id),
      .stream_held   (stream_held),
      .stream_qpn    (stream_qpn),
      .held_qpn      (held_qpn),
      .held_frame    (held_frame),
      .stop_valid    (flush_mark_valid),
      .stop_qpn      (flush_mark_qpn),
      .stg_re        (stg_re),
      .stg_raddr     (stg_raddr),
      .stg_rdata     (stg_rdata),
      .tx_tvalid     (tx_tvalid),
      .tx_tready     (tx_tready),
      .tx_tdata      (tx_tdata),
      .tx_tkeep      (tx_tkeep),
      .tx_tlast      (tx_tlast),
      .cnt_data      (cnt_data),
      .cnt_retx      (cnt_retx),
      .cnt_ack       (cnt_ack),
      .cnt_not_ready (cnt_not_ready_drop)
  );

  // COUNTER EVENTS
  always_comb begin
    cnt_inc                      = '0;
    cnt_inc[CNT_TX_DATA_PKTS]    = cnt_data;
    cnt_inc[CNT_TX_RETX_PKTS]    = cnt_retx;
    cnt_inc[CNT_TX_ACK_PKTS]     = cnt_ack;
    cnt_inc[CNT_TX_RETX_DROPPED] = retx_dropped;
    cnt_inc[CNT_HI_AXI_ERROR]    = dma_err_valid;
  end

`ifndef SYNTHESIS
  a_staging_write_range :
  assert property (@(posedge clk) disable iff (!rst_n) stg_we |-> (32'(stg_waddr) < STG_DEPTH));
  a_r_ready :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid |-> r_ready);
  a_cfg_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
    (NDATA <= 32) && (NRETX >= 2) && (NRETX <= 16) && (CFG.num_qp >= 2));
`endif

endmodule
