// Table pipeline intake: instructions, ring turns and the turn share at T0
module nv_pkt_gen_table_intake
  import nv_pkg::*;
  import nv_pkt_gen_pkg::*;
#(
    parameter nv_cfg_t CFG = NV_CFG_DEFAULT,
    parameter type instr_t = nv_gen_instr_t,
    localparam int unsigned QW = $clog2(CFG.num_qp),
    localparam int unsigned RETX_CNT_W = $clog2(CFG.retx_slots + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // Instructions
    input  logic       instr_valid,
    output logic       instr_ready,
    // The PSNs, slot, MTU and tag of table instructions are taken at T1.
    /* verilator lint_off UNUSEDSIGNAL */
    input  instr_t     instr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       ack_push_valid,
    input  logic       ack_push_ready,
    output nv_pg_ack_t ack_push,

    // Rings
    input logic          retx_ring_valid,
    input logic [QW-1:0] retx_ring_qpn,
    input logic          data_ring_valid,
    input logic [QW-1:0] data_ring_qpn,

    // Read IDs
    input  logic                      pool_ok,
    input  read_id_t                  pool_id,
    input  logic     [RETX_CNT_W-1:0] retx_avail,
    input  read_id_t                  retx_free_first,
    input  read_id_t                  retx_free_second,
    output logic                      pop_reserve,
    output read_id_t                  pop_id,

    // Op at T1
    input  logic      t1_valid,
    input  nv_pg_op_e t1_kind,
    output logic      t1_may_fast,

    // Op at T0
    output logic               pop_retx,
    output logic               pop_data,
    output logic               t0_valid,
    output nv_pg_op_e          t0_kind,
    output logic      [QW-1:0] t0_qpn
);

  localparam int unsigned TURN_SHARE = 4;  // a waiting turn takes at least one cycle in four

  typedef logic [QW-1:0] qidx_t;

  // INSTRUCTION DECODE
  nv_pg_op_e       instr_kind;
  logic            instr_table_op;
  logic            take_instr;
  logic            retx_spare_ok;
  logic            retx_pop_allowed;
  logic            turn_waiting;
  logic            turn_due;
  logic      [1:0] turn_wait;

  always_comb begin
    instr_table_op = 1'b1;
    instr_kind     = OPK_OPEN;
    unique case (instr.op)
      GI_OPEN: instr_kind = OPK_OPEN;
      GI_POST: instr_kind = OPK_POST;
      GI_UPDATE: instr_kind = OPK_UPDATE;
      GI_CONFIRM: instr_kind = OPK_CONFIRM;
      GI_PROBE: instr_kind = OPK_PROBE;
      GI_FLUSH: instr_kind = OPK_FLUSH;
      default: instr_table_op = 1'b0;
    endcase
  end

  // A resend pop leaves the first free spare to a POST, UPDATE, CONFIRM or PROBE at T1, any of
  // which issues a pending resend of its QP itself, so resends move while instructions fill T0.
  assign t1_may_fast      = t1_valid && ((t1_kind == OPK_POST) || (t1_kind == OPK_UPDATE) ||
      (t1_kind == OPK_CONFIRM) || (t1_kind == OPK_PROBE));
  assign retx_spare_ok = t1_may_fast ? (int'(retx_avail) >= 2) : (int'(retx_avail) >= 1);
  assign retx_pop_allowed = pool_ok || retx_spare_ok;

  // Turn share: a turn that has waited behind table instructions for three cycles takes T0 in
  // the fourth, so one sending QP keeps its rate under an instruction every cycle.
  assign turn_waiting = init_done &&
      ((retx_ring_valid && retx_pop_allowed) || (data_ring_valid && pool_ok));
  assign turn_due = turn_waiting && (turn_wait == 2'(TURN_SHARE - 1));

  assign instr_ready = init_done && !(instr_table_op && turn_due) &&
      ((instr.op != GI_ACK) || ack_push_ready);
  assign ack_push_valid = instr_valid && init_done && (instr.op == GI_ACK);
  assign ack_push = '{
          qpn: instr.qpn,
          psn: instr.psn_a,
          high: instr.psn_b,
          msn: instr.msn,
          sack: instr.mask
      };
  assign take_instr = instr_valid && instr_ready && instr_table_op;

  assign pop_retx = init_done && !take_instr && retx_ring_valid && retx_pop_allowed;
  assign pop_data = init_done && !take_instr && !pop_retx && data_ring_valid && pool_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_wait <= '0;
    end else if (pop_retx || pop_data || !turn_waiting) begin
      turn_wait <= '0;
    end else if (take_instr) begin
      turn_wait <= turn_wait + 1'b1;
    end
  end

  assign t0_valid = take_instr || pop_retx || pop_data;
  assign t0_kind = take_instr ? instr_kind : (pop_retx ? OPK_RETX_TURN : OPK_DATA_TURN);
  assign t0_qpn = take_instr ? qidx_t'(instr.qpn) : (pop_retx ? retx_ring_qpn : data_ring_qpn);

  // Every turn holds a read ID from T0: a pool ID first, a resend spare when the pool is full.
  assign pop_reserve = pop_retx || pop_data;
  assign pop_id = pool_ok ? pool_id : (t1_may_fast ? retx_free_second : retx_free_first);

`ifndef SYNTHESIS
  a_instr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    instr_valid && !instr_ready |=> instr_valid && $stable(
      instr
  ));
  a_instr_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    instr_valid && instr_ready |-> instr_table_op || (instr.op == GI_ACK));
  a_instr_qpn_range :
  assert property (@(posedge clk) disable iff (!rst_n) instr_valid |-> (32'(instr.qpn) < CFG.num_qp));
`endif

endmodule
