// Work-entry reads, beat buffer and unpacking into the SQ and RQ caches
module nv_host_fetch
  import nv_pkg::*;
  import nv_host_pkg::*;
#(
    parameter nv_cfg_t CFG = NV_CFG_DEFAULT,
    parameter type a_t = nv_axi_a_t,
    parameter type r_t = nv_axi_r_t,
    parameter type ev_t = nv_event_t,
    parameter type sq_fill_t = nv_sq_fill_t,
    parameter type rq_fill_t = nv_rq_fill_t,
    parameter type burst_t = nv_fetch_burst_t,
    parameter type wrid_fill_t = nv_wrid_fill_t
) (
    input logic clk,
    input logic rst_n,

    // Admission from the QP pipeline
    output logic   credit,
    input  logic   admit,
    input  logic   burst_valid,
    input  burst_t burst,
    input  logic   burst_refund,

    // Read channels
    output logic ar_valid,
    input  logic ar_ready,
    output a_t   ar,
    input  logic r_valid,
    output logic r_ready,
    input  r_t   r,

    // QP ready lookup, answered one cycle later
    output logic rd_valid,
    output qpn_t rd_qpn,
    input  logic rd_ready,

    // Read error to the QP pipeline
    output logic err_valid,
    input  logic err_ready,
    output qpn_t err_qpn,
    input  logic err_done,

    // Cache fills and send events
    output logic     sq_fill_valid,
    output sq_fill_t sq_fill,
    output logic     rq_fill_valid,
    output rq_fill_t rq_fill,
    output logic     ev_valid,
    input  logic     ev_ready,
    output ev_t      ev,

    // wr_id store of the completion writer
    output qpn_t       wrid_probe_qpn,
    output logic       wrid_probe_rq,
    input  logic       wrid_hold,        // a completion of this queue still needs the old slot
    output logic       wrid_fill_valid,
    output wrid_fill_t wrid_fill,

    // Fence for a drain
    input  logic fence_req,
    output logic fence_done,

    output logic cnt_axi_error
);

  localparam int unsigned MAX_BEATS = CFG.wqe_slots / 2 + 1;
  localparam int unsigned BEAT_AW = $clog2(FETCH_BEATS);
  localparam int unsigned BEAT_CW = $clog2(FETCH_BEATS + 1);
  localparam int unsigned BURST_CW = $clog2(FETCH_BURSTS + 1);
  localparam int unsigned SEQ_W = BURST_CW + 1;
  localparam int unsigned AR_DEPTH = 2;
  localparam int unsigned AR_CW = $clog2(AR_DEPTH + 1);
  localparam int unsigned ENTRY_BYTES = 1 << WQE_LOG;

  typedef struct packed {
    qpn_t           qpn;
    logic           is_rq;
    idx_t           first;
    burst_entries_t entries;
    burst_beats_t   beats;
  } meta_t;

  typedef struct packed {
    logic         err;
    logic         last;
    nv_wqe_body_t upper;
    nv_wqe_body_t lower;
  } beat_t;

  localparam int unsigned BEAT_W = $bits(beat_t);

  // CREDITS
  logic [ BEAT_CW-1:0] beat_free;
  logic [BURST_CW-1:0] burst_free;
  logic [   AR_CW-1:0] ar_free;
  logic                beat_read;
  logic                burst_retire;
  logic                ar_fire;

  assign credit  = (beat_free >= BEAT_CW'(MAX_BEATS)) && (burst_free != '0) && (ar_free != '0);
  assign ar_fire = ar_valid && ar_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_free  <= BEAT_CW'(FETCH_BEATS);
      burst_free <= BURST_CW'(FETCH_BURSTS);
      ar_free    <= AR_CW'(AR_DEPTH);
    end else begin
      beat_free <= beat_free
                 - (admit ? BEAT_CW'(MAX_BEATS) : '0)
                 + (burst_valid ? BEAT_CW'(MAX_BEATS) - BEAT_CW'(burst.beats) : '0)
                 + (burst_refund ? BEAT_CW'(MAX_BEATS) : '0)
                 + BEAT_CW'(beat_read);
      burst_free <= burst_free - BURST_CW'(admit) + BURST_CW'(burst_refund)
                  + BURST_CW'(burst_retire);
      ar_free <= ar_free - AR_CW'(admit) + AR_CW'(burst_refund) + AR_CW'(ar_fire);
    end
  end

  // READ ADDRESSES
  a_t               ar_in;
  logic             ar_in_ready;
  // Room is tracked by the read-address credit, so the level is not read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [AR_CW-1:0] ar_count;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    ar_in      = '0;
    ar_in.id   = AXI_ID_WQE_FETCH;
    ar_in.addr = burst.addr;
    ar_in.len  = 8'(burst.beats) - 8'd1;
  end

  nv_fifo #(
      .T    (a_t),
      .DEPTH(AR_DEPTH)
  ) u_ar (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (burst_valid),
      .in_ready (ar_in_ready),
      .in_data  (ar_in),
      .out_valid(ar_valid),
      .out_ready(ar_ready),
      .out_data (ar),
      .count    (ar_count)
  );

  // BURST ORDER
  logic                               meta_valid;
  logic                               meta_pop;
  meta_t                              meta_in;
  meta_t                              meta;
  logic                               meta_in_ready;
  // Room is tracked by the burst credit, so the level is not read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [$clog2(FETCH_BURSTS+2)-1:0] meta_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign meta_in = '{
          qpn: burst.qpn,
          is_rq: burst.is_rq,
          first: burst.first,
          entries: burst.entries,
          beats: burst.beats
      };

  nv_ram_fifo #(
      .T    (meta_t),
      .DEPTH(FETCH_BURSTS)
  ) u_meta (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (burst_valid),
      .in_ready (meta_in_ready),
      .in_data  (meta_in),
      .out_valid(meta_valid),
      .out_ready(meta_pop),
      .out_data (meta),
      .count    (meta_count)
  );

  // BEAT BUFFER
  // Read data is always taken: every beat had its room reserved at admission.
  logic  [BEAT_AW-1:0] beat_wp;
  logic  [BEAT_AW-1:0] beat_rp;
  logic  [BEAT_CW-1:0] beats_stored;
  beat_t               beat_in;
  logic  [ BEAT_W-1:0] beat_rdata;
  beat_t               beat_out;

  assign r_ready = 1'b1;

  always_comb begin
    beat_in              = '0;
    beat_in.err          = (r.resp != AXI_OKAY);
    beat_in.last         = r.last;
    beat_in.lower.wr_id  = r.data[0+:64];
    beat_in.lower.addr   = r.data[8*8+:ADDR_W];
    beat_in.lower.length = r.data[16*8+:LEN_W];
    beat_in.upper.wr_id  = r.data[ENTRY_BYTES*8+:64];
    beat_in.upper.addr   = r.data[(ENTRY_BYTES+8)*8+:ADDR_W];
    beat_in.upper.length = r.data[(ENTRY_BYTES+16)*8+:LEN_W];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_wp      <= '0;
      beat_rp      <= '0;
      beats_stored <= '0;
    end else begin
      if (r_valid) begin
        beat_wp <= (beat_wp == BEAT_AW'(FETCH_BEATS - 1)) ? '0 : beat_wp + 1'b1;
      end
      if (beat_read) begin
        beat_rp <= (beat_rp == BEAT_AW'(FETCH_BEATS - 1)) ? '0 : beat_rp + 1'b1;
      end
      beats_stored <= beats_stored + BEAT_CW'(r_valid) - BEAT_CW'(beat_read);
    end
  end

  nv_ram_1r1w #(
      .DEPTH(FETCH_BEATS),
      .WIDTH(BEAT_W)
  ) u_beats (
      .clk  (clk),
      .we   (r_valid),
      .waddr(beat_wp),
      .wdata(beat_in),
      .re   (beat_read),
      .raddr(beat_rp),
      .rdata(beat_rdata)
  );

  assign beat_out = beat_t'(beat_rdata);

  // UNPACKER STATE
  qpn_t           bst_qpn;
  logic           bst_is_rq;
  logic           bst_odd;  // first entry in the upper half of its line
  logic           bst_valid;
  logic           bst_chk;  // ready lookup in flight
  logic           bst_hold;  // QP matched the error hold at load
  logic           bst_drop;
  logic           bst_failed;
  logic           bst_first;  // next beat read is the first of the burst
  burst_beats_t   rd_left;
  burst_entries_t ent_left;
  idx_t           ent_idx;
  logic           bt_valid;
  logic           bt_half;
  logic           active;
  logic           drop;
  nv_wqe_body_t   entry;
  logic           step;
  logic           beat_end;
  logic           burst_end;
  logic           load;
  logic           released;  // entry shown to the event port before a hold came up
  logic           held;

  // ERROR HOLD
  // The failing QP is dropped here until the pipeline has marked it draining, because the
  // ready lookup only shows that from the cycle after the write.
  typedef enum logic [1:0] {
    HOLD_IDLE,
    HOLD_REQ,
    HOLD_WAIT
  } hold_e;

  hold_e hold_state;
  qpn_t  hold_qpn;
  logic  raise;

  assign err_valid = (hold_state == HOLD_REQ);
  assign err_qpn   = hold_qpn;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_state <= HOLD_IDLE;
      hold_qpn   <= '0;
    end else begin
      unique case (hold_state)
        HOLD_REQ:  if (err_ready) hold_state <= HOLD_WAIT;
        HOLD_WAIT: if (err_done) hold_state <= HOLD_IDLE;
        default: begin
          if (raise) begin
            hold_state <= HOLD_REQ;
          end
        end
      endcase
      if (raise) begin
        hold_qpn <= bst_qpn;
      end
    end
  end

  // UNPACKER
  // An entry waits while a completion range of its queue is still being expanded, because
  // the refill of a slot would overwrite the wr_id that range has yet to look up. The hold is
  // looked at only before the entry is first shown, so a shown event stays valid.
  assign held = wrid_hold && !released;
  assign active = bst_valid && !bst_chk && bt_valid && !held;
  assign entry = bt_half ? beat_out.upper : beat_out.lower;
  assign drop = bst_drop || bst_failed || beat_out.err;
  assign raise = active && beat_out.err && !bst_failed && (hold_state == HOLD_IDLE);
  assign step = active && (beat_out.err && !bst_failed ? raise : (drop || bst_is_rq || ev_ready));
  assign beat_end = step && (bt_half || (ent_left == BURST_ENTRY_W'(1)));
  assign burst_end = step && (ent_left == BURST_ENTRY_W'(1));
  assign load = meta_valid && (!bst_valid || burst_end);
  assign meta_pop = load;
  assign beat_read = bst_valid && !burst_end && (rd_left != '0) && (beats_stored != '0) &&
                     (!bt_valid || beat_end);
  assign burst_retire = burst_end;
  assign rd_valid = load;
  assign rd_qpn = meta.qpn;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bst_qpn    <= '0;
      bst_is_rq  <= 1'b0;
      bst_odd    <= 1'b0;
      bst_valid  <= 1'b0;
      bst_chk    <= 1'b0;
      bst_hold   <= 1'b0;
      bst_drop   <= 1'b0;
      bst_failed <= 1'b0;
      bst_first  <= 1'b0;
      released   <= 1'b0;
      bt_valid   <= 1'b0;
      bt_half    <= 1'b0;
      rd_left    <= '0;
      ent_left   <= '0;
      ent_idx    <= '0;
    end else begin
      if (load) begin
        bst_qpn <= meta.qpn;
        bst_is_rq <= meta.is_rq;
        bst_odd <= meta.first[0];
        bst_valid <= 1'b1;
        bst_chk <= 1'b1;
        bst_hold   <= ((hold_state != HOLD_IDLE) && (hold_qpn == meta.qpn)) ||
                      (raise && (bst_qpn == meta.qpn));
        bst_failed <= 1'b0;
        bst_first <= 1'b1;
        rd_left <= meta.beats;
        ent_left <= meta.entries;
        ent_idx <= meta.first;
      end else if (burst_end) begin
        bst_valid <= 1'b0;
      end

      released <= active && !step;

      if (bst_chk) begin
        bst_chk  <= 1'b0;
        bst_drop <= !rd_ready || bst_hold;
      end

      // An error on the last entry of a burst must not mark the burst loaded with it
      if (raise && !load) begin
        bst_failed <= 1'b1;
      end

      if (beat_read) begin
        rd_left   <= rd_left - 1'b1;
        bst_first <= 1'b0;
        bt_half   <= bst_first && bst_odd;
      end else if (step) begin
        bt_half <= !bt_half;
      end

      if (beat_read) begin
        bt_valid <= 1'b1;
      end else if (beat_end) begin
        bt_valid <= 1'b0;
      end

      // A burst may be loaded in the cycle the previous one takes its last step
      if (!load && step) begin
        ent_left <= ent_left - 1'b1;
        ent_idx  <= ent_idx + 1'b1;
      end
    end
  end

  // OUTPUTS
  always_comb begin
    ev                      = '0;
    ev.kind                 = EV_SEND_WQE;
    ev.qpn                  = bst_qpn;
    ev.body.send_wqe.sq_idx = ent_idx;
    ev.body.send_wqe.length = entry.length;
  end

  assign ev_valid = active && !drop && !bst_is_rq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_fill_valid   <= 1'b0;
      rq_fill_valid   <= 1'b0;
      wrid_fill_valid <= 1'b0;
      cnt_axi_error   <= 1'b0;
    end else begin
      sq_fill_valid   <= step && !drop && !bst_is_rq;
      rq_fill_valid   <= step && !drop && bst_is_rq;
      wrid_fill_valid <= step && !drop;
      cnt_axi_error   <= raise;
    end
  end

  always_ff @(posedge clk) begin
    sq_fill.qpn    <= bst_qpn;
    sq_fill.slot   <= slot_t'(ent_idx);
    sq_fill.addr   <= entry.addr;
    sq_fill.length <= entry.length;
    rq_fill.qpn    <= bst_qpn;
    rq_fill.slot   <= slot_t'(ent_idx);
    rq_fill.rq_idx <= ent_idx;
    rq_fill.addr   <= entry.addr;
    rq_fill.length <= entry.length;
    wrid_fill.qpn    <= bst_qpn;
    wrid_fill.is_rq  <= bst_is_rq;
    wrid_fill.slot   <= slot_t'(ent_idx);
    wrid_fill.wr_id  <= entry.wr_id;
    wrid_fill.length <= entry.length;
  end

  assign wrid_probe_qpn = bst_qpn;
  assign wrid_probe_rq  = bst_is_rq;

  // FENCE
  // Done once every burst pushed up to the request has been unpacked and its events queued.
  logic [SEQ_W-1:0] issued;
  logic [SEQ_W-1:0] retired;
  logic [SEQ_W-1:0] fence_target;
  logic             fence_pending;

  assign fence_done = !fence_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued        <= '0;
      retired       <= '0;
      fence_target  <= '0;
      fence_pending <= 1'b0;
    end else begin
      issued  <= issued + SEQ_W'(burst_valid);
      retired <= retired + SEQ_W'(burst_retire);
      if (fence_req) begin
        fence_target  <= issued + SEQ_W'(burst_valid);
        fence_pending <= 1'b1;
      end else if (fence_pending && (retired == fence_target)) begin
        fence_pending <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  a_ar_room :
  assert property (@(posedge clk) disable iff (!rst_n) burst_valid |-> ar_in_ready);
  a_meta_room :
  assert property (@(posedge clk) disable iff (!rst_n) burst_valid |-> meta_in_ready);
  a_beat_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    r_valid |-> beats_stored < BEAT_CW'(FETCH_BEATS));
  a_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_free <= BEAT_CW'(FETCH_BEATS) && burst_free <= BURST_CW'(FETCH_BURSTS) &&
    ar_free <= AR_CW'(AR_DEPTH));
  a_admit_credit :
  assert property (@(posedge clk) disable iff (!rst_n) admit |-> credit);
  a_burst_size :
  assert property (@(posedge clk) disable iff (!rst_n)
    burst_valid |-> (burst.entries != '0) && (32'(burst.entries) <= CFG.wqe_slots) &&
    (burst.beats != '0) && (32'(burst.beats) <= MAX_BEATS));
  a_fetch_id :
  assert property (@(posedge clk) disable iff (!rst_n) r_valid |-> r.id == AXI_ID_WQE_FETCH);
  a_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    burst_end |-> beat_out.last && (rd_left == '0));
  a_ev_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ev_valid && !ev_ready |=> ev_valid && $stable(
      ev
  ));
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    ar_valid && !ar_ready |=> ar_valid && $stable(
      ar
  ));
  a_err_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    err_valid && !err_ready |=> err_valid && $stable(
      err_qpn
  ));
  a_fence_bound :
  assert property (@(posedge clk) disable iff (!rst_n) (issued - retired) <= SEQ_W'(FETCH_BURSTS));
`endif

endmodule
