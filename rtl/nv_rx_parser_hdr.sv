// Receive header stages: tag and option alignment, wire-format checks, IPv4 checksum
module nv_rx_parser_hdr
  import nv_pkg::*;
#(
    parameter nv_cfg_t CFG = NV_CFG_DEFAULT,
    // Largest well-formed frame: two tags, 60-byte IPv4 header, 4 KB payload
    localparam int unsigned MAX_BEATS = (22 + 60 + 8 + 16 + 4096 + KEEP_W - 1) / KEEP_W,
    localparam int unsigned NEED_W = $clog2(MAX_BEATS + 1)
) (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] udp_port,

    // First beat of a frame at the port
    input logic              in_valid,
    input logic [DATA_W-1:0] in_data,

    // QP state lookup, in the cycle after the first beat
    output logic qps_rd_valid,
    output qpn_t qps_rd_qpn,

    // Header results, two cycles after the first beat
    output logic                    hdr_malformed,    // any wire-format check failed
    output logic                    hdr_is_ack,
    output logic                    hdr_is_data,
    output logic                    hdr_qpn_known,    // QPN below num_qp, lookup issued
    output nv_rx_pkt_t              hdr_pkt,          // an ACK's cum_psn in psn, conf_msn in msn
    output sack_t                   hdr_sack,
    output logic       [NEED_W-1:0] hdr_need_beats,   // frame FIFO beats, 0 without payload
    output logic       [      16:0] hdr_datagram_end  // frame bytes up to the IPv4 datagram end
);

  localparam int unsigned IPWIN = 92;  // IPv4 header, UDP and ACK header at most
  localparam int unsigned UWIN = 32;  // UDP and ACK header
  localparam int unsigned MAX_PAYLOAD = 4096;

  typedef logic [7:0] byte_t;

  function automatic logic is_tpid(input logic [15:0] value);
    return (value == ETH_TYPE_VLAN) || (value == ETH_TYPE_QINQ);
  endfunction

  // STAGE 0: tags and IPv4 alignment
  byte_t        in_byte    [KEEP_W];
  logic  [15:0] type_a;
  logic  [15:0] type_b;
  logic  [15:0] type_c;
  logic         one_tag;
  logic         two_tags;
  logic  [ 4:0] l2_len;
  logic         ip_type_ok;
  byte_t        ip_win     [ IPWIN];

  for (genvar n = 0; n < KEEP_W; n++) begin : g_in_byte
    assign in_byte[n] = in_data[8*n+:8];
  end

  assign type_a     = {in_byte[12], in_byte[13]};
  assign type_b     = {in_byte[16], in_byte[17]};
  assign type_c     = {in_byte[20], in_byte[21]};
  assign one_tag    = is_tpid(type_a);
  assign two_tags   = one_tag && is_tpid(type_b);
  assign l2_len     = two_tags ? 5'd22 : one_tag ? 5'd18 : 5'd14;
  assign ip_type_ok = (two_tags ? type_c : one_tag ? type_b : type_a) == ETH_TYPE_IPV4;

  always_comb begin
    for (int k = 0; k < IPWIN; k++) begin
      ip_win[k] = two_tags ? in_byte[22+k] : one_tag ? in_byte[18+k] : in_byte[14+k];
    end
  end

  // STAGE 1 REGISTERS
  logic        r1_valid;
  logic  [4:0] r1_l2_len;
  logic        r1_type_ok;
  byte_t       r1_ip      [IPWIN];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid <= 1'b0;
    end else begin
      r1_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      r1_l2_len  <= l2_len;
      r1_type_ok <= ip_type_ok;
      r1_ip      <= ip_win;
    end
  end

  // STAGE 1: option alignment and checks
  logic  [       3:0] ihl;
  logic  [       5:0] ihl_bytes;
  logic  [      15:0] total_len;
  byte_t              udp                                                              [UWIN];
  logic  [      15:0] udp_len;
  logic  [      16:0] udp_expect;  // total length minus the IPv4 header, borrow on top
  logic  [       7:0] opcode;
  logic               op_data;
  logic               op_ack;
  logic  [      23:0] dest_qpn;
  logic               ip_ok;
  logic               udp_ok;
  logic               len_ok;
  logic               has_payload;
  logic  [       9:0] beats_round;
  logic  [NEED_W-1:0] need;
  logic  [      15:0] word                                                             [  30];
  logic  [      18:0] part                                                             [   4];

  assign ihl       = r1_ip[0][3:0];
  assign ihl_bytes = {ihl, 2'b00};
  assign total_len = {r1_ip[2], r1_ip[3]};

  // The options are skipped by an 11-way byte mux.
  always_comb begin
    for (int k = 0; k < UWIN; k++) begin
      udp[k] = r1_ip[20+k];
    end
    for (int h = 6; h <= 15; h++) begin
      if (32'(ihl) == h) begin
        for (int k = 0; k < UWIN; k++) begin
          udp[k] = r1_ip[4*h+k];
        end
      end
    end
  end

  assign udp_len = {udp[4], udp[5]};
  assign udp_expect = {1'b0, total_len} - {11'd0, ihl_bytes};
  assign opcode = udp[8];
  assign op_data = (opcode >= OP_FIRST) && (opcode <= OP_ONLY);
  assign op_ack = (opcode == OP_ACK);
  assign dest_qpn = {udp[9], udp[10], udp[11]};

  assign ip_ok = r1_type_ok && (r1_ip[0][7:4] == 4'd4) && (ihl >= 4'd5)
                 && (({r1_ip[6], r1_ip[7]} & 16'h3FFF) == 16'd0) && (r1_ip[9] == IP_PROTO_UDP);
  assign udp_ok = ({udp[2], udp[3]} == udp_port) && (udp_expect == {1'b0, udp_len});
  assign len_ok = op_ack ? (udp_len == 16'(UDP_HDR_BYTES + ACK_HDR_BYTES))
                : (udp_len >= 16'(UDP_HDR_BYTES + DATA_HDR_BYTES))
                  && (udp_len <= 16'(UDP_HDR_BYTES + DATA_HDR_BYTES + MAX_PAYLOAD));
  assign has_payload = (udp_len > 16'(UDP_HDR_BYTES + DATA_HDR_BYTES));

  // Frame FIFO room: beats up to the datagram end, capped at the largest
  // well-formed frame (a longer one is malformed anyway).
  assign beats_round = 10'(({1'b0, total_len} + 17'(r1_l2_len) + 17'(KEEP_W - 1)) >> BEAT_LOG);
  assign need = (beats_round > 10'(MAX_BEATS)) ? NEED_W'(MAX_BEATS) : NEED_W'(beats_round);

  // Checksum, first half: four masked partial sums
  always_comb begin
    for (int i = 0; i < 30; i++) begin
      word[i] = (i < 2 * 32'(ihl)) ? {r1_ip[2*i], r1_ip[2*i+1]} : 16'd0;
    end
    for (int g = 0; g < 4; g++) begin
      part[g] = ((19'(word[8*g]) + 19'(word[8*g+1])) + (19'(word[8*g+2]) + 19'(word[8*g+3])))
              + ((g < 3) ? ((19'(word[8*g+4]) + 19'(word[8*g+5]))
                          + (19'(word[8*g+6]) + 19'(word[8*g+7])))
                         : (19'(word[28]) + 19'(word[29])));
    end
  end

  assign qps_rd_valid = r1_valid && (32'(dest_qpn) < CFG.num_qp);
  assign qps_rd_qpn   = qpn_t'(dest_qpn);

  // STAGE 2 REGISTERS
  logic        r2_checks_ok;
  logic [18:0] r2_part      [4];

  always_ff @(posedge clk) begin
    if (r1_valid) begin
      r2_checks_ok <= ip_ok && udp_ok && len_ok && (op_data || op_ack);
      r2_part <= part;
      hdr_is_ack <= op_ack;
      hdr_is_data <= op_data;
      hdr_qpn_known <= (32'(dest_qpn) < CFG.num_qp);
      hdr_pkt <= '{
          qpn: qpn_t'(dest_qpn),
          opcode: nv_opcode_e'(opcode),
          psn: {udp[13], udp[14], udp[15]},
          msn: {udp[16], udp[17]},
          offset: {udp[20], udp[21], udp[22], udp[23]},
          payload_len: 13'(udp_len - 16'(UDP_HDR_BYTES + DATA_HDR_BYTES)),
          payload_start: 7'(r1_l2_len) + 7'(ihl_bytes) + 7'(UDP_HDR_BYTES + DATA_HDR_BYTES),
          has_payload_beats: has_payload
      };
      hdr_sack <= {udp[24], udp[25], udp[26], udp[27], udp[28], udp[29], udp[30], udp[31]};
      hdr_need_beats <= (op_data && has_payload) ? need : '0;
      hdr_datagram_end <= {1'b0, total_len} + 17'(r1_l2_len);
    end
  end

  // STAGE 2: checksum, second half
  logic [20:0] csum_total;
  logic [16:0] csum_fold;

  assign csum_total = (21'(r2_part[0]) + 21'(r2_part[1])) + (21'(r2_part[2]) + 21'(r2_part[3]));
  assign csum_fold = {1'b0, csum_total[15:0]} + {12'd0, csum_total[20:16]};

  // A correct header sums to all ones. With a carry out of the fold the sum
  // is at most 0x20 and cannot be, so one fold is enough.
  assign hdr_malformed = !r2_checks_ok || (csum_fold != 17'h0FFFF);

endmodule
