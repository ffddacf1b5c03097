// Receive parser: frame checks, QP and credit lookups, frame FIFO, ACK and packet outputs
module nv_rx_parser
  import nv_pkg::*;
#(
    parameter nv_cfg_t CFG = NV_CFG_DEFAULT
) (
    input logic        clk,
    input logic        rst_n,
    // Only the UDP port is read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input nv_csr_cfg_t csr,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        init_done,

    // Receive stream from the MAC
    input  logic              rx_tvalid,
    output logic              rx_tready,
    input  logic [DATA_W-1:0] rx_tdata,
    input  logic [KEEP_W-1:0] rx_tkeep,
    input  logic              rx_tlast,
    input  logic              rx_tuser,

    // QP state lookup, answered one cycle later
    output logic qps_rd_valid,
    output qpn_t qps_rd_qpn,
    input  logic qps_rd_ready,

    // Event credit, answered two cycles later
    output logic           cred_req_valid,
    output nv_credit_req_t cred_req,
    input  logic           cred_rsp_valid,
    input  logic           cred_rsp_ok,

    // RX_ACK events
    output logic      ack_ev_valid,
    input  logic      ack_ev_ready,
    output nv_event_t ack_ev,

    // Data packet headers and frame beats to placement
    output logic        pkt_valid,
    input  logic        pkt_ready,
    output nv_rx_pkt_t  pkt,
    output logic        beat_valid,
    input  logic        beat_ready,
    output nv_rx_beat_t beat,

    output nv_cnt_vec_t cnt_inc
);

  localparam int unsigned FIFO_DEPTH = CFG.rx_fifo_beats;
  localparam int unsigned ROOM_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned MAX_BEATS = (22 + 60 + 8 + 16 + 4096 + KEEP_W - 1) / KEEP_W;
  localparam int unsigned NEED_W = $clog2(MAX_BEATS + 1);
  localparam int unsigned HDR_DEPTH = FIFO_DEPTH;  // a header for every frame FIFO beat
  localparam int unsigned ACK_DEPTH = 8;
  localparam int unsigned HCW = $clog2(HDR_DEPTH + 1);
  localparam int unsigned ACW = $clog2(ACK_DEPTH + 1);
  localparam int unsigned BIDX_W = 6;  // beat index, saturating past any accepted frame
  localparam int unsigned BYTES_W = BIDX_W + 8;

  typedef enum logic [2:0] {
    DROP_NONE,
    DROP_FIFO_FULL,
    DROP_BAD_FLAG,
    DROP_MALFORMED,
    DROP_UNKNOWN_QP
  } drop_e;

  // What the verdict stage needs of a frame
  typedef struct packed {
    logic              res_ack;    // holds an ACK FIFO slot
    logic              res_hdr;    // holds a header FIFO slot
    logic [NEED_W-1:0] res_beats;  // frame FIFO beats held
    nv_rx_pkt_t        pkt;
    sack_t             sack;
  } post_t;

  // What the first beat tells about a frame, kept to its last beat
  typedef struct packed {
    logic        full;          // no room at the first beat
    logic        malformed;
    logic        qp_ok;         // QPN in range and QP ready
    logic [16:0] datagram_end;
    post_t       post;
  } frame_t;

  typedef struct packed {
    qpn_t  qpn;
    msn_t  conf_msn;
    psn_t  cum_psn;
    psn_t  high_psn;
    sack_t sack;
  } ack_t;

  // PORT
  logic              take;
  logic              take_first;
  logic [BIDX_W-1:0] beat_idx;
  logic [       7:0] last_bytes;

  assign rx_tready  = init_done;
  assign take       = rx_tvalid && rx_tready;
  assign take_first = take && (beat_idx == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_idx <= '0;
    end else if (take) begin
      if (rx_tlast) begin
        beat_idx <= '0;
      end else if (beat_idx != '1) begin
        beat_idx <= beat_idx + 1'b1;
      end
    end
  end

  // tkeep is a run from lane 0 on the last beat.
  always_comb begin
    last_bytes = '0;
    for (int n = 0; n < KEEP_W; n++) begin
      if (rx_tkeep[n]) begin
        last_bytes = 8'(n + 1);
      end
    end
  end

  // HEADER STAGES
  logic                    hdr_malformed;
  logic                    hdr_is_ack;
  logic                    hdr_is_data;
  logic                    hdr_qpn_known;
  nv_rx_pkt_t              hdr_pkt;
  sack_t                   hdr_sack;
  logic       [NEED_W-1:0] hdr_need_beats;
  logic       [      16:0] hdr_datagram_end;

  nv_rx_parser_hdr #(
      .CFG(CFG)
  ) u_hdr (
      .clk             (clk),
      .rst_n           (rst_n),
      .udp_port        (csr.udp_port),
      .in_valid        (take_first),
      .in_data         (rx_tdata),
      .qps_rd_valid    (qps_rd_valid),
      .qps_rd_qpn      (qps_rd_qpn),
      .hdr_malformed   (hdr_malformed),
      .hdr_is_ack      (hdr_is_ack),
      .hdr_is_data     (hdr_is_data),
      .hdr_qpn_known   (hdr_qpn_known),
      .hdr_pkt         (hdr_pkt),
      .hdr_sack        (hdr_sack),
      .hdr_need_beats  (hdr_need_beats),
      .hdr_datagram_end(hdr_datagram_end)
  );

  // BEAT STAGES 1 AND 2
  typedef struct packed {
    logic              first;
    logic              last;
    logic              user;
    logic [BIDX_W-1:0] idx;
    logic [DATA_W-1:0] data;
  } beat_stage_t;

  logic                      r1_valid;
  beat_stage_t               r1;
  logic        [        7:0] r1_last_bytes;
  logic                      r2_valid;
  beat_stage_t               r2;
  logic        [BYTES_W-1:0] r2_bytes;  // frame bytes up to the end of this beat

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid <= 1'b0;
      r2_valid <= 1'b0;
    end else begin
      r1_valid <= take;
      r2_valid <= r1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      r1 <= '{
          first: (beat_idx == '0),
          last: rx_tlast,
          user: rx_tuser,
          idx: beat_idx,
          data: rx_tdata
      };
      r1_last_bytes <= rx_tlast ? last_bytes : 8'(KEEP_W);
    end
    if (r1_valid) begin
      r2       <= r1;
      r2_bytes <= {r1.idx, 7'd0} + BYTES_W'(r1_last_bytes);
    end
  end

  // JUDGE (STAGE 2)
  // Room is taken at the first beat, the verdict is made at the last.
  logic   [ROOM_W-1:0] room_used;  // frame FIFO beats held or stored
  logic   [   HCW-1:0] hdr_used;
  logic   [   ACW-1:0] ack_used;
  logic                cur_full;
  frame_t              cur;
  frame_t              frm;
  frame_t              view;
  logic                reserve;
  logic                len_ok;
  drop_e               drop;
  logic                store;
  logic                store_last;

  always_comb begin
    if (hdr_is_ack) begin
      cur_full = (32'(ack_used) == ACK_DEPTH);
    end else if (hdr_is_data) begin
      cur_full = (32'(hdr_used) == HDR_DEPTH)
                 || (32'(room_used) + 32'(hdr_need_beats) > FIFO_DEPTH);
    end else begin
      cur_full = 1'b0;
    end
  end

  assign cur = '{
          full: cur_full,
          malformed: hdr_malformed,
          qp_ok: hdr_qpn_known && qps_rd_ready,
          datagram_end: hdr_datagram_end,
          post: '{
              res_ack: hdr_is_ack && !cur_full,
              res_hdr: hdr_is_data && !cur_full,
              res_beats: cur_full ? '0 : hdr_need_beats,
              pkt: hdr_pkt,
              sack: hdr_sack
          }
      };

  assign view = r2.first ? cur : frm;
  assign reserve = r2_valid && r2.first;
  assign len_ok = (17'(r2_bytes) >= view.datagram_end);

  always_comb begin
    if (view.full) begin
      drop = DROP_FIFO_FULL;
    end else if (r2.user) begin
      drop = DROP_BAD_FLAG;
    end else if (view.malformed || !len_ok) begin
      drop = DROP_MALFORMED;
    end else if (!view.qp_ok) begin
      drop = DROP_UNKNOWN_QP;
    end else begin
      drop = DROP_NONE;
    end
  end

  // Beats past the datagram end (Ethernet padding) are not stored.
  assign store      = (view.post.res_beats != '0) && (NEED_W'(r2.idx) < view.post.res_beats);
  assign store_last = (NEED_W'(r2.idx) == view.post.res_beats - 1'b1);

  always_ff @(posedge clk) begin
    if (reserve) begin
      frm <= cur;
    end
  end

  // CREDIT REQUEST
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cred_req_valid <= 1'b0;
    end else begin
      cred_req_valid <= r2_valid && r2.last && (drop == DROP_NONE);
    end
  end

  always_ff @(posedge clk) begin
    cred_req <= '{qpn: view.post.pkt.qpn};
  end

  // STAGES 3 TO 5
  // Beats wait here for the credit answer, so a frame's verdict comes with its
  // last beat and no later beat is written before a rollback.
  localparam int unsigned WAIT_STAGES = 3;

  typedef struct packed {
    logic              last;
    logic              store;
    logic              store_last;
    drop_e             drop;
    post_t             frame;
    logic [DATA_W-1:0] data;
  } wait_t;

  logic  [WAIT_STAGES-1:0] wait_valid;
  wait_t                   wait_beat  [WAIT_STAGES];
  logic                    r5_valid;
  wait_t                   r5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_valid <= '0;
    end else begin
      wait_valid <= {wait_valid[WAIT_STAGES-2:0], r2_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (r2_valid) begin
      wait_beat[0] <= '{
          last: r2.last,
          store: store,
          store_last: store_last,
          drop: drop,
          frame: view.post,
          data: r2.data
      };
    end
    for (int s = 1; s < WAIT_STAGES; s++) begin
      if (wait_valid[s-1]) begin
        wait_beat[s] <= wait_beat[s-1];
      end
    end
  end

  assign r5_valid = wait_valid[WAIT_STAGES-1];
  assign r5       = wait_beat[WAIT_STAGES-1];

  // VERDICT (STAGE 5)
  logic verdict;
  logic accept;
  logic release_res;

  assign verdict     = r5_valid && r5.last;
  assign accept      = verdict && (r5.drop == DROP_NONE) && cred_rsp_ok;
  assign release_res = verdict && !accept;

  // FRAME FIFO
  logic rd_free;

  nv_rx_parser_fifo #(
      .CFG(CFG)
  ) u_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .wr_valid  (r5_valid && r5.store),
      .wr_data   (r5.data),
      .wr_last   (r5.store_last),
      .commit    (accept),
      .rollback  (release_res),
      .rd_free   (rd_free),
      .beat_valid(beat_valid),
      .beat_ready(beat_ready),
      .beat      (beat)
  );

  // HEADER AND ACK FIFOS
  ack_t           ack_in;
  ack_t           ack_out;
  logic           pkt_push;
  logic           ack_push;
  logic           ack_in_ready;
  logic [ACW-1:0] ack_count;

  assign pkt_push = accept && r5.frame.res_hdr;
  assign ack_push = accept && r5.frame.res_ack;

  assign ack_in = '{
          qpn: r5.frame.pkt.qpn,
          conf_msn: r5.frame.pkt.msn,
          cum_psn: r5.frame.pkt.psn,
          high_psn: r5.frame.pkt.offset[PSN_W-1:0],  // ACK header bytes 13 to 15
          sack: r5.frame.sack
      };

  // HEADER STORE
  // A header goes straight to the output FIFO while the RAM holds none, so it
  // leaves with the counter pulse as an RX_ACK event does. A backlog waits in
  // the RAM and is read ahead into the output FIFO, one header a cycle.
  logic [$clog2(HDR_DEPTH+3)-1:0] hdr_count;

  nv_ram_queue #(
      .DEPTH        (HDR_DEPTH),
      .WIDTH        ($bits(nv_rx_pkt_t)),
      .HEAD_DEPTH   (2),
      .REFILL_ON_POP(1'b1)
  ) u_hdr_store (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(pkt_push),
      .push_data (r5.frame.pkt),
      .head_valid(pkt_valid),
      .head_pop  (pkt_valid && pkt_ready),
      .head_data (pkt),
      .count     (hdr_count)
  );

  nv_fifo #(
      .T    (ack_t),
      .DEPTH(ACK_DEPTH)
  ) u_ack_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ack_push),
      .in_ready (ack_in_ready),
      .in_data  (ack_in),
      .out_valid(ack_ev_valid),
      .out_ready(ack_ev_ready),
      .out_data (ack_out),
      .count    (ack_count)
  );

  always_comb begin
    ack_ev                      = '0;
    ack_ev.kind                 = EV_RX_ACK;
    ack_ev.qpn                  = ack_out.qpn;
    ack_ev.body.rx_ack.conf_msn = ack_out.conf_msn;
    ack_ev.body.rx_ack.cum_psn  = ack_out.cum_psn;
    ack_ev.body.rx_ack.high_psn = ack_out.high_psn;
    ack_ev.body.rx_ack.sack     = ack_out.sack;
  end

  // ROOM ACCOUNTING
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_used <= '0;
      hdr_used  <= '0;
      ack_used  <= '0;
    end else begin
      room_used <= room_used
                   + (reserve ? ROOM_W'(cur.post.res_beats) : '0)
                   - (release_res ? ROOM_W'(r5.frame.res_beats) : '0)
                   - ROOM_W'(rd_free);
      hdr_used  <= hdr_used
                   + HCW'(reserve && cur.post.res_hdr)
                   - HCW'(release_res && r5.frame.res_hdr)
                   - HCW'(pkt_valid && pkt_ready);
      ack_used  <= ack_used
                   + ACW'(reserve && cur.post.res_ack)
                   - ACW'(release_res && r5.frame.res_ack)
                   - ACW'(ack_ev_valid && ack_ev_ready);
    end
  end

  // COUNTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_inc <= '0;
    end else begin
      cnt_inc <= '0;
      if (verdict) begin
        unique case (r5.drop)
          DROP_FIFO_FULL:  cnt_inc[CNT_RX_FIFO_FULL] <= 1'b1;
          DROP_BAD_FLAG:   cnt_inc[CNT_RX_BAD_FLAG] <= 1'b1;
          DROP_MALFORMED:  cnt_inc[CNT_RX_MALFORMED] <= 1'b1;
          DROP_UNKNOWN_QP: cnt_inc[CNT_RX_UNKNOWN_QP] <= 1'b1;
          default: begin
            if (cred_rsp_ok) begin
              cnt_inc[CNT_RX_FRAMES] <= 1'b1;
            end else begin
              cnt_inc[CNT_RX_NO_CREDIT] <= 1'b1;
            end
          end
        endcase
      end
    end
  end

`ifndef SYNTHESIS
  a_rx_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_tvalid && !rx_tready |=> rx_tvalid && $stable(
      {rx_tdata, rx_tkeep, rx_tlast, rx_tuser}
  ));
  a_rx_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n) take && !rx_tlast |-> (rx_tkeep == '1));
  a_rx_keep_run :
  assert property (@(posedge clk) disable iff (!rst_n)
    take && rx_tlast |-> ((rx_tkeep & (rx_tkeep + 1'b1)) == '0));
  a_cred_rsp :
  assert property (@(posedge clk) disable iff (!rst_n)
    cred_rsp_valid == (verdict && (r5.drop == DROP_NONE)));
  a_cred_req_two_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) cred_req_valid |=> ##1 cred_rsp_valid);
  a_qps_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    qps_rd_valid |-> (32'(qps_rd_qpn) < CFG.num_qp));
  a_room :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(room_used) <= FIFO_DEPTH);
  a_hdr_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(hdr_used) <= HDR_DEPTH && 32'(hdr_used) >= 32'(hdr_count));
  a_ack_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(ack_used) <= ACK_DEPTH && ack_used >= ack_count);
  a_ack_push :
  assert property (@(posedge clk) disable iff (!rst_n) ack_push |-> ack_in_ready);
  a_accept_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept |-> r5.frame.res_ack != r5.frame.res_hdr);
  a_one_count :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cnt_inc));
  a_ack_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ack_ev_valid && !ack_ev_ready |=> ack_ev_valid && $stable(
      ack_ev
  ));
  a_pkt_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    pkt_valid && !pkt_ready |=> pkt_valid && $stable(
      pkt
  ));
  a_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_valid && !beat_ready |=> beat_valid && $stable(
      beat
  ));
`endif

endmodule
