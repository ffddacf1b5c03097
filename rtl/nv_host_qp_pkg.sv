// State word and decision of the QP table, shared by its stages
package nv_host_qp_pkg;
  import nv_pkg::*;
  import nv_host_pkg::*;

  // STATE WORD
  typedef struct packed {
    ring_base_t   sq_base;
    ring_base_t   rq_base;
    ring_log_t    sq_log;
    ring_log_t    rq_log;
    cqn_t         send_cq;
    cqn_t         recv_cq;
    nv_qp_state_e state;
    nv_status_e   cause;     // drain cause, OK for qp_reset
    logic         sq_noted;  // a send completion already carries the error
    logic         listed;    // on the work list or being fetched
    logic         rq_turn;
    idx_t         sq_pi;
    idx_t         sq_fi;
    idx_t         sq_ci;
    idx_t         rq_pi;
    idx_t         rq_fi;
    idx_t         rq_ci;
  } nv_qp_word_t;

  // DECISION
  typedef struct packed {
    logic we;
    logic flag_we;
    logic parser_bit;
    logic drain;
    logic work;
    logic rsp;
    logic ok;
    logic range;
    logic burst;
    logic refund;
    logic ev;
    logic ev_open;
    logic tmpl;
    logic rcv;
    logic rcv_open;
    logic db_ignored;
    logic refused;
  } nv_qp_action_t;

  function automatic logic nv_qp_live(input nv_qp_state_e state);
    return (state == QPS_READY) || (state == QPS_DRAINING);
  endfunction

endpackage
