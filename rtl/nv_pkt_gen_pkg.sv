// Types shared by the parts of the packet generator
package nv_pkt_gen_pkg;

  import nv_pkg::*;

  // GEOMETRY
  localparam int unsigned LINE_BYTES = 128;
  localparam int unsigned LINE_LOG = 7;
  localparam int unsigned PAGE_LOG = 12;
  localparam int unsigned PAGE_LINES = 32;
  localparam int unsigned LANES = 16;
  localparam int unsigned CHUNK_LINES_MAX = 33;  // a 4 KB packet across a page at odd alignment
  localparam int unsigned DATA_HDR_END = ETH_HDR_BYTES + IP_HDR_BYTES + UDP_HDR_BYTES + DATA_HDR_BYTES;
  localparam int unsigned ACK_FRAME_BYTES = ETH_HDR_BYTES + IP_HDR_BYTES + UDP_HDR_BYTES + ACK_HDR_BYTES;
  localparam int unsigned LINE_ADDR_W = ADDR_W - LINE_LOG;

  // FIXED WIDTHS
  localparam int unsigned READ_ID_W = 6;  // read IDs: the shared pool, then the resend spares
  localparam int unsigned NPKT_W = 5;  // packets in a chunk, 1 to 16
  localparam int unsigned LINE_CNT_W = 6;  // lines of a chunk, 0 to 33
  localparam int unsigned PKT_LEN_W = 13;  // payload bytes of a packet, 0 to 4096
  localparam int unsigned STG_AW = 11;  // staging lines, at most 48 x 33
  localparam int unsigned REL_LINE_W = 6;  // line of a chunk, 0 to 33
  localparam axi_id_t AXI_ID_RETX_BASE = 6'h20;

  typedef logic [READ_ID_W-1:0] read_id_t;
  typedef logic [NPKT_W-1:0] npkt_t;
  typedef logic [LINE_CNT_W-1:0] line_cnt_t;
  typedef logic [LINE_ADDR_W-1:0] line_addr_t;
  typedef logic [PKT_LEN_W-1:0] pkt_len_t;

  // TABLE PIPELINE OPERATIONS
  typedef enum logic [2:0] {
    OPK_OPEN = 3'd0,
    OPK_POST = 3'd1,
    OPK_UPDATE = 3'd2,
    OPK_PROBE = 3'd3,
    OPK_FLUSH = 3'd4,
    OPK_RETX_TURN = 3'd5,
    OPK_DATA_TURN = 3'd6,
    OPK_CONFIRM = 3'd7  // OPK_UPDATE that marks a confirmation at T7
  } nv_pg_op_e;

  // PER-QP TABLE WORDS
  typedef struct packed {
    psn_t     tx_limit;
    psn_t     una;
    mtu_log_t mtu_log;
    logic     enabled;
  } nv_pg_ctl_t;

  typedef struct packed {
    sack_t mask;       // bit j: resend una + j
    logic  probe;      // resend probe_psn, even below una
    psn_t  probe_psn;
    logic  on_ring;    // on the resend ring or in a resend turn
  } nv_pg_pend_t;

  typedef struct packed {
    logic valid;
    psn_t start;
    msn_t msn;
  } nv_pg_lane_t;

  typedef struct packed {
    psn_t tx_next;
    logic on_ring;  // on the data ring or in a data turn
  } nv_pg_next_t;

  typedef struct packed {
    logic [23:0] peer_qpn;
    logic [31:0] peer_ip;
  } nv_pg_tmpl_t;

  // ACK FRAME REQUEST
  typedef struct packed {
    qpn_t  qpn;
    psn_t  psn;
    psn_t  high;  // highest PSN received
    msn_t  msn;
    sack_t sack;
  } nv_pg_ack_t;

  // CHUNK: whole packets of one message in one page, or one packet across a page
  typedef struct packed {
    logic                retx;
    read_id_t            id;         // read ID and staging slot
    qpn_t                qpn;
    psn_t                psn;
    msn_t                msn;
    len_t                offset;     // message offset of the first packet
    len_t                msg_len;
    mtu_log_t            mtu_log;
    npkt_t               npkts;
    logic [LINE_LOG-1:0] align;      // byte of the first line that holds the first payload byte
    line_addr_t          line_addr;  // host line of the first read
    logic                split;      // a second read starts at the next page
    line_cnt_t           lines1;     // lines of the first read
    line_cnt_t           lines;      // lines of both reads
  } nv_pg_chunk_t;

  typedef logic [STG_AW-1:0] stg_addr_t;
  typedef logic [REL_LINE_W-1:0] rel_line_t;

  // Framer copy of a chunk with its place in staging
  typedef struct packed {
    nv_pg_chunk_t chunk;
    stg_addr_t    line_base;
  } nv_pg_desc_t;

  // PACKET TO FRAME
  typedef enum logic [1:0] {
    PK_DATA = 2'd0,
    PK_RETX = 2'd1,
    PK_ACK  = 2'd2
  } nv_pg_kind_e;

  typedef struct packed {
    nv_pg_kind_e         kind;
    read_id_t            id;
    logic                free_chunk;   // last packet of its chunk
    logic                load;         // read the line before the first beat
    rel_line_t           beats;
    rel_line_t           first_slot;   // chunk line read for the first beat
    logic                has_payload;
    rel_line_t           first_line;
    rel_line_t           last_line;
    logic [LINE_LOG-1:0] rot;          // staging byte that lands on beat byte 0
    logic [LINE_LOG:0]   last_bytes;
    stg_addr_t           line_base;
    qpn_t                qpn;
    nv_opcode_e          opcode;
    psn_t                psn;
    msn_t                msn;
    len_t                offset;
    pkt_len_t            len;
    sack_t               sack;
  } nv_pg_pkt_t;

  // BEAT TO THE TRANSMIT STREAM
  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] keep;
    logic              first;
    logic              last;
    nv_pg_kind_e       kind;
  } nv_pg_beat_t;

endpackage
