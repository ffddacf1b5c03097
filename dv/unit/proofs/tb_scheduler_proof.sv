// Random run of the scheduler proof harness with its properties as concurrent assertions
module tb_scheduler_proof;
  import nv_pkg::*;

  logic clk = 1'b0;
  logic notice_valid = 1'b0;
  qpn_t notice_qpn = '0;
  logic dispatch_last = 1'b0;
  logic disp_ok = 1'b0;

  int unsigned cycles = 40000;
  int unsigned failures;
  int unsigned dispatches;
  int unsigned same_cycle;
  int unsigned longest_wait;

  nv_scheduler_formal u_harness (
      .clk          (clk),
      .notice_valid (notice_valid),
      .notice_qpn   (notice_qpn),
      .dispatch_last(dispatch_last),
      .disp_ok      (disp_ok)
  );

  always #5 clk = ~clk;

  function automatic void fail(input string message);
    failures++;
    $error("%s", message);
  endfunction

  // STIMULUS
  // Notice and credit rates change every 2,000 cycles so that both a loaded and a nearly
  // idle scheduler are seen.
  initial begin
    automatic int unsigned notice_pct = 50;
    automatic int unsigned ok_pct = 80;
    void'($value$plusargs("CYCLES=%d", cycles));
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      if (cycle % 2000 == 0) begin
        notice_pct = 10 + $urandom % 90;
        ok_pct = 30 + $urandom % 71;
      end
      notice_valid  <= ($urandom % 100) < notice_pct;
      notice_qpn    <= qpn_t'($urandom % u_harness.NUM_QP);
      dispatch_last <= ($urandom % 100) < 60;
      disp_ok       <= ($urandom % 100) < ok_pct;
    end
    @(negedge clk);
    $display("scheduler proof run: %0d cycles, %0d dispatches, %0d same-QP notice and return, longest wait %0d of %0d",
             cycles, dispatches, same_cycle, longest_wait, u_harness.BOUND);
    if (dispatches < cycles / 8) fail($sformatf("only %0d dispatches in %0d cycles", dispatches, cycles));
    if (same_cycle == 0) fail("a notice and a return never named the same QP in one cycle");
    if (longest_wait < u_harness.BOUND / 2) fail("no queued QP waited half the dispatch bound");
    // A failed assertion also ends the run with an error status, which the runner checks.
    if (failures == 0) $display("PASS");
    $finish;
  end

  // COVERAGE OF THE RUN
  always @(posedge clk) begin
    if (u_harness.rst_n) begin
      dispatches += 32'(u_harness.deq_valid);
      same_cycle += 32'(u_harness.u_dut.in_notice_valid && u_harness.u_dut.in_ret_valid &&
                        u_harness.u_dut.in_notice_idx == u_harness.u_dut.in_ret_idx);
      for (int q = 0; q < u_harness.NUM_QP; q++) begin
        if (u_harness.queued[q] && 32'(u_harness.waited[q]) > longest_wait)
          longest_wait = 32'(u_harness.waited[q]);
      end
    end
  end

endmodule
