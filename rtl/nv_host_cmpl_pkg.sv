// Types shared by the parts of the completion writer
package nv_host_cmpl_pkg;

  import nv_pkg::*;

  // TRACKER
  localparam int unsigned TRK_DEPTH = 512;  // jobs between admission and done
  localparam int unsigned TRK_AW = $clog2(TRK_DEPTH);
  localparam int unsigned TRK_PW = TRK_AW + 1;  // tracker pointer with wrap bit

  typedef logic [TRK_PW-1:0] trk_ptr_t;

  // ENTRY GEOMETRY
  localparam int unsigned RING_LOG_W = 4;
  localparam int unsigned SLOT_IDX_W = 15;  // slot in the largest ring
  localparam int unsigned CQE_LOG = 5;
  localparam int unsigned CQE_W = 256;
  localparam int unsigned CQE_LANES = DATA_W / CQE_W;
  localparam int unsigned LANE_W = $clog2(CQE_LANES);
  localparam int unsigned CQE_BYTES = CQE_W / 8;
  localparam int unsigned SLOT_ADDR_W = ADDR_W - CQE_LOG;
  localparam int unsigned LINE_W = ADDR_W - BEAT_LOG;
  localparam int unsigned WRID_W = 64;
  localparam int unsigned WQE_LOG = 6;
  localparam int unsigned WQE_ADDR_W = ADDR_W - WQE_LOG;

  typedef logic [SLOT_ADDR_W-1:0] slot_addr_t;
  typedef logic [LINE_W-1:0] line_t;
  typedef logic [LANE_W-1:0] lane_t;
  typedef logic [WQE_ADDR_W-1:0] wqe_line_t;  // work entry address in 64-byte units

  // Per job fields the entry write needs
  typedef struct packed {
    cqn_t              cqn;
    logic              rewrite;
    idx_t              ring_idx;   // producer index the entry took
    slot_addr_t        slot_addr;
    logic              phase;
    qpn_t              qpn;
    idx_t              idx;
    logic              is_recv;
    nv_status_e        status;
    len_t              bytes;
    logic [WRID_W-1:0] wr_id;
  } trk_cqe_t;

  // Completion entry, byte 0 in the low bits
  typedef struct packed {
    logic [6:0]        pad_phase;
    logic              phase;
    logic [103:0]      zero;
    logic [6:0]        pad_recv;
    logic              is_recv;
    logic [4:0]        pad_status;
    nv_status_e        status;
    logic [15-QPN_W:0] pad_qpn;
    qpn_t              qpn;
    idx_t              idx;
    len_t              bytes;
    logic [WRID_W-1:0] wr_id;
  } cqe_t;

endpackage
