package nv_tb_host_pkg;
  import nv_tb_pkg::*;
  import nv_tb_model_pkg::*;
  import nv_tb_axil_pkg::*;
  localparam int INIT_TIMEOUT = 20000;

  typedef struct {
    longint unsigned sq_base;
    longint unsigned rq_base;
    int              sq_log;
    int              rq_log;
    int unsigned     sq_producer;
    int unsigned     rq_producer;
    int              sq_outstanding;
    int              rq_outstanding;
  } qp_rings_t;

  typedef struct {
    longint unsigned base;
    int              log;
    int unsigned     consumer;
    int              region;
  } cq_ring_t;

  // Host software of one engine: register sequences, work rings and completion rings
  class nv_tb_host;
    int         ENGINE;
    qp_rings_t  rings[int];
    cq_ring_t   cqs[int];
    nv_tb_axil_master axil;
    nv_tb_store store;
    nv_tb_model model;
    bit         host_busy;
    bit         poll_enable;
    longint unsigned completions;

    function new(int engine);
      ENGINE = engine;
      axil = new(engine);
      store = get_store(engine);
      model = get_model();
    endfunction

    // REGISTER ACCESS
    task reg_write(input logic [15:0] addr, input logic [31:0] data, input logic [1:0] expect_resp = RESP_OKAY);
      axil.reg_write(addr, data, expect_resp);
    endtask

    task reg_read(input logic [15:0] addr, output logic [31:0] data, input logic [1:0] expect_resp = RESP_OKAY);
      axil.reg_read(addr, data, expect_resp);
    endtask

    task reg_write_pair(input logic [15:0] addr0, input logic [31:0] data0, input logic [15:0] addr1,
                        input logic [31:0] data1);
      axil.reg_write_pair(addr0, data0, addr1, data1);
    endtask

    task lock();
      while (host_busy) @(tick);
      host_busy = 1;
    endtask

    function void unlock();
      host_busy = 0;
    endfunction

    // ENGINE SET-UP
    task wait_init_done();
      logic [31:0] value;
      int polls = 0;
      reg_read(REG_ID, value);
      if (value != ID_VALUE) tb_error($sformatf("host%0d: ID reads 0x%08h, expected 0x%08h", ENGINE, value, ID_VALUE));
      do begin
        reg_read(REG_STATUS, value);
        polls++;
        if (polls > INIT_TIMEOUT) begin
          tb_error($sformatf("host%0d: STATUS.init_done never set", ENGINE));
          break;
        end
      end while (value[0] !== 1'b1);
    endtask

    task configure(input logic [47:0] local_mac, input logic [47:0] gw_mac, input logic [31:0] local_ip,
                   input logic [15:0] udp_port, input int timer_div, input int timeout_base,
                   input int retry_limit, input int ack_coalesce, input int dup_thresh);
      logic [15:0] addrs[9];
      logic [31:0] values[9];
      logic [31:0] value;
      addrs = '{REG_LOCAL_MAC_LO, REG_LOCAL_MAC_HI, REG_GW_MAC_LO, REG_GW_MAC_HI, REG_LOCAL_IP, REG_UDP_PORT,
                REG_TIMER_DIV, REG_TIMEOUT_BASE, REG_RETRY_LIMIT};
      values = '{local_mac[31:0], {16'd0, local_mac[47:32]}, gw_mac[31:0], {16'd0, gw_mac[47:32]}, local_ip,
                 {16'd0, udp_port}, timer_div, timeout_base, retry_limit};
      lock();
      foreach (addrs[i]) reg_write(addrs[i], values[i]);
      reg_write(REG_ACK_COALESCE, ack_coalesce);
      reg_write(REG_DUP_THRESH, dup_thresh);
      foreach (addrs[i]) begin
        reg_read(addrs[i], value);
        if (value != values[i])
          tb_error($sformatf("host%0d: register 0x%03h reads 0x%08h after writing 0x%08h", ENGINE, addrs[i], value,
                             values[i]));
      end
      unlock();
      model.cfg[ENGINE].local_mac = local_mac;
      model.cfg[ENGINE].gw_mac = gw_mac;
      model.cfg[ENGINE].local_ip = local_ip;
      model.cfg[ENGINE].udp_port = udp_port;
    endtask

    task cq_setup(input int cq, input int log_size);
      cq_ring_t ring;
      longint unsigned bytes = (64'd1 << log_size) * CQE_BYTES;
      ring.base = store.alloc(bytes, bytes < 4096 ? 4096 : bytes, 0);
      ring.log = log_size;
      ring.consumer = 0;
      store.fill(ring.base, bytes, 8'h00);
      ring.region = store.add_region(ring.base, bytes, $sformatf("CQ %0d ring", cq));
      lock();
      reg_write(REG_CQ_BASE_LO, ring.base[31:0]);
      reg_write(REG_CQ_BASE_HI, ring.base[63:32]);
      reg_write(REG_CQ_LOG, log_size);
      reg_write(REG_CQ_CMD, cq);
      cqs[cq] = ring;
      unlock();
    endtask

    // QP COMMANDS
    // The model learns of the open before QP_CMD, so a doorbell right behind
    // the command finds its entries known.
    task qp_open(input int qpn, input int peer_qpn, input logic [31:0] peer_ip, input int mtu_log,
                 input int sq_log, input int rq_log, input logic [23:0] sq_psn, input logic [23:0] rq_psn,
                 input int scq, input int rcq, input bit expect_accept, output bit accepted,
                 input int early_sends = 0, input longint unsigned early_addr = 0,
                 input longint unsigned early_length = 0);
      qp_rings_t r;
      logic [31:0] status;
      longint unsigned sq_bytes = (64'd1 << sq_log) * WQE_BYTES;
      longint unsigned rq_bytes = (64'd1 << rq_log) * WQE_BYTES;
      r.sq_base = store.alloc(sq_bytes, sq_bytes < 4096 ? 4096 : sq_bytes, 0);
      r.rq_base = store.alloc(rq_bytes, rq_bytes < 4096 ? 4096 : rq_bytes, 0);
      r.sq_log = sq_log;
      r.rq_log = rq_log;
      r.sq_producer = 0;
      r.rq_producer = 0;
      r.sq_outstanding = 0;
      r.rq_outstanding = 0;
      lock();
      reg_write(REG_QP_SQ_BASE_LO, r.sq_base[31:0]);
      reg_write(REG_QP_SQ_BASE_HI, r.sq_base[63:32]);
      reg_write(REG_QP_RQ_BASE_LO, r.rq_base[31:0]);
      reg_write(REG_QP_RQ_BASE_HI, r.rq_base[63:32]);
      reg_write(REG_QP_RING_LOG, {20'd0, 4'(rq_log), 4'd0, 4'(sq_log)});
      reg_write(REG_QP_PEER_QPN, peer_qpn);
      reg_write(REG_QP_PEER_IP, peer_ip);
      reg_write(REG_QP_MTU_LOG, mtu_log);
      reg_write(REG_QP_SQ_PSN, sq_psn);
      reg_write(REG_QP_RQ_PSN, rq_psn);
      reg_write(REG_QP_CQ, {8'd0, 8'(rcq), 8'd0, 8'(scq)});
      if (expect_accept) begin
        if (rings.exists(qpn) && (rings[qpn].sq_outstanding != 0 || rings[qpn].rq_outstanding != 0))
          tb_error($sformatf("host%0d: QP %0d opened with entries outstanding", ENGINE, qpn));
        rings[qpn] = r;
        model.qp_opened(ENGINE, qpn, peer_qpn, peer_ip, mtu_log, sq_psn, rq_psn, scq, rcq);
      end
      if (early_sends > 0) begin
        for (int i = 0; i < early_sends; i++)
          write_send_entry(qpn, 64'hE000_0000 + (ENGINE << 16) + (qpn << 4) + i, early_addr + i * early_length,
                           early_length);
        reg_write_pair(REG_QP_CMD, {QP_CMD_OPEN, 12'd0, 16'(qpn)},
                              REG_SQ_DOORBELL, {4'd0, 12'(qpn), 16'(rings[qpn].sq_producer)});
      end else begin
        reg_write(REG_QP_CMD, {QP_CMD_OPEN, 12'd0, 16'(qpn)});
      end
      reg_read(REG_QP_CMD_STATUS, status);
      unlock();
      accepted = status[0] && !status[1];
      if (status[0] == status[1])
        tb_error($sformatf("host%0d: QP_CMD_STATUS 0x%0h after opening QP %0d", ENGINE, status, qpn));
      if (accepted != expect_accept)
        tb_error($sformatf("host%0d: open of QP %0d %s, expected %s", ENGINE, qpn, accepted ? "accepted" : "refused",
                           expect_accept ? "accepted" : "refused"));
    endtask

    task qp_reset(input int qpn, input bit expect_accept, output bit accepted);
      logic [31:0] status;
      lock();
      reg_write(REG_QP_CMD, {QP_CMD_RESET, 12'd0, 16'(qpn)});
      reg_read(REG_QP_CMD_STATUS, status);
      unlock();
      accepted = status[0] && !status[1];
      if (accepted) model.left_ready[ENGINE] = 1;
      if (status[0] == status[1])
        tb_error($sformatf("host%0d: QP_CMD_STATUS 0x%0h after resetting QP %0d", ENGINE, status, qpn));
      if (accepted != expect_accept)
        tb_error($sformatf("host%0d: reset of QP %0d %s, expected %s", ENGINE, qpn, accepted ? "accepted" : "refused",
                           expect_accept ? "accepted" : "refused"));
    endtask

    task qp_state(input int qpn, output int state, output int status);
      logic [31:0] value;
      lock();
      reg_write(REG_QP_STAT_SEL, qpn);
      reg_read(REG_QP_STAT, value);
      unlock();
      state = value[1:0];
      status = value[6:4];
    endtask

    task qp_error(input int qpn, output bit in_error, output int status);
      int state;
      qp_state(qpn, state, status);
      in_error = state == QP_STATE_ERROR;
    endtask

    // WORK REQUESTS
    // Reserved bytes carry noise, since the engine must ignore them
    function void write_entry(longint unsigned slot_addr, longint unsigned wr_id, longint unsigned addr,
                                        longint unsigned length);
      store.write_le(slot_addr, wr_id, 8);
      store.write_le(slot_addr + 8, addr, 8);
      store.write_le(slot_addr + 16, length, 4);
      for (int i = 20; i < WQE_BYTES; i++) store.write_byte(slot_addr + i, byte'($urandom));
    endfunction

    function void write_send_entry(int qpn, longint unsigned wr_id, longint unsigned addr,
                                             longint unsigned length);
      longint unsigned slot = rings[qpn].sq_producer & ((1 << rings[qpn].sq_log) - 1);
      write_entry(rings[qpn].sq_base + slot * WQE_BYTES, wr_id, addr, length);
      void'(model.post_send(ENGINE, qpn, wr_id, addr, length));
      rings[qpn].sq_producer = (rings[qpn].sq_producer + 1) & 16'hFFFF;
      rings[qpn].sq_outstanding++;
    endfunction

    task wait_ring_room(input int qpn, input bit recv);
      forever begin
        if (!recv && rings[qpn].sq_outstanding < (1 << rings[qpn].sq_log)) break;
        if (recv && rings[qpn].rq_outstanding < (1 << rings[qpn].rq_log)) break;
        @(tick);
      end
    endtask

    task post_send(input int qpn, input longint unsigned wr_id, input longint unsigned addr,
                   input longint unsigned length);
      if (!rings.exists(qpn)) begin
        tb_error($sformatf("host%0d: post_send on QP %0d, never opened", ENGINE, qpn));
        return;
      end
      wait_ring_room(qpn, 0);
      lock();
      write_send_entry(qpn, wr_id, addr, length);
      reg_write(REG_SQ_DOORBELL, {4'd0, 12'(qpn), 16'(rings[qpn].sq_producer)});
      unlock();
    endtask

    task post_recv(input int qpn, input longint unsigned wr_id, input longint unsigned addr,
                   input longint unsigned length);
      longint unsigned slot;
      if (!rings.exists(qpn)) begin
        tb_error($sformatf("host%0d: post_recv on QP %0d, never opened", ENGINE, qpn));
        return;
      end
      wait_ring_room(qpn, 1);
      lock();
      slot = rings[qpn].rq_producer & ((1 << rings[qpn].rq_log) - 1);
      write_entry(rings[qpn].rq_base + slot * WQE_BYTES, wr_id, addr, length);
      void'(model.post_recv(ENGINE, qpn, wr_id, addr, length));
      rings[qpn].rq_producer = (rings[qpn].rq_producer + 1) & 16'hFFFF;
      rings[qpn].rq_outstanding++;
      reg_write(REG_RQ_DOORBELL, {4'd0, 12'(qpn), 16'(rings[qpn].rq_producer)});
      unlock();
    endtask

    // COMPLETIONS
    task try_poll_cq(input int cq, output bit found, output nv_tb_cqe_t c);
      cq_ring_t ring;
      longint unsigned slot;
      longint unsigned addr;
      bit phase;
      found = 0;
      if (!cqs.exists(cq)) return;
      ring = cqs[cq];
      slot = ring.consumer & ((1 << ring.log) - 1);
      addr = ring.base + slot * CQE_BYTES;
      phase = !ring.consumer[ring.log];
      if ((store.read_byte(addr + 31) & 1) != phase) return;
      c = decode_cqe(store, addr);
      c.cq = cq;
      c.slot = ring.consumer & 16'hFFFF;
      cqs[cq].consumer = (ring.consumer + 1) & 16'hFFFF;
      found = 1;
      completions++;
      reg_write(REG_CQ_DOORBELL, {8'd0, 8'(cq), 16'(cqs[cq].consumer)});
    endtask

    task poll_cq(input int cq, output nv_tb_cqe_t c);
      bit found;
      forever begin
        try_poll_cq(cq, found, c);
        if (found) break;
        @(tick);
      end
    endtask

    // Background poller: every completion goes to the model and frees its ring slot
    task run_poller();
      nv_tb_cqe_t c;
      bit found;
      int cq_list[$];
      poll_enable = 1;
      while (poll_enable) begin
        cq_list.delete();
        foreach (cqs[cq]) cq_list.push_back(cq);
        foreach (cq_list[i]) begin
          try_poll_cq(cq_list[i], found, c);
          if (found) begin
            model.completion(ENGINE, c);
            if (rings.exists(c.qpn)) begin
              if (c.recv) rings[c.qpn].rq_outstanding--;
              else rings[c.qpn].sq_outstanding--;
            end
          end
        end
        @(tick);
      end
    endtask

    task cq_stat(input int cq, output bit overrun, output int unsigned producer);
      logic [31:0] value;
      lock();
      reg_write(REG_CQ_STAT_SEL, cq);
      reg_read(REG_CQ_STAT, value);
      unlock();
      overrun = value[0];
      producer = value[31:16];
    endtask

    // Overrun and error flags, producer, and the index where the error stopped the ring
    task cq_state(input int cq, output bit overrun, output bit error, output int unsigned producer,
                  output int unsigned error_index);
      logic [31:0] value;
      logic [31:0] index;
      lock();
      reg_write(REG_CQ_STAT_SEL, cq);
      reg_read(REG_CQ_STAT, value);
      reg_read(REG_CQ_ERR_INDEX, index);
      unlock();
      overrun = value[0];
      error = value[1];
      producer = value[31:16];
      error_index = index;
    endtask

    function int unsigned cq_consumer(int cq);
      return cqs[cq].consumer;
    endfunction

    // COUNTERS
    task read_counters(output int unsigned values[NUM_COUNTERS]);
      logic [31:0] value;
      lock();
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        reg_read(REG_COUNTER_BASE + 16'(4 * i), value);
        values[i] = value;
      end
      unlock();
    endtask

    // Checked register-port rules: unmapped and read-only addresses answer SLVERR
    task check_register_errors();
      logic [31:0] value;
      lock();
      reg_read(16'h0FFC, value, RESP_SLVERR);
      reg_write(16'h0FFC, 32'h1234_5678, RESP_SLVERR);
      reg_write(REG_ID, 32'h0, RESP_SLVERR);
      reg_write(REG_STATUS, 32'h0, RESP_SLVERR);
      reg_read(REG_ID, value);
      if (value != ID_VALUE) tb_error($sformatf("host%0d: ID changed to 0x%08h by a refused write", ENGINE, value));
      unlock();
    endtask

  endclass

endpackage
