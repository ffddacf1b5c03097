// Retransmission timers, one per QP, on a two-level timing wheel
module nv_timer
  import nv_pkg::*;
#(
    parameter nv_cfg_t CFG = NV_CFG_DEFAULT,
    parameter type cmd_t = nv_tmr_cmd_t,
    parameter type event_t = nv_event_t
) (
    input  logic        clk,
    input  logic        rst_n,
    // Only the tick divider is read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  nv_csr_cfg_t csr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        init_done,

    // Commands from the protocol pipeline
    input  logic cmd_valid,
    output logic cmd_ready,
    input  cmd_t cmd,

    // Expiries to the event buffer
    output logic   ev_valid,
    input  logic   ev_ready,
    output event_t ev
);

  localparam int unsigned QW = (CFG.num_qp > 1) ? $clog2(CFG.num_qp) : 1;
  localparam int unsigned PW = QW + 1;
  localparam int unsigned HAW = 9;
  localparam int unsigned EV_DEPTH = 8;
  localparam int unsigned EVCW = $clog2(EV_DEPTH + 1);
  localparam int unsigned PEND_W = 8;  // ticks the walk may lag behind

  typedef struct packed {
    logic          valid;
    logic [QW-1:0] qpn;
  } ptr_t;

  typedef struct packed {
    logic [QW-1:0] qpn;
    gen_t          gen;
  } expiry_t;

  typedef enum logic [1:0] {
    W_IDLE,  // waiting for a tick
    W_LOAD,  // reading the heads of the slot
    W_WAIT,  // head read in flight
    W_WALK   // popping both lists of the slot
  } walk_state_e;

  // TICK
  logic [15:0] div_count;
  logic        tick;

  assign tick = (div_count >= csr.timer_div - 16'd1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_count <= '0;
    end else if (!init_done || tick) begin
      div_count <= '0;
    end else begin
      div_count <= div_count + 16'd1;
    end
  end

  // TIME
  // now_tick counts ticks, walk_tick is the tick the walker is on, pending is
  // their difference. A tick that would overflow pending is dropped, which only
  // delays timers.
  walk_state_e              walk_state;
  tick_t                    now_tick;
  tick_t                    walk_tick;
  logic        [PEND_W-1:0] pending;
  logic        [  PEND_W:0] fine_limit;  // delays from here go to the coarse wheel
  logic        [      16:0] clamp_limit;  // delays from here exceed one coarse turn
  logic                     tick_taken;
  logic                     tick_kept;
  logic        [PEND_W-1:0] pending_next;

  assign tick_taken   = (walk_state == W_IDLE) && (pending != '0);
  assign tick_kept    = tick && ((pending != '1) || tick_taken);
  assign pending_next = pending + PEND_W'(tick_kept) - PEND_W'(tick_taken);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_tick    <= '0;
      walk_tick   <= '0;
      pending     <= '0;
      fine_limit  <= (PEND_W + 1)'(256);
      clamp_limit <= 17'h10000;
    end else begin
      now_tick    <= now_tick + tick_t'(tick_kept);
      walk_tick   <= walk_tick + tick_t'(tick_taken);
      pending     <= pending_next;
      fine_limit  <= (PEND_W + 1)'(256) - (PEND_W + 1)'(pending_next);
      clamp_limit <= 17'h10000 - 17'(pending_next);
    end
  end

  // COMMAND INTAKE
  logic  take_cmd;
  tick_t delay;
  logic  cmd_clamp;
  tick_t cmd_deadline;
  logic  cmd_coarse;

  assign cmd_ready    = init_done;
  assign take_cmd     = cmd_valid && cmd_ready;
  assign delay        = (cmd.delay == '0) ? tick_t'(1) : cmd.delay;

  // Deadlines are kept relative to the walker: a delay that would reach past
  // one turn of the coarse wheel from walk_tick is cut to that turn.
  assign cmd_clamp    = (17'(delay) >= clamp_limit);
  assign cmd_deadline = cmd_clamp ? walk_tick - tick_t'(1) : now_tick + delay;
  assign cmd_coarse   = (17'(delay) >= 17'(fine_limit));

  // WALKER
  logic                      walk_coarse;  // cascading the coarse slot of walk_tick
  logic                      walk_set;
  logic  [ HAW-1:0]          walk_head_addr;
  ptr_t  [     1:0]          walk_head;
  logic                      chase_on;
  logic                      chase_from_ram;
  ptr_t                      chase_ptr;
  ptr_t                      chase_cand;
  logic  [  PW-1:0]          chase_next;
  logic  [     2:0]          inflight;  // walker operations in stages 0 to 2
  logic  [     2:0]          inflight_exp;  // of those, pops that may expire
  logic  [     1:0]          exp_inflight;
  logic  [EVCW-1:0]          ev_count;
  logic                      credit_ok;
  logic                      inject_load;
  logic                      inject_pop;
  ptr_t                      cur_head;
  tick_t                     next_tick;
  logic  [ HAW-1:0]          tick_addr;
  logic  [ HAW-1:0]          load_addr;

  logic                      load_done;
  ptr_t  [     1:0]          load_head;
  logic                      pop_done;
  logic                      pop_hit;
  logic                      expire_valid;
  logic  [  QW-1:0]          expire_qpn;
  gen_t                      expire_gen;
  logic  [     1:0]          head_we;
  logic  [     1:0][HAW-1:0] head_waddr;
  logic  [     1:0][ PW-1:0] head_wdata;

  assign cur_head = walk_head[walk_set];
  assign chase_cand = chase_from_ram ? ptr_t'(chase_next) : chase_ptr;
  assign exp_inflight = 2'(inflight_exp[0]) + 2'(inflight_exp[1]) + 2'(inflight_exp[2]);
  assign credit_ok = walk_coarse || (32'(ev_count) + 32'(exp_inflight) < EV_DEPTH);
  assign next_tick = walk_tick + tick_t'(1);

  // A tick is taken and its first head read issued in the same cycle.
  assign tick_addr = (next_tick[7:0] == 8'd0) ? {1'b1, next_tick[15:8]} : {1'b0, next_tick[7:0]};
  assign load_addr = (walk_state == W_IDLE) ? tick_addr : walk_head_addr;
  assign inject_load = ((walk_state == W_LOAD) || tick_taken) && !take_cmd;
  assign inject_pop  = (walk_state == W_WALK) && chase_on && !(pop_done && !pop_hit)
                       && chase_cand.valid && !take_cmd && credit_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state     <= W_IDLE;
      walk_coarse    <= 1'b0;
      walk_set       <= 1'b0;
      walk_head_addr <= '0;
      walk_head      <= '0;
      chase_on       <= 1'b0;
      chase_from_ram <= 1'b0;
      chase_ptr      <= '0;
      inflight       <= '0;
      inflight_exp   <= '0;
    end else begin
      inflight     <= {inflight[1:0], inject_load || inject_pop};
      inflight_exp <= {inflight_exp[1:0], inject_pop && !walk_coarse};

      unique case (walk_state)
        W_IDLE: begin
          if (tick_taken) begin
            walk_coarse    <= (next_tick[7:0] == 8'd0);
            walk_head_addr <= tick_addr;
            walk_state     <= inject_load ? W_WAIT : W_LOAD;
          end
        end

        W_LOAD: begin
          if (inject_load) begin
            walk_state <= W_WAIT;
          end
        end

        W_WAIT: begin
          if (load_done) begin
            walk_head <= load_head;
            walk_set  <= 1'b0;
            chase_on  <= 1'b0;
            if (load_head[0].valid || load_head[1].valid) begin
              walk_state <= W_WALK;
            end else if (walk_coarse) begin
              walk_coarse    <= 1'b0;
              walk_head_addr <= {1'b0, walk_tick[7:0]};
              walk_state     <= W_LOAD;
            end else begin
              walk_state <= W_IDLE;
            end
          end
        end

        W_WALK: begin
          // Head writes keep the walker's copy of both heads exact.
          for (int k = 0; k < 2; k++) begin
            if (head_we[k] && (head_waddr[k] == walk_head_addr)) begin
              walk_head[k] <= head_wdata[k];
            end
          end

          if (pop_done && !pop_hit) begin
            // The chase left the list: restart from the head once drained.
            chase_on <= 1'b0;
          end else if (!chase_on) begin
            if (inflight == '0) begin
              if (cur_head.valid) begin
                chase_on       <= 1'b1;
                chase_from_ram <= 1'b0;
                chase_ptr      <= cur_head;
              end else if (!walk_set) begin
                walk_set <= 1'b1;
              end else if (walk_coarse) begin
                walk_coarse    <= 1'b0;
                walk_set       <= 1'b0;
                walk_head_addr <= {1'b0, walk_tick[7:0]};
                walk_state     <= W_LOAD;
              end else begin
                walk_set   <= 1'b0;
                walk_state <= W_IDLE;
              end
            end
          end else if (!chase_cand.valid) begin
            chase_on <= 1'b0;
          end else if (inject_pop) begin
            chase_from_ram <= 1'b1;
          end else begin
            chase_ptr      <= chase_cand;
            chase_from_ram <= 1'b0;
          end
        end

        default: walk_state <= W_IDLE;
      endcase
    end
  end

  // OPERATION MUX
  logic          op_valid;
  logic          op_start;
  logic          op_cancel;
  logic          op_pop;
  logic          op_load;
  logic [QW-1:0] op_qpn;

  assign op_valid  = take_cmd || inject_load || inject_pop;
  assign op_start  = take_cmd && (cmd.op == TC_START);
  assign op_cancel = take_cmd && (cmd.op != TC_START);
  assign op_pop    = !take_cmd && inject_pop;
  assign op_load   = !take_cmd && inject_load;
  assign op_qpn    = take_cmd ? QW'(cmd.qpn) : chase_cand.qpn;

  nv_timer_lists #(
      .CFG(CFG)
  ) u_lists (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_done   (init_done),
      .op_valid    (op_valid),
      .op_start    (op_start),
      .op_cancel   (op_cancel),
      .op_pop      (op_pop),
      .op_load     (op_load),
      .op_qpn      (op_qpn),
      .op_gen      (cmd.gen),
      .op_deadline (cmd_deadline),
      .op_coarse   (cmd_coarse),
      .op_head     (op_load ? load_addr : walk_head_addr),
      .load_done   (load_done),
      .load_head   (load_head),
      .pop_done    (pop_done),
      .pop_hit     (pop_hit),
      .expire_valid(expire_valid),
      .expire_qpn  (expire_qpn),
      .expire_gen  (expire_gen),
      .head_we     (head_we),
      .head_waddr  (head_waddr),
      .head_wdata  (head_wdata),
      .chase_re    (inject_pop),
      .chase_set   (walk_set),
      .chase_addr  (chase_cand.qpn),
      .chase_next  (chase_next)
  );

  // EXPIRY OUTPUT
  expiry_t ev_in;
  expiry_t ev_out;
  logic    ev_in_ready;

  assign ev_in = '{qpn: expire_qpn, gen: expire_gen};

  nv_fifo #(
      .T    (expiry_t),
      .DEPTH(EV_DEPTH)
  ) u_ev_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (expire_valid),
      .in_ready (ev_in_ready),
      .in_data  (ev_in),
      .out_valid(ev_valid),
      .out_ready(ev_ready),
      .out_data (ev_out),
      .count    (ev_count)
  );

  always_comb begin
    ev                  = '0;
    ev.kind             = EV_TIMEOUT;
    ev.qpn              = qpn_t'(ev_out.qpn);
    ev.body.timeout.gen = ev_out.gen;
  end

`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_cmd_stable :
  assert property (cmd_valid && !cmd_ready |=> cmd_valid && $stable(cmd));
  a_cmd_op :
  assert property (cmd_valid |-> (cmd.op == TC_START) || (cmd.op == TC_CANCEL));
  a_cmd_delay :
  assert property (cmd_valid && (cmd.op == TC_START) |-> (cmd.delay != '0));
  a_cmd_qpn :
  assert property (cmd_valid |-> (32'(cmd.qpn) < CFG.num_qp));
  a_ev_no_overflow :
  assert property (expire_valid |-> ev_in_ready);
  a_time :
  assert property (now_tick == walk_tick + tick_t'(pending));
  a_load_alone :
  assert property (load_done |-> (walk_state == W_WAIT));
  a_one_load :
  assert property (inject_load |-> (walk_state != W_WAIT) && (walk_state != W_WALK));
`endif

endmodule
