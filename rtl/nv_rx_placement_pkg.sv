// Internal types of receive placement
package nv_rx_placement_pkg;

  import nv_pkg::*;

  // SIZES
  localparam int unsigned WIN = 256;  // receive window and bitmap bits
  localparam int unsigned WIN_W = 8;
  localparam int unsigned SLOTS = 16;  // RQ cache slots a QP
  localparam int unsigned PEND = 6;  // unresolved stages behind classification
  localparam int unsigned BEATS_W = 6;  // beats of one packet, up to 33
  localparam int unsigned PLEN_W = 13;  // payload bytes, 0 to 4096
  localparam int unsigned LANE_W = 7;  // byte lane of a 128-byte beat
  localparam int unsigned COUNT_W = 5;  // messages one marker completes, 1 to 16

  // PIPELINE OPERATIONS
  typedef enum logic [2:0] {
    PL_OP_PKT   = 3'd0,
    PL_OP_OPEN  = 3'd1,
    PL_OP_CLOSE = 3'd2,
    PL_OP_CLEAR = 3'd3   // sweep after reset: closed, all fields zero
  } pl_op_e;

  typedef struct packed {
    pl_op_e            kind;
    qpn_t              qpn;
    psn_t              psn;            // packet PSN, or rcv_psn of an open
    msn_t              msn;
    logic [31:0]       offset;
    logic [PLEN_W-1:0] payload_len;
    logic [LANE_W-1:0] payload_start;
    logic              has_beats;
    logic              last;           // LAST or ONLY
    slot_t             slot;           // RQ slot of the message
    logic              epoch;
  } pl_op_t;

  // PER-QP RECEIVE STATE
  typedef struct packed {
    logic             open;
    psn_t             rcv_nxt;
    logic [WIN-1:0]   rcvd;     // bit (PSN mod WIN) received, PSNs in [rcv_nxt, rcv_nxt + WIN)
    logic [WIN-1:0]   last;     // same positions, PSN ends a message
    logic [SLOTS-1:0] lenerr;   // by slot: message has a LENGTH_ERROR packet
    msn_t             cpl_msn;  // next message to get a completion marker
  } pl_rcv_t;

  // Packet of the same QP between a base and the packet being classified
  typedef struct packed {
    logic             valid;   // consumed: accepted or LENGTH_ERROR
    logic [WIN_W-1:0] pos;
    logic             last;
    logic             lenerr;
    slot_t            slot;
  } pl_pend_t;

  // Summary of an operation in flight, for forwarding into classification
  typedef struct packed {
    logic   valid;
    qpn_t   qpn;
    pl_op_e kind;
    psn_t   psn;
    logic   last;
    slot_t  slot;
    logic   consumed;
    logic   lenerr;
    logic   open;
  } pl_tag_t;

  // RQ cache slot
  typedef struct packed {
    logic  valid;
    idx_t  rq_idx;
    addr_t addr;
    len_t  length;
  } pl_rqc_t;

  // WORK FOR THE WRITE ENGINE
  typedef struct packed {
    qpn_t               qpn;
    logic               epoch;
    logic               write;        // payload goes to host memory
    logic               discard;      // payload beats are dropped
    addr_t              addr;         // destination of payload byte 0
    logic [PLEN_W-1:0]  len;
    logic [LANE_W-1:0]  start;        // payload_start
    logic [BEATS_W-1:0] in_beats;     // frame beats holding payload
    logic [BEATS_W-1:0] out_beats;    // write beats
    logic [BEATS_W-1:0] first_beats;  // beats before the 4 KB boundary, or all
    logic               marker;
    msn_t               msn;          // first message the marker completes
    logic [COUNT_W-1:0] count;
    logic [SLOTS-1:0]   lenerr;       // bit j: message msn + j had a LENGTH_ERROR
  } pl_work_t;

  // Beat aligner command, one per packet with payload beats
  typedef struct packed {
    logic               discard;
    logic [LANE_W-1:0]  lane;         // destination address bits 6:0
    logic [LANE_W-1:0]  start;
    logic [PLEN_W-1:0]  len;
    logic [BEATS_W-1:0] in_beats;
    logic [BEATS_W-1:0] out_beats;
    logic [BEATS_W-1:0] first_beats;
  } pl_align_t;

  // TRACKING FIFO ENTRY: a write burst, a completion marker, or a burst followed by a marker
  typedef struct packed {
    qpn_t               qpn;
    logic               epoch;
    logic               burst;
    logic               marker;
    msn_t               msn;
    logic [COUNT_W-1:0] count;
    logic [SLOTS-1:0]   lenerr;
  } pl_track_t;

  // COMPLETION PIPELINE OPERATION
  typedef struct packed {
    logic init;      // open or sweep: confirmed count and error flag to zero
    qpn_t qpn;
    logic set_err;   // a write of the QP got an error response
    logic complete;  // message msn reached its completion point
    msn_t msn;
    logic lenerr;
    logic epoch;
  } pl_cpl_op_t;

  // Completion count, confirmed count and write error flag of a QP
  typedef struct packed {
    logic err;
    msn_t conf;   // messages past their completion point
    msn_t acked;  // count sent to the peer, held once a write has failed
  } pl_conf_t;

  // Receive completion request held for the host interface, with its fence epoch
  typedef struct packed {
    nv_rcq_req_t req;
    logic        epoch;
  } pl_rcq_entry_t;

  // RX_DATA event before its kind and credit are added
  typedef struct packed {
    qpn_t           qpn;
    nv_rx_outcome_e outcome;
    logic           ack_now;
    msn_t           conf;
    logic [8:0]     psn_low;
    psn_t           rcv_nxt;
    sack_t          sack;
  } pl_rx_data_t;

  // rcv_nxt and SACK map of a QP for RX_COMPLETE
  typedef struct packed {
    psn_t  rcv_nxt;
    sack_t sack;
  } pl_ack_t;

endpackage
