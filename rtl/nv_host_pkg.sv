// Types passed between the parts of the host interface
package nv_host_pkg;
  import nv_pkg::*;

  // RING GEOMETRY
  localparam int unsigned WQE_LOG = 6;  // 64-byte work entry
  localparam int unsigned RING_LOG_W = 4;
  localparam int unsigned RING_BASE_W = ADDR_W - BEAT_LOG;  // ring bases are 128-byte aligned
  localparam int unsigned COUNT_W = IDX_W;  // entries in a completion range
  localparam int unsigned PAGE_WQES = 4096 >> WQE_LOG;

  typedef logic [RING_BASE_W-1:0] ring_base_t;
  typedef logic [RING_LOG_W-1:0] ring_log_t;
  typedef logic [COUNT_W-1:0] count_t;

  // WORK-ENTRY FETCH
  localparam int unsigned FETCH_BEATS = 256;  // beat buffer, reserved before a read is issued
  localparam int unsigned FETCH_BURSTS = 32;  // bursts in flight
  localparam int unsigned BURST_ENTRY_W = 5;  // 1 to 16 entries a burst
  localparam int unsigned BURST_BEAT_W = 4;  // 1 to 9 beats a burst

  typedef logic [BURST_ENTRY_W-1:0] burst_entries_t;
  typedef logic [BURST_BEAT_W-1:0] burst_beats_t;

  typedef struct packed {
    qpn_t           qpn;
    logic           is_rq;
    idx_t           first;    // ring index of the first entry
    burst_entries_t entries;
    burst_beats_t   beats;
    addr_t          addr;     // 128-byte line holding the first entry
  } nv_fetch_burst_t;

  // The part of a work entry the engine keeps: bytes 0 to 19
  typedef struct packed {
    logic [63:0] wr_id;
    addr_t       addr;
    len_t        length;
  } nv_wqe_body_t;

  // A fetched entry's wr_id and posted length, kept for its completion
  typedef struct packed {
    qpn_t        qpn;
    logic        is_rq;
    slot_t       slot;
    logic [63:0] wr_id;
    len_t        length;
  } nv_wrid_fill_t;

  // REGISTER COMMANDS
  typedef enum logic [2:0] {
    HC_OPEN  = 3'd0,
    HC_RESET = 3'd1,
    HC_STAT  = 3'd2,
    HC_SQ_DB = 3'd3,
    HC_RQ_DB = 3'd4
  } nv_host_cmd_e;

  typedef struct packed {
    nv_host_cmd_e kind;
    qpn_t         qpn;
    idx_t         pi;    // doorbells only
  } nv_host_cmd_t;

  typedef struct packed {
    logic         ok;     // command accepted, doorbell taken
    nv_qp_state_e state;
    nv_status_e   cause;
  } nv_host_rsp_t;

  // QP setup registers, held stable while a command is outstanding
  typedef struct packed {
    addr_t       sq_base;
    addr_t       rq_base;
    ring_log_t   sq_log;
    ring_log_t   rq_log;
    logic [23:0] peer_qpn;
    logic [31:0] peer_ip;
    mtu_log_t    mtu_log;
    psn_t        sq_psn;
    psn_t        rq_psn;
    cqn_t        send_cq;
    cqn_t        recv_cq;
  } nv_qp_setup_t;

  // DRAIN STEPS ISSUED INTO THE QP PIPELINE
  typedef enum logic [1:0] {
    DR_START = 2'd0,  // rcv_init close and QP_CMD flush
    DR_SQ    = 2'd1,  // completions for the posted send entries
    DR_RQ    = 2'd2,  // completions for the posted receive entries
    DR_END   = 2'd3   // QP to error or reset
  } nv_drain_op_e;

  // COMPLETION RANGES
  typedef enum logic [1:0] {
    RG_SEND       = 2'd0,  // OK or LENGTH_ERROR by lenerr slot
    RG_RECV       = 2'd1,  // one receive entry, bytes and status given
    RG_DRAIN_SEND = 2'd2,  // first entry with the cause, then FLUSHED
    RG_DRAIN_RECV = 2'd3   // FLUSHED, no bytes
  } nv_range_e;

  typedef struct packed {
    nv_range_e   kind;
    qpn_t        qpn;
    cqn_t        cqn;
    ring_base_t  base;
    ring_log_t   ring_log;
    idx_t        first;
    count_t      count;
    logic [15:0] lenerr;    // by SQ slot
    len_t        bytes;
    nv_status_e  status;
    logic        mark;      // last range of a drain
  } nv_cpl_range_t;

  // QP PIPELINE OPERATIONS
  typedef enum logic [3:0] {
    OP_OPEN        = 4'd0,
    OP_RESET       = 4'd1,
    OP_STAT        = 4'd2,
    OP_SQ_DB       = 4'd3,
    OP_RQ_DB       = 4'd4,
    OP_OPEN_DONE   = 4'd5,
    OP_ERROR       = 4'd6,
    OP_SEND_ERROR  = 4'd7,   // a send completion was written with DMA_ERROR
    OP_SEND_DONE   = 4'd8,
    OP_RECV_DONE   = 4'd9,
    OP_FETCH       = 4'd10,
    OP_DRAIN_START = 4'd11,
    OP_DRAIN_SQ    = 4'd12,
    OP_DRAIN_RQ    = 4'd13,
    OP_DRAIN_END   = 4'd14
  } nv_qp_op_e;

  typedef struct packed {
    nv_qp_op_e   kind;
    qpn_t        qpn;
    idx_t        idx;
    logic [15:0] mask;
    len_t        bytes;
    nv_status_e  status;
  } nv_qp_op_t;

endpackage
