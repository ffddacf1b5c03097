`timescale 1ns / 1ps
// Completion writer against a CQ ring model and a host memory model
module tb_host_cmpl;
  import nv_pkg::*;

  localparam nv_cfg_t CFG = NV_CFG_DEFAULT;
  localparam int unsigned NUM_CQ = CFG.num_cq;
  localparam int unsigned TB_CQS = 6;
  localparam int unsigned MAX_JOBS = 16384;
  localparam int unsigned WATCHDOG_CYCLES = 600000;
  localparam logic [63:0] WQE_REGION = 64'hA5C0_0000_4000_0000;
  localparam logic [63:0] RING_REGION = 64'h0000_7F00_0000_0000;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam axi_id_t ID_READ = 6'h31;
  localparam axi_id_t ID_WRITE = 6'h30;

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WATCHDOG_CYCLES)) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // DESIGN
  logic         init_done;
  logic         cq_setup_valid = 1'b0;
  nv_cq_setup_t cq_setup = '0;
  logic         cq_db_valid = 1'b0;
  cqn_t         cq_db_cqn = '0;
  idx_t         cq_db_ci = '0;
  cqn_t         cq_stat_cqn = '0;
  logic         cq_stat_overrun;
  logic         cq_stat_error;
  idx_t         cq_stat_err_idx;
  idx_t         cq_stat_pi;
  logic         job_valid = 1'b0;
  logic         job_ready;
  nv_cpl_job_t  job = '0;
  logic         done_valid;
  nv_cpl_job_t  done;
  logic         err_valid;
  logic         err_ready;
  qpn_t         err_qpn;
  logic         err_send;
  logic         err_first = 1'b0;
  logic         cpl_ar_valid;
  logic         cpl_ar_ready = 1'b0;
  nv_axi_a_t    cpl_ar;
  logic         cpl_r_valid = 1'b0;
  logic         cpl_r_ready;
  nv_axi_r_t    cpl_r = '0;
  logic         cpl_aw_valid;
  logic         cpl_aw_ready = 1'b0;
  nv_axi_a_t    cpl_aw;
  logic         cpl_w_valid;
  logic         cpl_w_ready = 1'b0;
  nv_axi_w_t    cpl_w;
  logic         cpl_b_valid = 1'b0;
  logic         cpl_b_ready;
  nv_axi_b_t    cpl_b = '0;
  logic         cnt_overrun;
  logic         cnt_axi_error;
  logic [1:0]   cnt_cq_error;

  nv_host_cmpl #(
      .CFG(CFG)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (init_done),
      .cq_setup_valid (cq_setup_valid),
      .cq_setup       (cq_setup),
      .cq_db_valid    (cq_db_valid),
      .cq_db_cqn      (cq_db_cqn),
      .cq_db_ci       (cq_db_ci),
      .cq_stat_cqn    (cq_stat_cqn),
      .cq_stat_overrun(cq_stat_overrun),
      .cq_stat_error  (cq_stat_error),
      .cq_stat_err_idx(cq_stat_err_idx),
      .cq_stat_pi     (cq_stat_pi),
      .job_valid      (job_valid),
      .job_ready      (job_ready),
      .job            (job),
      .done_valid     (done_valid),
      .done           (done),
      .err_valid      (err_valid),
      .err_ready      (err_ready),
      .err_qpn        (err_qpn),
      .err_send       (err_send),
      .err_first      (err_first),
      .cpl_ar_valid   (cpl_ar_valid),
      .cpl_ar_ready   (cpl_ar_ready),
      .cpl_ar         (cpl_ar),
      .cpl_r_valid    (cpl_r_valid),
      .cpl_r_ready    (cpl_r_ready),
      .cpl_r          (cpl_r),
      .cpl_aw_valid   (cpl_aw_valid),
      .cpl_aw_ready   (cpl_aw_ready),
      .cpl_aw         (cpl_aw),
      .cpl_w_valid    (cpl_w_valid),
      .cpl_w_ready    (cpl_w_ready),
      .cpl_w          (cpl_w),
      .cpl_b_valid    (cpl_b_valid),
      .cpl_b_ready    (cpl_b_ready),
      .cpl_b          (cpl_b),
      .cnt_overrun    (cnt_overrun),
      .cnt_axi_error  (cnt_axi_error),
      .cnt_cq_error   (cnt_cq_error)
  );

  // TEST KNOBS
  int pct_job = 50;  // chance a new job is offered in a cycle
  int pct_ar_ready = 70;
  int pct_aw_ready = 70;
  int pct_w_ready = 70;
  int pct_r_valid = 80;
  int pct_b_valid = 80;
  int pct_read_back = 30;  // drain jobs, whose wr_id is read from the work entry
  int pct_read_err = 3;
  int pct_write_err = 3;
  int pct_err_ready = 50;
  int pct_consume = 30;
  int lat_min = 4;
  int lat_max = 60;
  int reg_gap_min = 0;  // idle cycles between register writes
  int reg_gap_max = 2;
  bit gen_enable = 1'b0;
  int job_limit = MAX_JOBS;  // jobs offered in all
  int hot_count = TB_CQS;  // jobs go to the first hot_count entries of mix
  int mix[TB_CQS];  // test CQ index order for job targets
  int errors = 0;

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  // HOST MEMORY
  logic [7:0] mem[logic [63:0]];

  function automatic logic [7:0] mem_byte(input logic [63:0] addr);
    return mem.exists(addr) ? mem[addr] : 8'h00;
  endfunction

  // CQ RING MODEL
  // The design checks a job against the consumer index in the order it
  // takes jobs and register writes: a job taken at a clock edge goes before
  // a setup or doorbell presented in the cycle that ends at that edge.
  cqn_t tb_cqn[TB_CQS] = '{8'd0, 8'd1, 8'd7, 8'd100, 8'd200, 8'd255};
  logic [63:0] m_base[TB_CQS];
  int m_size_log[TB_CQS];
  logic [15:0] m_pi[TB_CQS];
  logic [15:0] m_ci[TB_CQS];
  bit m_overrun[TB_CQS];
  // A failed rewrite puts its ring in error from the edge that takes its response: no later
  // write of the ring may start, and entries not yet written are dropped and counted.
  bit m_err[TB_CQS];
  longint m_err_cycle[TB_CQS];  // edge that took the failed response
  logic [15:0] m_err_idx[TB_CQS];  // ring index of the first slot whose rewrite failed
  logic [15:0] sw_ci[TB_CQS];  // consumer position of the software model
  int ring_q[TB_CQS][$];  // entries produced and not yet consumed
  int ring_gen = 0;  // fresh ring bases, never reused

  function automatic int cq_index(input cqn_t cqn);
    for (int i = 0; i < TB_CQS; i++) begin
      if (tb_cqn[i] == cqn) return i;
    end
    return -1;
  endfunction

  // JOB RECORDS
  nv_cpl_job_t        rec_job             [MAX_JOBS];
  logic        [63:0] rec_wrid            [MAX_JOBS];
  logic        [31:0] rec_len             [MAX_JOBS];
  bit                 rec_drop            [MAX_JOBS];
  logic        [63:0] rec_slot            [MAX_JOBS];  // byte address of the entry
  bit                 rec_phase           [MAX_JOBS];
  bit                 rec_rerr            [MAX_JOBS];
  bit                 rec_werr            [MAX_JOBS];
  bit                 rec_first           [MAX_JOBS];  // its error found the QP ready
  bit                 rec_acked           [MAX_JOBS];
  bit                 rec_done            [MAX_JOBS];
  bit                 rec_rewrite         [MAX_JOBS];  // rewrite of a failed write
  logic        [15:0] rec_ring_idx        [MAX_JOBS];  // producer index the entry took
  bit                 rec_killed          [MAX_JOBS];  // allocated, never written: ring in error
  int                 rewrite_next = MAX_JOBS / 2;  // records of rewrites
  int                 rewrites = 0;
  int                 jobs_made = 0;
  int                 jobs_taken = 0;
  int                 jobs_done = 0;
  int                 exp_read_q          [       $];
  int                 exp_write_q         [       $];
  int                 exp_done_q          [       $];
  int                 exp_overruns = 0;
  int                 exp_axi_errors = 0;
  int                 seen_overruns = 0;
  int                 seen_axi_errors = 0;
  int                 drops = 0;
  int                 wraps_seen = 0;
  int                 repeats = 0;  // failed writes of an entry whose QP had already failed
  int                 firsts = 0;  // failed writes rewritten with DMA_ERROR
  int                 lost = 0;  // rewrites that failed too
  int                 ring_errors = 0;  // rings put in error
  int                 exp_cq_errors = 0;
  int                 seen_cq_errors = 0;
  int                 error_drops = 0;  // jobs dropped on taking, their ring in error
  int                 kills = 0;  // allocated entries never written, their ring in error
  int                 fail_slot_left[logic [63:0]];  // forced failures of writes to a slot
  int                 slow_slot[logic [63:0]];  // extra response latency of a rewrite of a slot
  longint             rewrite_start[logic [63:0]];  // edge a rewrite of the slot was first valid
  longint             fail_resp[logic [63:0]];  // edge that took the slot's last failed first write
  longint             last_write_start[TB_CQS];

  // Expected entry, byte i in bits 8i+7:8i
  function automatic logic [255:0] expected_entry(input int n);
    logic [255:0] e;
    logic [ 63:0] wr_id;
    logic [ 31:0] count;
    logic [  7:0] status;
    // A job with wr_id on chip brings it, and a send's posted length, in the job itself.
    wr_id  = !rec_job[n].read_back ? rec_job[n].wr_id : rec_rerr[n] ? 64'd0 : rec_wrid[n];
    count  = (rec_job[n].read_back && !rec_job[n].is_recv) ? (rec_rerr[n] ? 32'd0 : rec_len[n]) :
        rec_job[n].bytes;
    // A read-back entry keeps its status when the read fails
    status = 8'(rec_job[n].status);
    e      = '0;
    for (int i = 0; i < 8; i++) e[8*i+:8] = wr_id[8*i+:8];
    for (int i = 0; i < 4; i++) e[8*(8+i)+:8] = count[8*i+:8];
    e[8*12+:8] = rec_job[n].idx[7:0];
    e[8*13+:8] = rec_job[n].idx[15:8];
    e[8*14+:8] = rec_job[n].qpn[7:0];
    e[8*15+:8] = 8'(rec_job[n].qpn[11:8]);
    e[8*16+:8] = status;
    e[8*17+:8] = 8'(rec_job[n].is_recv);
    e[8*31+:8] = 8'(rec_phase[n]);
    return e;
  endfunction

  function automatic nv_cpl_job_t make_job(input int n);
    nv_cpl_job_t j;
    logic [63:0] wqe;
    logic [63:0] wr_id;
    logic [31:0] length;
    // Most jobs go to two QPs, so one write can hold two entries of a QP
    j.qpn            = ($urandom_range(3, 0) != 0) ? qpn_t'($urandom_range(1, 0)) : qpn_t'($urandom);
    j.cqn            = tb_cqn[mix[$urandom_range(hot_count-1, 0)]];
    j.is_recv        = 1'($urandom);
    j.idx            = idx_t'($urandom);
    wqe              = WQE_REGION + 64'(n) * 64;
    j.wqe_addr       = wqe;
    j.bytes          = $urandom;
    j.read_back      = ($urandom_range(99, 0) < pct_read_back);
    j.status         = nv_status_e'($urandom_range(4, 0));
    wr_id            = {$urandom, $urandom};
    length           = $urandom;
    // The wr_id field of a read-back job carries noise the writer must ignore
    j.wr_id          = j.read_back ? {$urandom, $urandom} : wr_id;
    if (!j.read_back && !j.is_recv) j.bytes = length;
    rec_wrid[n]      = wr_id;
    rec_len[n]       = length;
    for (int i = 0; i < 64; i++) mem[wqe+64'(i)] = 8'($urandom);
    for (int i = 0; i < 8; i++) mem[wqe+64'(i)] = wr_id[8*i+:8];
    for (int i = 0; i < 4; i++) mem[wqe+64'(16+i)] = length[8*i+:8];
    return j;
  endfunction

  task automatic model_take_job(input nv_cpl_job_t j);
    int          n;
    int          c;
    logic [15:0] used;
    logic [15:0] mask;
    n = jobs_taken++;
    c = cq_index(j.cqn);
    if (j !== rec_job[n]) fail("job taken differs from job offered");
    mask = 16'((32'd1 << m_size_log[c]) - 1);
    used = m_pi[c] - m_ci[c];
    rec_rerr[n] = 1'b0;
    rec_killed[n] = 1'b0;
    exp_done_q.push_back(n);
    if (m_err[c] && m_err_cycle[c] <= cycle) begin
      // A ring in error takes no entry: no slot, no overrun, the producer index stays
      rec_drop[n] = 1'b1;
      exp_cq_errors++;
      error_drops++;
      return;
    end
    rec_drop[n] = (32'(used) == (32'd1 << m_size_log[c]));
    if (rec_drop[n]) begin
      m_overrun[c] = 1'b1;
      exp_overruns++;
      drops++;
    end else begin
      rec_slot[n]  = m_base[c] + 64'(m_pi[c] & mask) * 32;
      rec_phase[n] = !m_pi[c][m_size_log[c]];
      rec_ring_idx[n] = m_pi[c];
      if (!rec_phase[n]) wraps_seen++;
      m_pi[c] = m_pi[c] + 1'b1;
      if (j.read_back) exp_read_q.push_back(n);
      exp_write_q.push_back(n);
      ring_q[c].push_back(n);
    end
  endtask

  // REGISTER WRITES
  typedef struct {
    bit          setup;
    int          c;
    logic [63:0] base;
    int          size_log;
    logic [15:0] ci;
  } reg_write_t;

  reg_write_t reg_q       [$];
  int         reg_gap = 0;

  task automatic model_register(input reg_write_t r);
    if (r.setup) begin
      m_base[r.c]     = r.base;
      m_size_log[r.c] = r.size_log;
      m_pi[r.c]       = '0;
      m_ci[r.c]       = '0;
      m_overrun[r.c]  = 1'b0;
      m_err[r.c]      = 1'b0;
      sw_ci[r.c]      = '0;
    end else begin
      m_ci[r.c] = r.ci;
    end
  endtask

  function automatic reg_write_t setup_write(input int c, input int size_log);
    reg_write_t r;
    ring_gen++;
    r.setup    = 1'b1;
    r.c        = c;
    r.size_log = size_log;
    // Low bits of an aligned base are zero; random high bits exercise the adder
    r.base     = RING_REGION + (64'(ring_gen) << 24) + (64'($urandom_range(255, 0)) << 36);
    r.ci       = '0;
    return r;
  endfunction

  // JOBS AND REGISTERS DRIVER
  always @(posedge clk) begin
    if (rst_n) begin
      if (job_valid && job_ready) begin
        model_take_job(job);
      end
      if (cq_setup_valid || cq_db_valid) begin
        model_register(reg_q.pop_front());
      end

      if (!job_valid || job_ready) begin
        if (gen_enable && ($urandom_range(99, 0) < pct_job) && (jobs_made < job_limit)) begin
          rec_job[jobs_made] = make_job(jobs_made);
          job       <= rec_job[jobs_made];
          job_valid <= 1'b1;
          jobs_made++;
        end else begin
          job_valid <= 1'b0;
          job <= nv_cpl_job_t'($bits(
              nv_cpl_job_t
          )'({
            $urandom, $urandom, $urandom, $urandom, $urandom
          }));
        end
      end

      cq_setup_valid <= 1'b0;
      cq_db_valid    <= 1'b0;
      if (reg_gap > 0) begin
        reg_gap--;
      end else if (reg_q.size() > 0) begin
        if (reg_q[0].setup) begin
          cq_setup_valid    <= 1'b1;
          cq_setup.cqn      <= tb_cqn[reg_q[0].c];
          cq_setup.base     <= reg_q[0].base;
          cq_setup.size_log <= 4'(reg_q[0].size_log);
        end else begin
          cq_db_valid <= 1'b1;
          cq_db_cqn   <= tb_cqn[reg_q[0].c];
          cq_db_ci    <= reg_q[0].ci;
        end
        reg_gap = $urandom_range(reg_gap_max, reg_gap_min);
      end
    end
  end

  // SOFTWARE CONSUMER
  // Entries are read from memory once their done is seen, then returned by
  // doorbell. A failed write leaves the slot as it was.
  logic [255:0] slot_image[logic [63:0]];

  task automatic consume(input int c, input int count);
    int           n;
    logic [255:0] want;
    logic [255:0] got;
    for (int k = 0; k < count; k++) begin
      n = ring_q[c].pop_front();
      for (int i = 0; i < 32; i++) got[8*i+:8] = mem_byte(rec_slot[n] + 64'(i));
      want = (rec_werr[n] || rec_killed[n]) ?
          (slot_image.exists(rec_slot[n]) ? slot_image[rec_slot[n]] : '0) : expected_entry(n);
      if (got !== want) begin
        fail($sformatf(
             "CQ %0d entry %0d at %h: memory %h, expected %h",
             tb_cqn[c],
             sw_ci[c],
             rec_slot[n],
             got,
             want
             ));
      end
      sw_ci[c] = sw_ci[c] + 1'b1;
    end
  endtask

  always @(posedge clk) begin
    int c;
    int ready_count;
    if (rst_n && init_done && ($urandom_range(99, 0) < pct_consume)) begin
      c = $urandom_range(TB_CQS - 1, 0);
      ready_count = 0;
      while (ready_count < ring_q[c].size() && rec_done[ring_q[c][ready_count]]) begin
        ready_count++;
      end
      if (ready_count > 0) begin
        consume(c, $urandom_range(ready_count, 1));
        reg_q.push_back('{setup: 1'b0, c: c, base: '0, size_log: 0, ci: sw_ci[c]});
      end
    end
  end

  // DONE AND COUNTERS
  // The error intake takes a failed job's QP in some cycles only. The QP model answers two
  // cycles after an error is taken whether the QP was ready: a QP leaves ready at its first
  // error, a drain job's QP is already draining, and every QP is opened again between rounds.
  bit qp_failed[int];
  bit answer_q = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) err_ready <= 1'b0;
    else err_ready <= ($urandom_range(99, 0) < pct_err_ready);
  end

  always @(posedge clk) begin
    int n;
    answer_q  <= 1'b0;
    err_first <= answer_q;
    if (rst_n) begin
      if (cnt_overrun) seen_overruns++;
      if (cnt_axi_error) seen_axi_errors++;
      seen_cq_errors += int'(cnt_cq_error);
      if (err_valid && !err_ready && done_valid) fail("done while its error waits");
      // A failed write retires with its error and no done; its rewrite brings the done
      if (done_valid || (err_valid && err_ready)) begin
        if (exp_done_q.size() == 0) begin
          fail("done with no job outstanding");
        end else begin
          bit failed_write;
          n = exp_done_q.pop_front();
          // An entry with no write and no drop was dropped for its ring's error
          if (!rec_drop[n] && !rec_acked[n] && !rec_killed[n]) begin
            automatic int c = cq_index(rec_job[n].cqn);
            if (m_err[c] && m_err_cycle[c] <= cycle) begin
              automatic int at[$] = exp_read_q.find_first_index(x) with (x == n);
              if (at.size() > 0) exp_read_q.delete(at[0]);
              kill_entry(n);
            end
          end
          failed_write = !rec_drop[n] && !rec_rewrite[n] && rec_werr[n];
          if (done_valid == failed_write) begin
            fail($sformatf("done_valid %0b for job %0d, whose write failed: %0b", done_valid, n,
                           failed_write));
          end
          if (done !== rec_job[n]) fail($sformatf("done for job %0d differs", n));
          if (!rec_drop[n] && !rec_acked[n] && !rec_killed[n])
            fail($sformatf("done for job %0d before its B", n));
          if (err_valid !== (!rec_drop[n] && !rec_rewrite[n] && (rec_rerr[n] || rec_werr[n])))
            fail($sformatf("err_valid %0b for job %0d", err_valid, n));
          if (err_valid && err_qpn !== rec_job[n].qpn) fail("err_qpn");
          if (err_valid && err_send !== !rec_job[n].is_recv)
            fail($sformatf("err_send %0b for job %0d", err_send, n));
          if (err_valid) begin
            rec_first[n] = !qp_failed.exists(int'(rec_job[n].qpn)) && !rec_job[n].read_back;
            qp_failed[int'(rec_job[n].qpn)] = 1'b1;
            answer_q <= rec_first[n];
          end
          if (rec_rewrite[n] && rec_werr[n]) lost++;
          if (failed_write) begin
            automatic int m = rewrite_next++;
            automatic int c = cq_index(rec_job[n].cqn);
            rec_job[m] = rec_job[n];
            // Only the error that takes the QP out of ready reads DMA_ERROR, so the QP reports
            // its write failure once
            if (rec_first[n]) begin
              rec_job[m].status = ST_DMA_ERROR;
              firsts++;
            end else begin
              repeats++;
            end
            rec_wrid[m] = rec_wrid[n];
            rec_len[m] = rec_len[n];
            rec_slot[m] = rec_slot[n];
            rec_phase[m] = rec_phase[n];
            rec_ring_idx[m] = rec_ring_idx[n];
            rec_killed[m] = 1'b0;
            rec_drop[m] = 1'b0;
            rec_rewrite[m] = 1'b1;
            rec_rerr[m] = 1'b0;
            rec_werr[m] = 1'b0;
            rec_acked[m] = 1'b0;
            rec_done[m] = 1'b0;
            if (rec_job[m].read_back) exp_read_q.push_back(m);
            exp_write_q.push_back(m);
            exp_done_q.push_back(m);
            for (int i = 0; i < ring_q[c].size(); i++) if (ring_q[c][i] == n) ring_q[c][i] = m;
            rewrites++;
          end else begin
            rec_done[n] = 1'b1;
            jobs_done++;
          end
        end
      end
    end
  end

  // An allocated entry whose write never started because its ring went into error. A rewrite
  // is not counted, because its entry was written once.
  task automatic kill_entry(input int n);
    int at[$];
    at = exp_write_q.find_first_index(x) with (x == n);
    if (at.size() == 0) begin
      fail($sformatf("job %0d dropped for a ring error, but its write was expected", n));
      return;
    end
    exp_write_q.delete(at[0]);
    rec_killed[n] = 1'b1;
    kills++;
    if (!rec_rewrite[n]) exp_cq_errors++;
  endtask

  // HOST MEMORY PORT
  typedef struct {
    int     n;
    longint due;
  } resp_t;

  resp_t     read_q            [$];
  resp_t     b_q               [$];  // n counts the entries of the write
  int        b_jobs            [$];  // entries of the writes in b_q, in order
  nv_axi_a_t aw_q              [$];
  longint    aw_start_q        [$];  // edge at which each AW was first seen valid
  bit        aw_seen = 1'b0;
  nv_axi_w_t w_q               [$];
  longint    last_read_due = 0;
  longint    last_b_due = 0;
  int        reads_taken = 0;
  int        writes_taken = 0;
  int        entries_written = 0;

  function automatic longint due_after(input longint previous);
    longint due;
    due = cycle + longint'($urandom_range(lat_max, lat_min));
    return (due > previous) ? due : previous + 1;
  endfunction

  // A write carries the next entries in order, in whole 32-byte strobe groups of consecutive
  // lanes of one line, each entry in the lane of its slot.
  task automatic check_write(input nv_axi_a_t aw, input nv_axi_w_t w, input longint aw_start);
    int          lanes[$];
    int          entries[$];
    int          n;
    logic [31:0] group;
    logic [63:0] line;
    bit          werr;
    if (aw.id !== ID_WRITE || aw.len !== 8'd0) fail("AW id or length");
    if (w.last !== 1'b1) fail("W last");
    for (int lane = 0; lane < 4; lane++) begin
      group = w.strb[32*lane+:32];
      if (group === 32'hFFFF_FFFF) lanes.push_back(lane);
      else if (group !== 32'd0) fail($sformatf("WSTRB %h has a partial entry", w.strb));
    end
    if (lanes.size() == 0) fail("write with no entry strobed");
    foreach (lanes[i]) begin
      if (i > 0 && lanes[i] != lanes[i-1] + 1) fail($sformatf("WSTRB %h skips a lane", w.strb));
      if (exp_write_q.size() == 0) begin
        fail("write with no entry outstanding");
        return;
      end
      // Entries ahead of this one whose ring went into error were dropped unwritten
      forever begin
        automatic int head = exp_write_q[0];
        automatic int hc = cq_index(rec_job[head].cqn);
        if (!m_err[hc] || m_err_cycle[hc] > cycle) break;
        if ((rec_slot[head] & ~64'h7F) == aw.addr && int'(rec_slot[head][6:5]) == lanes[i]) break;
        kill_entry(head);
        if (exp_write_q.size() == 0) begin
          fail("write with no entry outstanding");
          return;
        end
      end
      n    = exp_write_q.pop_front();
      begin
        automatic int c = cq_index(rec_job[n].cqn);
        // The valid rose at the edge before aw_start, which may be the edge of the response
        if (m_err[c] && aw_start > m_err_cycle[c] + 1) begin
          fail($sformatf("job %0d: write to CQ %0d started at cycle %0d, after its ring error at %0d",
                         n, tb_cqn[c], aw_start - 1, m_err_cycle[c]));
        end
      end
      if (rec_rewrite[n]) rewrite_start[rec_slot[n]] = aw_start;
      last_write_start[cq_index(rec_job[n].cqn)] = aw_start;
      line = rec_slot[n] & ~64'h7F;
      if (aw.addr !== line) fail($sformatf("job %0d AW address %h, expected %h", n, aw.addr, line));
      if (int'(rec_slot[n][6:5]) != lanes[i]) begin
        fail($sformatf("job %0d in lane %0d, its slot %h", n, lanes[i], rec_slot[n]));
      end
      if (w.data[256*lanes[i]+:256] !== expected_entry(n)) begin
        fail($sformatf("job %0d entry %h, expected %h", n, w.data[256*lanes[i]+:256],
                       expected_entry(n)));
      end
      entries.push_back(n);
    end
    werr = ($urandom_range(99, 0) < pct_write_err);
    foreach (entries[i]) begin
      if (fail_slot_left.exists(rec_slot[entries[i]]) && fail_slot_left[rec_slot[entries[i]]] > 0) begin
        fail_slot_left[rec_slot[entries[i]]]--;
        werr = 1'b1;
      end
    end
    if (werr) begin
      exp_axi_errors++;
    end else begin
      line = aw.addr;
      for (int i = 0; i < KEEP_W; i++) begin
        if (w.strb[i]) mem[line+64'(i)] = w.data[8*i+:8];
      end
    end
    foreach (entries[i]) begin
      rec_werr[entries[i]] = werr;
      if (!werr) slot_image[rec_slot[entries[i]]] = expected_entry(entries[i]);
      b_jobs.push_back(entries[i]);
    end
    b_q.push_back('{n: entries.size(), due: due_after(last_b_due)});
    foreach (entries[i]) begin
      if (rec_rewrite[entries[i]] && slow_slot.exists(rec_slot[entries[i]])) begin
        b_q[$].due += slow_slot[rec_slot[entries[i]]];
      end
    end
    last_b_due = b_q[$].due;
    writes_taken++;
    entries_written += entries.size();
  endtask

  always @(posedge clk) begin
    int          n;
    logic [63:0] line;
    if (rst_n) begin
      // Handshakes that ended at this edge
      if (cpl_r_valid && !cpl_r_ready) fail("cpl_r_ready low");
      if (cpl_b_valid && !cpl_b_ready) fail("cpl_b_ready low");
      if (cpl_b_valid) begin
        repeat (b_q[0].n) rec_acked[b_jobs.pop_front()] = 1'b1;
        void'(b_q.pop_front());
      end
      if (cpl_r_valid) begin
        void'(read_q.pop_front());
      end
      if (cpl_ar_valid && cpl_ar_ready) begin
        // A rewrite dropped on taking, its ring in error, reads nothing
        while (exp_read_q.size() > 0 && rec_rewrite[exp_read_q[0]] &&
               cpl_ar.addr !== (rec_job[exp_read_q[0]].wqe_addr & ~64'h7F)) begin
          automatic int c = cq_index(rec_job[exp_read_q[0]].cqn);
          if (!m_err[c] || m_err_cycle[c] > cycle) break;
          void'(exp_read_q.pop_front());
        end
        if (exp_read_q.size() == 0) begin
          fail("read with no job outstanding");
        end else begin
          n = exp_read_q.pop_front();
          if (cpl_ar.id !== ID_READ || cpl_ar.len !== 8'd0) fail("AR id or length");
          if (cpl_ar.addr !== (rec_job[n].wqe_addr & ~64'h7F)) begin
            fail($sformatf("job %0d AR address %h", n, cpl_ar.addr));
          end
          read_q.push_back('{n: n, due: due_after(last_read_due)});
          last_read_due = read_q[$].due;
          reads_taken++;
        end
      end
      if (cpl_aw_valid && !aw_seen) aw_start_q.push_back(cycle);
      aw_seen = cpl_aw_valid && !cpl_aw_ready;
      if (cpl_aw_valid && cpl_aw_ready) aw_q.push_back(cpl_aw);
      if (cpl_w_valid && cpl_w_ready) w_q.push_back(cpl_w);
      while (aw_q.size() > 0 && w_q.size() > 0) begin
        check_write(aw_q.pop_front(), w_q.pop_front(), aw_start_q.pop_front());
      end

      // Next cycle
      cpl_ar_ready <= ($urandom_range(99, 0) < pct_ar_ready);
      cpl_aw_ready <= ($urandom_range(99, 0) < pct_aw_ready);
      cpl_w_ready  <= ($urandom_range(99, 0) < pct_w_ready);

      cpl_r_valid  <= 1'b0;
      cpl_r        <= '0;
      if (read_q.size() > 0 && read_q[0].due <= cycle && ($urandom_range(
              99, 0
          ) < pct_r_valid)) begin
        n    = read_q[0].n;
        line = rec_job[n].wqe_addr & ~64'h7F;
        rec_rerr[n] = ($urandom_range(99, 0) < pct_read_err);
        cpl_r_valid <= 1'b1;
        cpl_r.id    <= ID_READ;
        cpl_r.last  <= 1'b1;
        if (rec_rerr[n]) begin
          exp_axi_errors++;
          cpl_r.resp <= RESP_SLVERR;
          cpl_r.data <= {32{$urandom}};
        end else begin
          cpl_r.resp <= AXI_OKAY;
          for (int i = 0; i < KEEP_W; i++) cpl_r.data[8*i+:8] <= mem_byte(line + 64'(i));
        end
      end

      cpl_b_valid <= 1'b0;
      cpl_b       <= '0;
      if (b_q.size() > 0 && b_q[0].due <= cycle && ($urandom_range(99, 0) < pct_b_valid)) begin
        cpl_b_valid <= 1'b1;
        cpl_b.id    <= ID_WRITE;
        cpl_b.resp  <= rec_werr[b_jobs[0]] ? RESP_SLVERR : AXI_OKAY;
        // A failed write that holds a rewrite puts the ring of its first rewrite in error at
        // the edge that takes this response
        for (int i = 0; i < b_q[0].n; i++) begin
          if (rec_werr[b_jobs[i]] && !rec_rewrite[b_jobs[i]]) begin
            fail_resp[rec_slot[b_jobs[i]]] = cycle + 1;
          end
        end
        for (int i = 0; i < b_q[0].n; i++) begin
          automatic int m = b_jobs[i];
          automatic int c = cq_index(rec_job[m].cqn);
          if (rec_werr[m] && rec_rewrite[m]) begin
            if (!m_err[c]) begin
              m_err[c] = 1'b1;
              m_err_cycle[c] = cycle + 1;
              m_err_idx[c] = rec_ring_idx[m];
              ring_errors++;
            end
            break;
          end
        end
      end
    end
  end

  // PHASES
  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // Stop new jobs, let every job finish and the consumer return every entry.
  task automatic quiesce();
    int saved_consume;
    gen_enable = 1'b0;
    saved_consume = pct_consume;
    pct_consume = 100;
    wait_cycles(2);
    while (job_valid || exp_done_q.size() > 0 || reg_q.size() > 0 ||
           cq_db_valid || cq_setup_valid || (ring_q[0].size() + ring_q[1].size() +
           ring_q[2].size() + ring_q[3].size() + ring_q[4].size() + ring_q[5].size()) > 0) begin
      @(posedge clk);
    end
    wait_cycles(4);
    pct_consume = saved_consume;
  endtask

  // CQ_ERR_INDEX reads zero while the error flag is clear
  task automatic check_stat(input cqn_t cqn, input logic [15:0] pi, input bit overrun,
                            input bit error, input logic [15:0] err_idx);
    logic [15:0] want_idx;
    want_idx = error ? err_idx : 16'd0;
    @(posedge clk);
    cq_stat_cqn <= cqn;
    @(posedge clk);
    @(posedge clk);
    if (cq_stat_pi !== pi || cq_stat_overrun !== overrun || cq_stat_error !== error ||
        cq_stat_err_idx !== want_idx) begin
      fail($sformatf(
           "CQ_STAT of CQ %0d: pi %0d overrun %0b error %0b index %0d, expected %0d %0b %0b %0d",
           cqn, cq_stat_pi, cq_stat_overrun, cq_stat_error, cq_stat_err_idx, pi, overrun, error,
           want_idx));
    end
  endtask

  task automatic check_all_stat();
    for (int c = 0; c < TB_CQS; c++) begin
      check_stat(tb_cqn[c], m_pi[c], m_overrun[c], m_err[c], m_err_idx[c]);
    end
    check_stat(8'd2, 16'd0, 1'b0, 1'b0, 16'd0);
    check_stat(8'd254, 16'd0, 1'b0, 1'b0, 16'd0);
  endtask

  // Software sets a ring in error up again once its entries are done
  task automatic setup_rings_in_error();
    for (int c = 0; c < TB_CQS; c++) begin
      if (m_err[c]) reg_q.push_back(setup_write(c, m_size_log[c]));
    end
    quiesce();
  endtask

  task automatic shuffle_mix();
    int pick;
    int held;
    for (int i = TB_CQS - 1; i > 0; i--) begin
      pick = $urandom_range(i, 0);
      held = mix[i];
      mix[i] = mix[pick];
      mix[pick] = held;
    end
  endtask

  task automatic run_round(input int jobs, input int consume, input int hot);
    int target;
    target = jobs_made + jobs;
    pct_consume = consume;
    hot_count = hot;
    shuffle_mix();
    qp_failed.delete();
    // A CQ outside this round's mix is set up again while traffic runs.
    if (hot < TB_CQS) begin
      reg_q.push_back(setup_write(mix[TB_CQS-1], $urandom_range(5, 1)));
    end
    gen_enable = 1'b1;
    while (jobs_made < target) @(posedge clk);
    quiesce();
    check_all_stat();
    setup_rings_in_error();
  endtask

  // RING ERROR CASE
  // Two entries of one ring fail their write. The second one's rewrite is due well before the
  // first rewrite's late response, which fails and puts the ring in error, and three jobs follow.
  // The second rewrite must wait for that response and is then dropped unwritten. By the ring
  // error rule: the index is the first failed slot (4), the three later entries are counted and
  // not written, the second rewrite is not counted, the producer index stays at 6, and CQ_CMD
  // clears the flag and the index.
  task automatic make_jobs(input int count);
    job_limit  = jobs_made + count;
    gen_enable = 1'b1;
    while (jobs_made < job_limit) @(posedge clk);
  endtask

  task automatic ring_error_case();
    localparam int C = 2;
    logic [63:0] base;
    logic [63:0] slot_a;
    logic [63:0] slot_b;
    int          start_errors;
    longint      waited;
    pct_write_err = 0;
    pct_read_err  = 0;
    pct_read_back = 0;
    pct_b_valid   = 100;
    pct_err_ready = 100;
    pct_job       = 100;
    pct_consume   = 100;
    lat_min       = 60;
    lat_max       = 60;
    mix[0]        = C;
    hot_count     = 1;
    reg_q.push_back(setup_write(C, 4));
    quiesce();
    base   = m_base[C];
    slot_a = base + 64'd4 * 32;
    slot_b = base + 64'd5 * 32;

    // Slots 0 to 3 are written
    make_jobs(4);
    quiesce();

    // Slots 4 and 5 fail twice, and the first rewrite's response comes late
    fail_slot_left[slot_a] = 2;
    fail_slot_left[slot_b] = 2;
    slow_slot[slot_a] = 100;
    start_errors = seen_cq_errors;
    make_jobs(1);
    wait_cycles(40);
    make_jobs(1);
    waited = 0;
    while (!m_err[C] && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (!m_err[C]) fail("ring error case: the first rewrite did not fail");
    wait_cycles(4);
    if (!fail_resp.exists(slot_b) || fail_resp[slot_b] + 20 > m_err_cycle[C]) begin
      fail("ring error case: the second write did not fail well ahead of the first rewrite");
    end

    // Three jobs after the error
    make_jobs(3);
    quiesce();
    if (fail_slot_left[slot_a] != 0 || fail_slot_left[slot_b] != 1) begin
      fail("ring error case: forced write failures used other than twice and once");
    end
    if (rewrite_start.exists(slot_b)) begin
      fail("ring error case: the second rewrite was written while the first was unanswered");
    end
    if (seen_cq_errors - start_errors != 3) begin
      fail($sformatf("ring error case: %0d entries counted, expected 3",
                     seen_cq_errors - start_errors));
    end
    if (last_write_start[C] > m_err_cycle[C] + 1) begin
      fail("ring error case: a write of the ring started after its error");
    end
    check_stat(tb_cqn[C], 16'd6, 1'b0, 1'b1, 16'd4);

    // CQ_CMD clears the error, the index and the producer index, and writes start again
    reg_q.push_back(setup_write(C, 4));
    quiesce();
    check_stat(tb_cqn[C], 16'd0, 1'b0, 1'b0, 16'd0);
    make_jobs(1);
    quiesce();
    check_stat(tb_cqn[C], 16'd1, 1'b0, 1'b0, 16'd0);
    if (last_write_start[C] <= m_err_cycle[C] + 1) fail("ring error case: no write after CQ_CMD");
    job_limit = MAX_JOBS;
    hot_count = TB_CQS;
    for (int c = 0; c < TB_CQS; c++) mix[c] = c;
    $display("ring error case: index %0d, %0d entries counted", m_err_idx[C],
             seen_cq_errors - start_errors);
  endtask

  int     seed = 1;
  longint start_cycle;
  int     start_jobs;
  int     rate_jobs;
  int     start_writes;
  int     start_entries;

  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
      process::self().srandom(seed);
    end
    $display("seed %0d", seed);
    for (int c = 0; c < TB_CQS; c++) begin
      mix[c] = c;
      m_pi[c] = '0;
      m_ci[c] = '0;
      sw_ci[c] = '0;
      m_overrun[c] = 1'b0;
      m_size_log[c] = 1;
      m_base[c] = '0;
    end

    // Reset and sweep
    wait_cycles(3);
    rst_n = 1'b1;
    if (job_ready) fail("job_ready before init_done");
    wait_cycles(NUM_CQ + 4);
    if (!init_done) fail("init_done not set after the sweep");
    check_stat(8'd0, 16'd0, 1'b0, 1'b0, 16'd0);
    check_stat(8'd255, 16'd0, 1'b0, 1'b0, 16'd0);

    // Small rings wrap often, the largest checks the top size
    reg_q.push_back(setup_write(0, 1));
    reg_q.push_back(setup_write(1, 2));
    reg_q.push_back(setup_write(2, 3));
    reg_q.push_back(setup_write(3, 4));
    reg_q.push_back(setup_write(4, 6));
    reg_q.push_back(setup_write(5, 15));
    while (reg_q.size() > 0) @(posedge clk);
    wait_cycles(4);

    // Random rounds: full mix, hot single CQ, slow consumer, re-setup
    run_round(600, 40, TB_CQS);
    run_round(400, 60, 1);
    run_round(600, 5, 3);
    run_round(600, 20, 2);
    for (int c = 0; c < TB_CQS - 1; c++) begin
      reg_q.push_back(setup_write(c, $urandom_range(4, 1)));
    end
    quiesce();
    check_all_stat();
    run_round(800, 30, TB_CQS - 1);
    run_round(400, 10, 1);

    // Many failed writes: a QP fails again in later writes, and rewrites fail as well
    pct_write_err = 40;
    run_round(300, 30, TB_CQS);
    pct_write_err = 3;

    ring_error_case();

    // Throughput with no backpressure and no errors
    pct_ar_ready = 100;
    pct_aw_ready = 100;
    pct_w_ready = 100;
    pct_r_valid = 100;
    pct_b_valid = 100;
    pct_read_err = 0;
    pct_write_err = 0;
    pct_err_ready = 100;
    lat_min = 40;
    lat_max = 40;
    pct_job = 100;
    pct_read_back = 0;
    // A register write takes a few cycles on the register port
    reg_gap_min = 3;
    reg_gap_max = 3;
    for (int c = 0; c < TB_CQS; c++) begin
      reg_q.push_back(setup_write(c, 15));
    end
    quiesce();
    hot_count   = TB_CQS;
    pct_consume = 100;
    start_jobs  = jobs_done;
    gen_enable  = 1'b1;
    wait_cycles(200);
    start_cycle = cycle;
    start_jobs  = jobs_done;
    wait_cycles(1000);
    rate_jobs = jobs_done - start_jobs;
    $display("throughput: %0d completions in %0d cycles", rate_jobs, cycle - start_cycle);
    if (rate_jobs * 2 < int'(cycle - start_cycle)) begin
      fail("fewer than one completion every two cycles");
    end
    quiesce();
    check_all_stat();

    // One hot CQ: entries of consecutive slots share a write beat
    hot_count   = 1;
    start_jobs  = jobs_done;
    start_writes = writes_taken;
    start_entries = entries_written;
    gen_enable  = 1'b1;
    wait_cycles(1000);
    quiesce();
    $display("one CQ: %0d completions in %0d writes", entries_written - start_entries,
             writes_taken - start_writes);
    if ((entries_written - start_entries) < 2 * (writes_taken - start_writes)) begin
      fail("fewer than two entries a write on one CQ at full rate");
    end
    check_all_stat();

    // Totals
    wait_cycles(4);
    if (jobs_done != jobs_taken || jobs_taken != jobs_made) fail("jobs lost");
    if (exp_read_q.size() != 0 || exp_write_q.size() != 0) fail("bus transfers missing");
    if (seen_overruns != exp_overruns) begin
      fail($sformatf("overrun pulses %0d, expected %0d", seen_overruns, exp_overruns));
    end
    if (seen_axi_errors != exp_axi_errors) begin
      fail($sformatf("AXI error pulses %0d, expected %0d", seen_axi_errors, exp_axi_errors));
    end
    if (seen_cq_errors != exp_cq_errors) begin
      fail($sformatf("ring error count %0d, expected %0d", seen_cq_errors, exp_cq_errors));
    end
    if (drops == 0 || wraps_seen == 0 || exp_axi_errors == 0 || firsts == 0 || repeats == 0 ||
        lost == 0 || ring_errors == 0 || error_drops == 0) begin
      fail({"stimulus missed drops, wraps, errors, a first or a repeated QP failure, a failed ",
            "rewrite, or an entry dropped for a ring error"});
    end
    if (rewrite_next >= MAX_JOBS) fail("rewrite records overflow");
    $display(
        "cycles %0d, jobs %0d, dropped %0d, second-pass entries %0d, bus errors %0d, rewrites %0d (%0d with DMA_ERROR, %0d of a QP that had failed, %0d failed again), rings in error %0d, entries dropped for it %0d on taking and %0d after allocation, reads %0d, writes %0d of %0d entries",
        cycle, jobs_done, drops, wraps_seen, exp_axi_errors, rewrites, firsts, repeats, lost,
        ring_errors, error_drops, kills, reads_taken, writes_taken, entries_written);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
