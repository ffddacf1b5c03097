// Configuration, events, instructions and bus types shared by every unit
package nv_pkg;

  // CONFIGURATION
  typedef struct packed {
    int unsigned num_qp;          // queue pairs, power of two, at most 4096
    int unsigned num_cq;          // completion rings, power of two, at most 256
    int unsigned ev_entries;      // shared event entries, power of two
    int unsigned ev_reserved;     // entries only timer and host events may take
    int unsigned ev_cap_default;  // per-QP cap after reset
    int unsigned wqe_slots;       // SQ and RQ cache slots per QP
    int unsigned window;          // packets in flight and receive window
    int unsigned max_reads;       // new-data payload reads in flight
    int unsigned retx_slots;      // staging slots kept for retransmits
    int unsigned rx_fifo_beats;   // receive frame FIFO depth
  } nv_cfg_t;

  localparam nv_cfg_t NV_CFG_DEFAULT = '{
      num_qp: 4096,
      num_cq: 256,
      ev_entries: 16384,
      ev_reserved: 64,
      ev_cap_default: 1024,
      wqe_slots: 16,
      window: 256,
      max_reads: 32,
      retx_slots: 2,
      rx_fifo_beats: 128
  };

  // Layout size: same logic, smaller tables
  localparam nv_cfg_t NV_CFG_LAYOUT = '{
      num_qp: 256,
      num_cq: 16,
      ev_entries: 1024,
      ev_reserved: 64,
      ev_cap_default: 256,
      wqe_slots: 16,
      window: 256,
      max_reads: 32,
      retx_slots: 2,
      rx_fifo_beats: 128
  };

  // FIXED WIDTHS
  localparam int unsigned QPN_W = 12;
  localparam int unsigned CQN_W = 8;
  localparam int unsigned PSN_W = 24;
  localparam int unsigned MSN_W = 16;
  localparam int unsigned IDX_W = 16;
  localparam int unsigned LEN_W = 32;
  localparam int unsigned SACK_W = 64;
  localparam int unsigned GEN_W = 8;
  localparam int unsigned TICK_W = 16;
  localparam int unsigned SLOT_W = 4;
  localparam int unsigned MTU_LOG_W = 4;
  localparam int unsigned DATA_W = 1024;
  localparam int unsigned KEEP_W = DATA_W / 8;
  localparam int unsigned BEAT_LOG = 7;
  localparam int unsigned ADDR_W = 64;
  localparam int unsigned AXI_ID_W = 6;
  localparam int unsigned MAX_MSG_LEN = 32'h0100_0000;
  // A send-done waits in the pipeline's completion buffer under its entry's tag until the
  // generator has answered every confirmation sent with it. The buffer takes the send-dones of
  // every payload read in flight with room for the dispatch slack, so that waiting send-dones
  // alone never stop dispatch.
  localparam int unsigned CQ_REQ_DEPTH = 48;
  localparam int unsigned CQ_TAG_W = 6;
  localparam int unsigned CONFIRM_CNT_W = 5;  // confirmations merged into one send-done, 1 to 16

  typedef logic [QPN_W-1:0] qpn_t;
  typedef logic [CQ_TAG_W-1:0] cq_tag_t;
  typedef logic [CONFIRM_CNT_W-1:0] confirm_cnt_t;
  typedef logic [CQN_W-1:0] cqn_t;
  typedef logic [PSN_W-1:0] psn_t;
  typedef logic [MSN_W-1:0] msn_t;
  typedef logic [IDX_W-1:0] idx_t;
  typedef logic [LEN_W-1:0] len_t;
  typedef logic [SACK_W-1:0] sack_t;
  typedef logic [GEN_W-1:0] gen_t;
  typedef logic [TICK_W-1:0] tick_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [MTU_LOG_W-1:0] mtu_log_t;
  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [AXI_ID_W-1:0] axi_id_t;

  // WIRE FORMAT
  localparam logic [15:0] ETH_TYPE_IPV4 = 16'h0800;
  localparam logic [15:0] ETH_TYPE_VLAN = 16'h8100;
  localparam logic [15:0] ETH_TYPE_QINQ = 16'h88A8;
  localparam logic [7:0] IP_PROTO_UDP = 8'd17;
  localparam int unsigned ETH_HDR_BYTES = 14;
  localparam int unsigned IP_HDR_BYTES = 20;
  localparam int unsigned UDP_HDR_BYTES = 8;
  localparam int unsigned DATA_HDR_BYTES = 16;
  localparam int unsigned ACK_HDR_BYTES = 24;

  typedef enum logic [7:0] {
    OP_FIRST = 8'h01,
    OP_MIDDLE = 8'h02,
    OP_LAST = 8'h03,
    OP_ONLY = 8'h04,
    OP_ACK = 8'h10
  } nv_opcode_e;

  // COMPLETION STATUS
  typedef enum logic [2:0] {
    ST_OK = 3'd0,
    ST_LENGTH_ERROR = 3'd1,
    ST_RETRY_EXCEEDED = 3'd2,
    ST_DMA_ERROR = 3'd3,
    ST_FLUSHED = 3'd4
  } nv_status_e;

  // QP STATE (host interface table)
  typedef enum logic [1:0] {
    QPS_RESET = 2'd0,
    QPS_READY = 2'd1,
    QPS_DRAINING = 2'd2,
    QPS_ERROR = 2'd3
  } nv_qp_state_e;

  // EVENTS
  typedef enum logic [2:0] {
    EV_RX_DATA = 3'd0,
    EV_RX_COMPLETE = 3'd1,
    EV_RX_ACK = 3'd2,
    EV_SEND_WQE = 3'd3,
    EV_TIMEOUT = 3'd4,
    EV_QP_CMD = 3'd5
  } nv_ev_kind_e;

  typedef enum logic [2:0] {
    RXO_ACCEPTED = 3'd0,
    RXO_DUPLICATE = 3'd1,
    RXO_OUT_OF_WINDOW = 3'd2,
    RXO_NO_BUFFER = 3'd3,
    RXO_LENGTH_ERROR = 3'd4
  } nv_rx_outcome_e;

  typedef enum logic [1:0] {
    QPC_OPEN  = 2'd0,
    QPC_FLUSH = 2'd1
  } nv_qp_cmd_e;

  typedef struct packed {
    logic [1:0]     spare;
    logic [7:0]     folded;    // accepted packets of earlier events merged into this one
    logic           kept;      // psn_low is a placed PSN of an earlier merged event
    logic [8:0]     psn_low;   // bits 8:0 of the packet's PSN
    nv_rx_outcome_e outcome;
    logic           ack_now;   // placement asks for an ACK without coalescing
    msn_t           conf_msn;  // messages past their completion point
    psn_t           rcv_nxt;
    sack_t          sack;      // bit i: rcv_nxt + 1 + i received
  } nv_ev_rx_data_t;

  typedef struct packed {
    logic [23:0] spare;
    msn_t conf_msn;
    psn_t rcv_nxt;
    sack_t sack;
  } nv_ev_rx_complete_t;

  typedef struct packed {
    psn_t  high_psn;  // highest PSN received, cum_psn - 1 when none above
    msn_t  conf_msn;
    psn_t  cum_psn;
    sack_t sack;
  } nv_ev_rx_ack_t;

  typedef struct packed {
    logic [79:0] spare;
    idx_t sq_idx;
    len_t length;
  } nv_ev_send_wqe_t;

  typedef struct packed {
    logic [119:0] spare;
    gen_t gen;
  } nv_ev_timeout_t;

  typedef struct packed {
    logic [97:0] spare;
    nv_qp_cmd_e op;
    mtu_log_t mtu_log;
    psn_t snd_psn;
  } nv_ev_qp_cmd_t;

  typedef union packed {
    nv_ev_rx_data_t rx_data;
    nv_ev_rx_complete_t rx_complete;
    nv_ev_rx_ack_t rx_ack;
    nv_ev_send_wqe_t send_wqe;
    nv_ev_timeout_t timeout;
    nv_ev_qp_cmd_t qp_cmd;
  } nv_ev_body_t;

  typedef struct packed {
    nv_ev_kind_e kind;
    qpn_t qpn;
    nv_ev_body_t body;
  } nv_event_t;

  // Event leaving the event buffer with the QP's last-event flag
  typedef struct packed {
    nv_event_t ev;
    logic last;
  } nv_deq_event_t;

  // Event offered by placement: RX_COMPLETE enters only while a credit is free
  typedef struct packed {
    nv_event_t ev;
    logic credited;
  } nv_rx_event_t;

  // EVENT CREDITS
  typedef struct packed {qpn_t qpn;} nv_credit_req_t;

  // PACKET GENERATOR INSTRUCTIONS
  typedef enum logic [2:0] {
    GI_OPEN = 3'd0,    // tx_next, tx_limit, snd_una copy = psn_a, lanes invalid, mtu_log
    GI_POST = 3'd1,    // lane slot = start psn_a with message msn, tx_limit = psn_b
    GI_UPDATE = 3'd2,  // tx_limit = psn_b, snd_una copy = psn_c, merge mask at base psn_a
    GI_PROBE = 3'd3,   // resend psn_a even below the snd_una copy
    GI_ACK = 3'd4,     // ACK frame: cumulative psn_a, highest received psn_b, SACK mask, count msn
    GI_FLUSH = 3'd5,   // stop the QP's new data and resends, then report flush_done
    GI_CONFIRM = 3'd6  // GI_UPDATE that also confirms messages, answered by confirm_done
  } nv_gen_op_e;

  typedef struct packed {
    nv_gen_op_e op;
    qpn_t qpn;
    psn_t psn_a;
    psn_t psn_b;
    psn_t psn_c;
    sack_t mask;
    msn_t msn;
    slot_t slot;
    mtu_log_t mtu_log;
    cq_tag_t tag;  // GI_CONFIRM: completion buffer entry of its send-done
  } nv_gen_instr_t;

  // Confirmations answered for one completion buffer entry
  typedef struct packed {
    cq_tag_t tag;
    confirm_cnt_t count;
  } nv_confirm_t;

  // TIMER COMMANDS
  typedef enum logic [1:0] {
    TC_START  = 2'd0,  // start or restart with a new deadline
    TC_CANCEL = 2'd1
  } nv_tmr_op_e;

  typedef struct packed {
    nv_tmr_op_e op;
    qpn_t qpn;
    gen_t gen;
    tick_t delay;  // ticks from now, at least 1
  } nv_tmr_cmd_t;

  // COMPLETION AND LIFECYCLE REQUESTS TO THE HOST INTERFACE
  typedef enum logic [1:0] {
    CR_SEND_DONE  = 2'd0,  // complete send entries below upto_idx
    CR_FATAL      = 2'd1,  // QP must go to error with status
    CR_FLUSH_MARK = 2'd2,  // pipeline has flushed the QP
    CR_OPEN_DONE  = 2'd3   // context initialised, QP may turn ready
  } nv_cq_req_kind_e;

  typedef struct packed {
    nv_cq_req_kind_e kind;
    qpn_t qpn;
    idx_t upto_idx;
    logic [15:0] lenerr_mask;  // by SQ slot: entries that complete LENGTH_ERROR
    nv_status_e status;
  } nv_cq_req_t;

  // Receive completion from placement, in message order per QP
  typedef struct packed {
    qpn_t qpn;
    idx_t rq_idx;
    len_t bytes;
    nv_status_e status;
  } nv_rcq_req_t;

  // DMA error reported by a unit that owns the failing transfer
  typedef struct packed {qpn_t qpn;} nv_dma_err_t;

  // HOST INTERFACE WRITES INTO OTHER UNITS
  typedef struct packed {
    qpn_t  qpn;
    slot_t slot;
    addr_t addr;
    len_t  length;
  } nv_sq_fill_t;

  typedef struct packed {
    qpn_t  qpn;
    slot_t slot;
    idx_t  rq_idx;
    addr_t addr;
    len_t  length;
  } nv_rq_fill_t;

  typedef struct packed {
    qpn_t qpn;
    logic [23:0] peer_qpn;
    logic [31:0] peer_ip;
    mtu_log_t mtu_log;
  } nv_tmpl_wr_t;

  typedef struct packed {
    qpn_t qpn;
    logic open;     // 1: open at rcv_psn, 0: close, later packets are not written
    psn_t rcv_psn;
  } nv_rcv_init_t;

  // COMPLETION WRITER JOBS (host interface internal)
  typedef struct packed {
    qpn_t        qpn;
    cqn_t        cqn;
    logic        is_recv;
    idx_t        idx;        // work-entry ring index
    logic [63:0] wr_id;
    len_t        bytes;      // received length, or a send's posted length
    logic        read_back;  // wr_id and a send's length are read from the work entry
    addr_t       wqe_addr;   // address of the work entry, for a read back
    nv_status_e  status;
  } nv_cpl_job_t;

  typedef struct packed {
    cqn_t cqn;
    addr_t base;
    logic [3:0] size_log;
  } nv_cq_setup_t;

  // RECEIVED DATA PACKET (parser to placement)
  typedef struct packed {
    qpn_t        qpn;
    nv_opcode_e  opcode;
    psn_t        psn;
    msn_t        msn;
    logic [31:0] offset;             // byte offset in the message
    logic [12:0] payload_len;        // bytes, 0 to 4096
    logic [6:0]  payload_start;      // byte of beat 0 where payload begins
    logic        has_payload_beats;  // payload beats follow on the data stream
  } nv_rx_pkt_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;     // frame beat, frame byte 0 of the beat in lane 0
    logic last;
  } nv_rx_beat_t;

  // GLOBAL CONFIGURATION FROM REGISTERS
  typedef struct packed {
    logic [47:0] local_mac;
    logic [47:0] gw_mac;
    logic [31:0] local_ip;
    logic [15:0] udp_port;
    logic [15:0] timer_div;
    tick_t timeout_base;
    logic [3:0] retry_limit;
    logic [7:0] ack_coalesce;
    logic [6:0] dup_thresh;
    logic [15:0] qp_cap;
  } nv_csr_cfg_t;

  // AXI4 CHANNELS (INCR bursts, 128-byte beats, never across 4 KB)
  typedef struct packed {
    axi_id_t id;
    addr_t addr;
    logic [7:0] len;
  } nv_axi_a_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] strb;
    logic last;
  } nv_axi_w_t;

  typedef struct packed {
    axi_id_t id;
    logic [1:0] resp;
  } nv_axi_b_t;

  typedef struct packed {
    axi_id_t id;
    logic [DATA_W-1:0] data;
    logic [1:0] resp;
    logic last;
  } nv_axi_r_t;

  localparam logic [1:0] AXI_OKAY = 2'b00;

  // AXI ID MAP
  localparam axi_id_t AXI_ID_WQE_FETCH = 6'h30;
  localparam axi_id_t AXI_ID_WRID_READ = 6'h31;
  localparam axi_id_t AXI_ID_CQE_WRITE = 6'h30;
  localparam axi_id_t AXI_ID_PLACEMENT = 6'h00;  // placement writes use one ID

  // COUNTERS
  typedef enum int unsigned {
    CNT_RX_FRAMES = 0,
    CNT_RX_BAD_FLAG,
    CNT_RX_MALFORMED,
    CNT_RX_UNKNOWN_QP,
    CNT_RX_NO_CREDIT,
    CNT_RX_FIFO_FULL,
    CNT_PL_ACCEPTED,
    CNT_PL_DUPLICATE,
    CNT_PL_OUT_OF_WINDOW,
    CNT_PL_NO_BUFFER,
    CNT_PL_LENGTH_ERROR,
    CNT_PL_COMPLETE_SKIPPED,
    CNT_PP_EVENTS,
    CNT_PP_ACK_IGNORED,
    CNT_PP_STALE_TIMEOUT,
    CNT_PP_NOT_READY,
    CNT_PP_TIMEOUTS,
    CNT_PP_RETX_REQ,
    CNT_TX_DATA_PKTS,
    CNT_TX_RETX_PKTS,
    CNT_TX_ACK_PKTS,
    CNT_TX_RETX_DROPPED,
    CNT_HI_DB_IGNORED,
    CNT_HI_CQ_OVERRUN,
    CNT_HI_AXI_ERROR,
    CNT_HI_CMD_REFUSED,
    CNT_EV_ENQUEUED,
    CNT_EV_WAIT_FULL,
    CNT_TX_NOT_READY,
    CNT_HI_CQ_ERROR,
    NUM_CNT
  } nv_cnt_e;

  typedef logic [NUM_CNT-1:0] nv_cnt_vec_t;

  // MODULAR PSN COMPARE
  function automatic logic psn_lt(input psn_t a, input psn_t b);
    psn_t diff;
    diff = a - b;
    return diff[PSN_W-1];
  endfunction

  function automatic logic psn_le(input psn_t a, input psn_t b);
    return !psn_lt(b, a);
  endfunction

endpackage
