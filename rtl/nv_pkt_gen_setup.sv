// Packet fields of one packet of a chunk, two stages after its chunk and index
module nv_pkt_gen_setup
  import nv_pkg::*;
  import nv_pkt_gen_pkg::*;
(
    input  logic        clk,
    input  nv_pg_desc_t desc,
    input  npkt_t       index,
    output nv_pg_pkt_t  pkt
);

  localparam int unsigned FRAME_W = PKT_LEN_W + 1;
  localparam int unsigned POS_W = PKT_LEN_W + 1;  // position in the chunk's lines, plus the header shift

  typedef logic [FRAME_W-1:0] frame_len_t;
  typedef logic [POS_W-1:0] pos_t;

  // STAGE 1
  len_t        index_bytes;
  nv_pg_desc_t c1_desc;
  npkt_t       c1_index;
  len_t        c1_offset;
  len_t        c1_rem;
  pos_t        c1_pos;
  psn_t        c1_psn;

  assign index_bytes = len_t'(index) << desc.chunk.mtu_log;

  always_ff @(posedge clk) begin
    c1_desc   <= desc;
    c1_index  <= index;
    c1_offset <= desc.chunk.offset + index_bytes;
    c1_rem    <= desc.chunk.msg_len - desc.chunk.offset - index_bytes;
    c1_pos    <= pos_t'(desc.chunk.align) + pos_t'(index_bytes);
    c1_psn    <= desc.chunk.psn + psn_t'(index);
  end

  // STAGE 2
  len_t                      mtu_bytes;
  logic                      over;
  pkt_len_t                  len;
  frame_len_t                frame_len;
  frame_len_t                frame_end;
  pos_t                      shifted;
  pos_t                      payload_end;
  logic       [LINE_LOG-1:0] last_low;
  logic                      first;
  logic                      last;
  nv_opcode_e                opcode;

  assign mtu_bytes   = len_t'(1) << c1_desc.chunk.mtu_log;
  assign over        = (c1_rem > mtu_bytes);
  assign len         = over ? pkt_len_t'(mtu_bytes) : pkt_len_t'(c1_rem);
  assign first       = (c1_offset == '0);
  assign last        = !over;
  assign frame_len   = frame_len_t'(DATA_HDR_END) + frame_len_t'(len);
  assign frame_end   = frame_len + frame_len_t'(LINE_BYTES - 1);
  // Payload byte 0 lands on frame byte 58, so staging byte pos + 70 lands on a line start.
  assign shifted     = c1_pos + pos_t'(LINE_BYTES - DATA_HDR_END);
  assign payload_end = c1_pos + pos_t'(len) - 1'b1;
  assign last_low    = frame_len[LINE_LOG-1:0] - 1'b1;

  always_comb begin
    if (first && last) begin
      opcode = OP_ONLY;
    end else if (first) begin
      opcode = OP_FIRST;
    end else if (last) begin
      opcode = OP_LAST;
    end else begin
      opcode = OP_MIDDLE;
    end
  end

  always_ff @(posedge clk) begin
    pkt.kind <= c1_desc.chunk.retx ? PK_RETX : PK_DATA;
    pkt.id <= c1_desc.chunk.id;
    pkt.free_chunk <= (c1_index == c1_desc.chunk.npkts - 1'b1);
    pkt.load <= (len != '0) && (shifted[LINE_LOG-1:0] < LINE_LOG'(LINE_BYTES - DATA_HDR_END));
    pkt.beats <= rel_line_t'(frame_end >> LINE_LOG);
    pkt.first_slot <= rel_line_t'(shifted >> LINE_LOG);
    pkt.has_payload <= (len != '0);
    pkt.first_line <= rel_line_t'(c1_pos >> LINE_LOG);
    pkt.last_line <= rel_line_t'(payload_end >> LINE_LOG);
    pkt.rot <= shifted[LINE_LOG-1:0];
    pkt.last_bytes <= {1'b0, last_low} + 1'b1;
    pkt.line_base <= c1_desc.line_base;
    pkt.qpn <= c1_desc.chunk.qpn;
    pkt.opcode <= opcode;
    pkt.psn <= c1_psn;
    pkt.msn <= c1_desc.chunk.msn;
    pkt.offset <= c1_offset;
    pkt.len <= len;
    pkt.sack <= '0;
  end

endmodule
