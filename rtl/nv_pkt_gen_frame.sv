// Framer: packet order, staging reads, headers and the transmit stream
module nv_pkt_gen_frame
  import nv_pkg::*;
  import nv_pkt_gen_pkg::*;
#(
    parameter nv_cfg_t CFG = NV_CFG_DEFAULT,
    parameter type tmpl_wr_t = nv_tmpl_wr_t,
    localparam int unsigned NDATA = CFG.max_reads,
    localparam int unsigned NRETX = CFG.retx_slots,
    localparam int unsigned NID = NDATA + NRETX
) (
    input logic        clk,
    input logic        rst_n,
    // Only the addresses and the UDP port are used here. The MTU comes from GI_OPEN.
    /* verilator lint_off UNUSEDSIGNAL */
    input nv_csr_cfg_t csr,

    // Header templates
    input logic     tmpl_wr_valid,
    input tmpl_wr_t tmpl_wr,
    /* verilator lint_on UNUSEDSIGNAL */

    // ACK requests
    input  logic       ack_push_valid,
    output logic       ack_push_ready,
    input  nv_pg_ack_t ack_push,

    // Committed chunks and their read state
    input  logic                   commit_valid,
    input  nv_pg_chunk_t           commit,
    input  stg_addr_t              commit_line,
    input  logic         [NID-1:0] chunk_done,
    input  logic         [NID-1:0] chunk_err,
    input  logic         [NID-1:0] chunk_stop,
    output logic                   data_free,
    output read_id_t               data_free_id,
    output logic                   retx_free,
    output read_id_t               retx_free_id,
    output logic                   stream_held,
    output qpn_t                   stream_qpn,

    // New-data frame of held_qpn taken and not yet sent
    input  qpn_t held_qpn,
    output logic held_frame,

    // QP that stops now
    input logic stop_valid,
    input qpn_t stop_qpn,

    // Staging reads
    output logic                   stg_re,
    output stg_addr_t              stg_raddr,
    input  logic      [DATA_W-1:0] stg_rdata,

    // Transmit stream
    output logic              tx_tvalid,
    input  logic              tx_tready,
    output logic [DATA_W-1:0] tx_tdata,
    output logic [KEEP_W-1:0] tx_tkeep,
    output logic              tx_tlast,

    // Counter events
    output logic cnt_data,
    output logic cnt_retx,
    output logic cnt_ack,
    output logic cnt_not_ready
);

  localparam int unsigned QW = $clog2(CFG.num_qp);
  localparam int unsigned ACK_DEPTH = 8;
  localparam int unsigned HDR_W = 8 * ACK_FRAME_BYTES;
  localparam int unsigned AGE_READY = 2;

  // Header fields that follow the first beat of a packet
  typedef struct packed {
    nv_pg_kind_e kind;
    qpn_t        qpn;
    nv_opcode_e  opcode;
    psn_t        psn;
    msn_t        msn;
    len_t        offset;
    pkt_len_t    len;
    sack_t       sack;
  } hdr_fields_t;

  // Staging slot of one cycle
  typedef struct packed {
    logic                read;
    logic                emit;
    logic                first;
    logic                last;
    logic [LINE_LOG-1:0] rot;
    logic [LINE_LOG:0]   keep_bytes;
  } slot_cmd_t;

  logic       en;

  // ACK QUEUE
  logic       ack_valid;
  logic       ack_stop;
  logic       ack_live;
  nv_pg_ack_t ack_head;
  logic       ack_take;
  logic       ack_drop;
  logic       frame_drop;  // a taken frame dropped at the output
  nv_pg_pkt_t ack_pkt;

  // The queued request carries its QP.
  /* verilator lint_off PINCONNECTEMPTY */
  nv_pkt_gen_stopq #(
      .T    (nv_pg_ack_t),
      .DEPTH(ACK_DEPTH)
  ) u_ack_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (ack_push_valid),
      .in_ready  (ack_push_ready),
      .in_qpn    (ack_push.qpn),
      .in_data   (ack_push),
      .out_valid (ack_valid),
      .out_ready (ack_take || ack_drop),
      .out_data  (ack_head),
      .out_qpn   (),
      .out_stop  (ack_stop),
      .stop_valid(stop_valid),
      .stop_qpn  (stop_qpn)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign ack_live = ack_valid && !ack_stop;

  always_comb begin
    ack_pkt            = '0;
    ack_pkt.kind       = PK_ACK;
    ack_pkt.beats      = rel_line_t'(1);
    ack_pkt.last_bytes = (LINE_LOG + 1)'(ACK_FRAME_BYTES);
    ack_pkt.free_chunk = 1'b0;
    ack_pkt.qpn        = ack_head.qpn;
    ack_pkt.opcode     = OP_ACK;
    ack_pkt.psn        = ack_head.psn;
    ack_pkt.msn        = ack_head.msn;
    ack_pkt.sack       = ack_head.sack;
    ack_pkt.offset     = len_t'(ack_head.high);  // ACK header bytes 12 to 15
  end

  // NEW-DATA CHUNKS IN ISSUE ORDER
  logic              desc_valid;
  nv_pg_desc_t       desc_head;
  logic              desc_pop;
  read_id_t          cursor_id;
  npkt_t             cursor_index;
  nv_pg_pkt_t        data_pkt;
  logic        [1:0] data_age;
  logic              data_ready;
  logic              data_take;
  logic              data_skip;
  logic              data_drop;
  logic              data_drop_last;
  logic              data_drop_free;
  nv_pg_desc_t       desc_in;

  assign desc_in.chunk     = commit;
  assign desc_in.line_base = commit_line;

  nv_pkt_gen_ramq #(
      .T    (nv_pg_desc_t),
      .DEPTH(NDATA)
  ) u_desc_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (commit_valid && !commit.retx),
      .in_data  (desc_in),
      .out_valid(desc_valid),
      .out_ready(desc_pop),
      .out_data (desc_head)
  );

  nv_pkt_gen_setup u_data_setup (
      .clk  (clk),
      .desc (desc_head),
      .index(cursor_index),
      .pkt  (data_pkt)
  );

  // RESEND CHUNKS IN ISSUE ORDER
  logic              retx_valid;
  nv_pg_desc_t       retx_head;
  read_id_t          retx_cursor;
  logic              retx_pop;
  nv_pg_pkt_t        retx_pkt;
  logic        [1:0] retx_age;
  logic              retx_ready;
  logic              retx_take;
  logic              retx_skip;
  logic              retx_drop;
  logic              retx_done;
  logic              retx_err;
  logic              retx_stop;
  logic              data_done;
  logic              data_err;
  logic              data_stop;

  nv_pkt_gen_ramq #(
      .T    (nv_pg_desc_t),
      .DEPTH(NID)
  ) u_retx_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (commit_valid && commit.retx),
      .in_data  (desc_in),
      .out_valid(retx_valid),
      .out_ready(retx_pop),
      .out_data (retx_head)
  );

  nv_pkt_gen_setup u_retx_setup (
      .clk  (clk),
      .desc (retx_head),
      .index('0),
      .pkt  (retx_pkt)
  );

  // EMITTER
  logic                      em_active;
  logic                      em_load;
  rel_line_t                 em_beat;
  // The load flag of the packet is copied into em_load, which the load slot clears.
  /* verilator lint_off UNUSEDSIGNAL */
  nv_pg_pkt_t                em;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [REL_LINE_W:0] rel;
  logic                      f0_read;
  logic                      f0_emit;
  logic                      f0_first;
  logic                      f0_last;
  logic                      boundary;
  logic                      em_frees_data;
  logic                      em_frees_retx;
  logic                      em_holds_data_free;
  logic                      em_holds_head;
  stg_addr_t                 line_sum;
  nv_pg_pkt_t                next_pkt;

  assign rel      = em_load ? ((REL_LINE_W + 1)'(em.first_slot) - 1'b1)
                            : ((REL_LINE_W + 1)'(em.first_slot) + (REL_LINE_W + 1)'(em_beat));
  assign f0_emit = em_active && !em_load;
  assign f0_read  = em_active && (em_load || (em.has_payload &&
      (rel >= (REL_LINE_W + 1)'(em.first_line)) && (rel <= (REL_LINE_W + 1)'(em.last_line))));
  assign f0_first = f0_emit && (em_beat == '0);
  assign f0_last = f0_emit && (em_beat == em.beats - 1'b1);
  assign boundary = !em_active || f0_last;

  assign line_sum = em.line_base + stg_addr_t'(rel);

  // Candidates are valid once their setup inputs have been steady for two cycles. The cursors
  // copy the head IDs a cycle late, so they are used only from the second cycle of a head.
  always_comb begin
    data_done = 1'b0;
    data_err  = 1'b0;
    data_stop = 1'b0;
    retx_done = 1'b0;
    retx_err  = 1'b0;
    retx_stop = 1'b0;
    for (int idx = 0; idx < NID; idx++) begin
      if (cursor_id == read_id_t'(idx)) begin
        data_done = chunk_done[idx];
        data_err  = chunk_err[idx];
        data_stop = chunk_stop[idx];
      end
      if (retx_cursor == read_id_t'(idx)) begin
        retx_done = chunk_done[idx];
        retx_err  = chunk_err[idx];
        retx_stop = chunk_stop[idx];
      end
    end
  end

  assign ack_take = en && boundary && ack_live;
  assign retx_ready = retx_valid && (retx_age == 2'(AGE_READY)) && retx_done && !retx_err &&
      !retx_stop;
  assign data_ready = desc_valid && (data_age == 2'(AGE_READY)) && data_done && !data_err &&
      !data_stop;
  assign retx_take = en && boundary && !ack_live && retx_ready;
  assign data_take = en && boundary && !ack_live && !retx_ready && data_ready;
  assign next_pkt = ack_live ? ack_pkt : (retx_ready ? retx_pkt : data_pkt);

  assign em_frees_data = en && f0_last && em.free_chunk && (em.kind == PK_DATA);
  assign em_frees_retx = en && f0_last && em.free_chunk && (em.kind == PK_RETX);
  assign em_holds_data_free = em_active && em.free_chunk && (em.kind == PK_DATA);

  // A chunk with a read error leaves staging unsent, in its turn.
  assign data_skip = desc_valid && (data_age != '0) && data_done && data_err && !em_holds_data_free;
  assign retx_skip = retx_valid && (retx_age != '0) && retx_done && retx_err && !em_frees_retx;

  // STOPPED QPS
  // Packets of a stopped QP leave their queues unsent, one a cycle, each counted once. A frame
  // already taken is dropped at the output instead, which goes first. A data chunk is given up
  // only once the emitter holds none of its packets and frees no other chunk.
  assign em_holds_head = em_active && (em.kind == PK_DATA) && (em.free_chunk || (em.id == cursor_id));
  assign ack_drop = ack_valid && ack_stop && !frame_drop;
  assign retx_drop = retx_valid && (retx_age != '0) && retx_done && !retx_err && retx_stop &&
      !em_frees_retx && !frame_drop && !ack_drop;
  assign data_drop_last = (cursor_index == desc_head.chunk.npkts - 1'b1);
  assign data_drop = desc_valid && (data_age != '0) && data_done && !data_err && data_stop &&
      !(data_drop_last && em_holds_head) && !frame_drop && !ack_drop && !retx_drop;
  assign data_drop_free = data_drop && data_drop_last;
  assign cnt_not_ready = frame_drop || ack_drop || retx_drop || data_drop;

  assign desc_pop = data_skip || (data_take && data_pkt.free_chunk) || data_drop_free;
  assign retx_pop = retx_skip || retx_take || retx_drop;
  assign data_free = em_frees_data || data_skip || data_drop_free;
  assign data_free_id = (data_skip || data_drop_free) ? cursor_id : em.id;
  assign retx_free = em_frees_retx || retx_skip || retx_drop;
  assign retx_free_id = (retx_skip || retx_drop) ? retx_cursor : em.id;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      em_active    <= 1'b0;
      em_load      <= 1'b0;
      em_beat      <= '0;
      cursor_index <= '0;
      data_age     <= '0;
      retx_age     <= '0;
    end else begin
      if (en && em_active) begin
        if (em_load) begin
          em_load <= 1'b0;
        end else begin
          em_beat <= em_beat + 1'b1;
        end
        if (f0_last) begin
          em_active <= 1'b0;
        end
      end
      if (ack_take || retx_take || data_take) begin
        em_active <= 1'b1;
        em_load   <= next_pkt.load;
        em_beat   <= '0;
      end

      if (desc_pop) begin
        cursor_index <= '0;
      end else if (data_take || data_drop) begin
        cursor_index <= cursor_index + 1'b1;
      end

      if (!desc_valid || desc_pop || data_take) begin
        data_age <= '0;
      end else if (data_age != 2'(AGE_READY)) begin
        data_age <= data_age + 1'b1;
      end
      if (!retx_valid || retx_pop) begin
        retx_age <= '0;
      end else if (retx_age != 2'(AGE_READY)) begin
        retx_age <= retx_age + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    cursor_id   <= desc_head.chunk.id;
    retx_cursor <= retx_head.chunk.id;
    if (ack_take || retx_take || data_take) begin
      em <= next_pkt;
    end
  end

  // F0 TO F1
  logic        tmpl_re;
  nv_pg_tmpl_t tmpl_rdata;
  logic        f1_valid;
  slot_cmd_t   f1;
  hdr_fields_t f1_hdr;
  slot_cmd_t   f0_cmd;
  hdr_fields_t f0_hdr;

  assign f0_cmd.read       = f0_read;
  assign f0_cmd.emit       = f0_emit;
  assign f0_cmd.first      = f0_first;
  assign f0_cmd.last       = f0_last;
  assign f0_cmd.rot        = em.rot;
  assign f0_cmd.keep_bytes = f0_last ? em.last_bytes : (LINE_LOG + 1)'(LINE_BYTES);
  assign f0_hdr.kind       = em.kind;
  assign f0_hdr.qpn        = em.qpn;
  assign f0_hdr.opcode     = em.opcode;
  assign f0_hdr.psn        = em.psn;
  assign f0_hdr.msn        = em.msn;
  assign f0_hdr.offset     = em.offset;
  assign f0_hdr.len        = em.len;
  assign f0_hdr.sack       = em.sack;

  assign stg_re            = en && f0_read;
  assign stg_raddr         = line_sum;
  assign tmpl_re           = en && f0_first;

  nv_ram_1r1w #(
      .DEPTH(CFG.num_qp),
      .WIDTH($bits(nv_pg_tmpl_t))
  ) u_tmpl (
      .clk  (clk),
      .we   (tmpl_wr_valid),
      .waddr(tmpl_wr.qpn[QW-1:0]),
      .wdata({tmpl_wr.peer_qpn, tmpl_wr.peer_ip}),
      .re   (tmpl_re),
      .raddr(em.qpn[QW-1:0]),
      .rdata(tmpl_rdata)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f1_valid <= 1'b0;
    end else if (en) begin
      f1_valid <= em_active;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      f1     <= f0_cmd;
      f1_hdr <= f0_hdr;
    end
  end

  // F1: ROTATE AND CHECKSUM SUM
  logic [DATA_W-1:0] rotated;
  logic [      15:0] ip_total;
  logic [      19:0] f1_sum;

  nv_pkt_gen_rotate u_rotate (
      .clk     (clk),
      .en      (en),
      .in_data (f1.read ? stg_rdata : '0),
      .in_rot  (f1.rot),
      .out_data(rotated)
  );

  assign ip_total = (f1_hdr.kind == PK_ACK) ?
      16'(IP_HDR_BYTES + UDP_HDR_BYTES + ACK_HDR_BYTES) :
      16'(IP_HDR_BYTES + UDP_HDR_BYTES + DATA_HDR_BYTES) + 16'(f1_hdr.len);
  // Constant words: version and IHL, flags with DF, TTL 64 and protocol 17
  assign f1_sum = 20'h0_4500 + 20'h0_4000 + 20'h0_4011 + 20'(ip_total) + 20'(csr.local_ip[31:16]) + 20'(csr.local_ip[15:0]) +
      20'(tmpl_rdata.peer_ip[31:16]) + 20'(tmpl_rdata.peer_ip[15:0]);

  // F2: CHECKSUM FOLD
  logic               f2_valid;
  slot_cmd_t          f2;
  hdr_fields_t        f2_hdr;
  nv_pg_tmpl_t        f2_tmpl;
  logic        [19:0] f2_sum;
  logic        [16:0] fold_once;
  logic        [15:0] fold_twice;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f2_valid <= 1'b0;
    end else if (en) begin
      f2_valid <= f1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      f2      <= f1;
      f2_hdr  <= f1_hdr;
      f2_tmpl <= tmpl_rdata;
      f2_sum  <= f1_sum;
    end
  end

  assign fold_once  = 17'(f2_sum[15:0]) + 17'(f2_sum[19:16]);
  assign fold_twice = fold_once[15:0] + 16'(fold_once[16]);

  // F3: MERGE AND HEADER
  logic                     f3_valid;
  // The read flag of a slot is spent at F1.
  /* verilator lint_off UNUSEDSIGNAL */
  slot_cmd_t                f3;
  /* verilator lint_on UNUSEDSIGNAL */
  hdr_fields_t              f3_hdr;
  nv_pg_tmpl_t              f3_tmpl;
  logic        [      15:0] f3_checksum;
  logic        [DATA_W-1:0] previous;
  logic        [ HDR_W-1:0] header;
  logic        [DATA_W-1:0] merged;
  logic        [KEEP_W-1:0] keep;
  int                       header_bytes;
  nv_pg_beat_t              out_in;
  logic                     out_push;
  logic                     pkt_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f3_valid <= 1'b0;
    end else if (en) begin
      f3_valid <= f2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      f3          <= f2;
      f3_hdr      <= f2_hdr;
      f3_tmpl     <= f2_tmpl;
      f3_checksum <= ~fold_twice;
    end
    if (en && f3_valid) begin
      previous <= rotated;
    end
  end

  // Frame bytes 0 to 65, byte n at [8n+7:8n]
  always_comb begin
    logic [15:0] ip_len;
    logic [15:0] udp_len;
    logic [15:0] src_port;
    header = '0;
    ip_len   = (f3_hdr.kind == PK_ACK) ? 16'(IP_HDR_BYTES + UDP_HDR_BYTES + ACK_HDR_BYTES) :
        16'(IP_HDR_BYTES + UDP_HDR_BYTES + DATA_HDR_BYTES) + 16'(f3_hdr.len);
    udp_len = ip_len - 16'(IP_HDR_BYTES);
    src_port = 16'hC000 + 16'(f3_hdr.qpn);
    for (int i = 0; i < 6; i++) begin
      header[8*i+:8]     = csr.gw_mac[8*(5-i)+:8];
      header[8*(6+i)+:8] = csr.local_mac[8*(5-i)+:8];
    end
    header[8*12+:8] = ETH_TYPE_IPV4[15:8];
    header[8*13+:8] = ETH_TYPE_IPV4[7:0];
    header[8*14+:8] = 8'h45;
    header[8*16+:8] = ip_len[15:8];
    header[8*17+:8] = ip_len[7:0];
    header[8*20+:8] = 8'h40;
    header[8*22+:8] = 8'd64;
    header[8*23+:8] = IP_PROTO_UDP;
    header[8*24+:8] = f3_checksum[15:8];
    header[8*25+:8] = f3_checksum[7:0];
    for (int i = 0; i < 4; i++) begin
      header[8*(26+i)+:8] = csr.local_ip[8*(3-i)+:8];
      header[8*(30+i)+:8] = f3_tmpl.peer_ip[8*(3-i)+:8];
    end
    header[8*34+:8] = src_port[15:8];
    header[8*35+:8] = src_port[7:0];
    header[8*36+:8] = csr.udp_port[15:8];
    header[8*37+:8] = csr.udp_port[7:0];
    header[8*38+:8] = udp_len[15:8];
    header[8*39+:8] = udp_len[7:0];
    header[8*42+:8] = f3_hdr.opcode;
    for (int i = 0; i < 3; i++) begin
      header[8*(43+i)+:8] = f3_tmpl.peer_qpn[8*(2-i)+:8];
      header[8*(47+i)+:8] = f3_hdr.psn[8*(2-i)+:8];
    end
    header[8*50+:8] = f3_hdr.msn[15:8];
    header[8*51+:8] = f3_hdr.msn[7:0];
    for (int i = 0; i < 4; i++) begin
      header[8*(54+i)+:8] = f3_hdr.offset[8*(3-i)+:8];
    end
    if (f3_hdr.kind == PK_ACK) begin
      for (int i = 0; i < 8; i++) begin
        header[8*(58+i)+:8] = f3_hdr.sack[8*(7-i)+:8];
      end
    end
  end

  assign header_bytes = (f3_hdr.kind == PK_ACK) ? ACK_FRAME_BYTES : DATA_HDR_END;

  always_comb begin
    for (int b = 0; b < KEEP_W; b++) begin
      logic [7:0] payload;
      payload = ((b + int'(f3.rot)) < LINE_BYTES) ? previous[8*b+:8] : rotated[8*b+:8];
      keep[b] = (b < int'(f3.keep_bytes));
      merged[8*b+:8] = keep[b] ? payload : 8'h00;
    end
    for (int b = 0; b < ACK_FRAME_BYTES; b++) begin
      if (f3.first && (b < header_bytes)) begin
        merged[8*b+:8] = header[8*b+:8];
      end
    end
  end

  // OUTPUT
  assign out_in.data  = merged;
  assign out_in.keep  = keep;
  assign out_in.first = f3.first;
  assign out_in.last  = f3.last;
  assign out_in.kind  = f3_hdr.kind;
  assign out_push     = en && f3_valid && f3.emit;
  assign pkt_start    = ack_take || retx_take || data_take;

  nv_pkt_gen_out u_out (
      .clk        (clk),
      .rst_n      (rst_n),
      .start_valid(pkt_start),
      .start_qpn  (next_pkt.qpn),
      .start_kind (next_pkt.kind),
      .beat_valid (out_push),
      .beat_ready (en),
      .beat       (out_in),
      .stop_valid (stop_valid),
      .stop_qpn   (stop_qpn),
      .tx_tvalid  (tx_tvalid),
      .tx_tready  (tx_tready),
      .tx_tdata   (tx_tdata),
      .tx_tkeep   (tx_tkeep),
      .tx_tlast   (tx_tlast),
      .stream_held(stream_held),
      .stream_qpn (stream_qpn),
      .held_qpn   (held_qpn),
      .held_frame (held_frame),
      .frame_drop (frame_drop),
      .cnt_data   (cnt_data),
      .cnt_retx   (cnt_retx),
      .cnt_ack    (cnt_ack)
  );

`ifndef SYNTHESIS
  a_tkeep_run :
  assert property (@(posedge clk) disable iff (!rst_n)
    tx_tvalid |-> ((tx_tkeep & (tx_tkeep + 1'b1)) == '0) && tx_tkeep[0]);
  a_tkeep_full :
  assert property (@(posedge clk) disable iff (!rst_n) tx_tvalid && !tx_tlast |-> (tx_tkeep == '1));
  a_single_free :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {em_frees_data, data_skip, data_drop_free}
  ) && $onehot0(
      {em_frees_retx, retx_skip, retx_drop}
  ));
  a_single_drop :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {frame_drop, ack_drop, retx_drop, data_drop}
  ));
  a_resend_one_packet :
  assert property (@(posedge clk) disable iff (!rst_n) retx_valid |-> (retx_head.chunk.npkts == npkt_t'(1)));
  a_skip_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) data_skip |-> !em_holds_data_free);
  a_header_bytes :
  assert property (@(posedge clk) DATA_HDR_END <= ACK_FRAME_BYTES);
  a_held_emitter :
  assert property (@(posedge clk) disable iff (!rst_n)
    em_active && (em.kind == PK_DATA) && (em.qpn == held_qpn) |-> held_frame);
  a_beats_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    em_active |-> (em.beats != '0) && (32'(em.beats) <= CHUNK_LINES_MAX));
`endif

endmodule
