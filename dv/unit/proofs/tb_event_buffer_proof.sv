// Random run of the event buffer proof harness with its properties as concurrent assertions
module tb_event_buffer_proof;
  import nv_pkg::*;

  localparam int unsigned SOURCES = 4;  // host, timer, ACK, receive

  logic           clk = 1'b0;
  logic           cred_req_valid = 1'b0;
  nv_credit_req_t cred_req = '0;
  logic           valid [SOURCES];
  logic     [1:0] tag   [SOURCES];
  qpn_t           qpn   [SOURCES];
  logic           rx_credited = 1'b0;
  logic           rx_data = 1'b0;
  logic           deq_valid = 1'b0;
  qpn_t           deq_qpn = '0;
  qpn_t           watch_qp;
  logic     [1:0] watch_entry;

  int unsigned cycles = 40000;
  int unsigned failures;
  int unsigned entered;
  int unsigned dequeued;
  int unsigned refused;
  int unsigned empty_cycles;
  int unsigned merges;

  nv_event_buffer_formal u_harness (
      .clk           (clk),
      .cred_req_valid(cred_req_valid),
      .cred_req      (cred_req),
      .ack_ev_valid  (valid[2]),
      .ack_tag       (tag[2]),
      .ack_qpn       (qpn[2]),
      .rx_ev_valid   (valid[3]),
      .rx_tag        (tag[3]),
      .rx_qpn        (qpn[3]),
      .rx_credited   (rx_credited),
      .rx_data       (rx_data),
      .tmr_ev_valid  (valid[1]),
      .tmr_tag       (tag[1]),
      .tmr_qpn       (qpn[1]),
      .host_ev_valid (valid[0]),
      .host_tag      (tag[0]),
      .host_qpn      (qpn[0]),
      .deq_valid     (deq_valid),
      .deq_qpn       (deq_qpn),
      .watch_qp      (watch_qp),
      .watch_entry   (watch_entry)
  );

  always #5 clk = ~clk;

  function automatic void fail(input string message);
    failures++;
    $error("%s", message);
  endfunction

  initial begin
    for (int s = 0; s < SOURCES; s++) begin
      valid[s] = 1'b0;
      tag[s]   = '0;
      qpn[s]   = '0;
    end
    watch_qp    = qpn_t'($urandom % u_harness.NUM_QP);
    watch_entry = 2'($urandom % u_harness.ENTRIES);
  end

  // STIMULUS
  // A held offer keeps its data, credited events never exceed the credits held, and the
  // tagged events 1 then 2 are offered once each on the watched QP, as the harness assumes.
  function automatic bit held(int s);
    case (s)
      0: return u_harness.host_hold;
      1: return u_harness.tmr_hold;
      2: return u_harness.ack_hold;
      default: return u_harness.rx_hold;
    endcase
  endfunction

  initial begin
    automatic int unsigned offer_pct = 40;
    automatic int unsigned deq_pct = 50;
    void'($value$plusargs("CYCLES=%d", cycles));
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      automatic int unsigned left[] = new[u_harness.NUM_QP];
      automatic bit          offered [3];
      automatic bit          keep [SOURCES];
      @(negedge clk);
      if (cycle % 1000 == 0) begin
        offer_pct = 5 + $urandom % 60;
        deq_pct = 10 + $urandom % 90;
      end
      for (int q = 0; q < u_harness.NUM_QP; q++) left[q] = u_harness.credits[q];
      offered = '{default: 1'b0};
      for (int s = 0; s < SOURCES; s++) begin
        keep[s] = u_harness.rst_n && held(s);
        if (keep[s]) begin
          offered[tag[s]] = 1'b1;
          if (s == 2 || (s == 3 && rx_credited)) left[qpn[s]]--;
        end
      end

      for (int s = 0; s < SOURCES; s++) begin
        if (!keep[s]) begin
          automatic qpn_t       next_qpn = qpn_t'($urandom % u_harness.NUM_QP);
          // ACKs at a third of the rate leave credits for RX_DATA, which merge
          automatic logic       next_valid = ($urandom % 100) < ((s == 2) ? offer_pct / 3 : offer_pct);
          automatic logic       next_credited = (s == 2) || (s == 3 && $urandom % 2);
          automatic logic [1:0] next_tag = '0;
          if (next_credited && left[next_qpn] == 0) begin
            if (s == 2) next_valid = 1'b0;
            next_credited = 1'b0;
          end
          if (next_valid && $urandom % 8 == 0 && (s != 3 || next_credited)) begin
            if (!u_harness.tag_in[1] && !offered[1]) next_tag = 2'd1;
            else if (u_harness.tag_in[1] && !u_harness.tag_in[2] && !offered[2]) next_tag = 2'd2;
            if (next_tag != '0 && next_credited && left[watch_qp] == 0) next_tag = '0;
            if (next_tag != '0) next_qpn = watch_qp;
          end
          if (next_tag != '0) offered[next_tag] = 1'b1;
          if (next_valid && next_credited) left[next_qpn]--;
          valid[s] <= next_valid;
          qpn[s]   <= next_qpn;
          tag[s]   <= next_tag;
          if (s == 3) begin
            rx_credited <= next_valid && next_credited;
            rx_data     <= next_valid && next_credited && next_tag == '0;
          end
        end
      end

      cred_req_valid <= ($urandom % 100) < 50;
      cred_req.qpn   <= qpn_t'($urandom % u_harness.NUM_QP);
      deq_qpn        <= qpn_t'($urandom % u_harness.NUM_QP);
      deq_valid      <= 1'b0;
      begin
        automatic qpn_t pick = qpn_t'($urandom % u_harness.NUM_QP);
        if (u_harness.rst_n && u_harness.dequeuable[pick] != '0 && ($urandom % 100) < deq_pct) begin
          deq_valid <= 1'b1;
          deq_qpn   <= pick;
        end
      end
    end
    @(negedge clk);
    $display("event buffer proof run: %0d cycles, %0d events entered, %0d merged, %0d dequeued, %0d credits refused, %0d cycles with no free entry, tags out %0d %0d",
             cycles, entered, merges, dequeued, refused, empty_cycles, u_harness.tag_out[1], u_harness.tag_out[2]);
    if (merges == 0) fail("no RX_DATA merged");
    if (dequeued < cycles / 20) fail($sformatf("only %0d dequeues in %0d cycles", dequeued, cycles));
    if (refused == 0) fail("no credit was refused");
    if (empty_cycles == 0) fail("the free list never ran empty");
    if (!u_harness.tag_out[1] || !u_harness.tag_out[2]) fail("a tagged event never left");
    // A failed assertion also ends the run with an error status, which the runner checks.
    if (failures == 0) $display("PASS");
    $finish;
  end

  // COVERAGE OF THE RUN
  always @(posedge clk) begin
    if (u_harness.rst_n) begin
      entered += 32'(u_harness.enters);
      dequeued += 32'(deq_valid);
      refused += 32'(u_harness.cred_rsp_valid && !u_harness.cred_rsp_ok);
      empty_cycles += 32'(u_harness.u_dut.free_count == '0 && u_harness.u_dut.reuse_count == '0);
      merges += 32'(u_harness.merge_now);
    end
  end

endmodule
