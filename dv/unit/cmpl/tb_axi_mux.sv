`timescale 1ns / 1ps
// AXI arbiter with five random sources and a random host memory port
module tb_axi_mux;
  import nv_pkg::*;

  localparam int unsigned NUM_SRC = 5;
  localparam int SRC_GEN = 0;
  localparam int SRC_WQ = 1;
  localparam int SRC_CPL_RD = 2;
  localparam int SRC_PL = 3;
  localparam int SRC_CPL_WR = 4;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned STARVE_LIMIT = 64;  // cycles an offered address may wait
  localparam int unsigned BURSTS_PER_SRC = 1600;
  localparam int unsigned MAX_LEN = 7;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint cycle = 0;
  int errors = 0;
  bit probe = 1'b1;  // memory responses held through the first reset, sources idle

  always #5 clk = ~clk;

  // A falling reset edge ahead of the first clock edge, so every flop starts known
  initial #1 rst_n = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > longint'(WATCHDOG_CYCLES)) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  // DESIGN
  logic                     ar_valid             [3] = '{default: 1'b0};
  logic                     ar_ready             [3];
  nv_axi_a_t                ar                   [3] = '{default: '0};
  logic                     r_valid              [3];
  nv_axi_r_t                r                    [3];
  logic                     aw_valid             [2] = '{default: 1'b0};
  logic                     aw_ready             [2];
  nv_axi_a_t                aw                   [2] = '{default: '0};
  logic                     w_valid              [2] = '{default: 1'b0};
  logic                     w_ready              [2];
  nv_axi_w_t                w                    [2] = '{default: '0};
  logic                     b_valid              [2];
  nv_axi_b_t                b                    [2];

  logic                     m_axi_awvalid;
  logic                     m_axi_awready = 1'b0;
  logic      [AXI_ID_W-1:0] m_axi_awid;
  logic      [  ADDR_W-1:0] m_axi_awaddr;
  logic      [         7:0] m_axi_awlen;
  logic      [         2:0] m_axi_awsize;
  logic      [         1:0] m_axi_awburst;
  logic                     m_axi_wvalid;
  logic                     m_axi_wready = 1'b0;
  logic      [  DATA_W-1:0] m_axi_wdata;
  logic      [  KEEP_W-1:0] m_axi_wstrb;
  logic                     m_axi_wlast;
  // verilator lint_off MULTIDRIVEN
  // The responses are driven by reset_probe while probe is set and by the memory model's block,
  // which does nothing while probe is set, after it; the two never drive in the same cycle.
  logic                     m_axi_bvalid = 1'b0;
  logic                     m_axi_bready;
  logic      [AXI_ID_W-1:0] m_axi_bid = '0;
  logic      [         1:0] m_axi_bresp = '0;
  logic                     m_axi_arvalid;
  logic                     m_axi_arready = 1'b0;
  logic      [AXI_ID_W-1:0] m_axi_arid;
  logic      [  ADDR_W-1:0] m_axi_araddr;
  logic      [         7:0] m_axi_arlen;
  logic      [         2:0] m_axi_arsize;
  logic      [         1:0] m_axi_arburst;
  logic                     m_axi_rvalid = 1'b0;
  logic                     m_axi_rready;
  logic      [AXI_ID_W-1:0] m_axi_rid = '0;
  logic      [  DATA_W-1:0] m_axi_rdata = '0;
  logic      [         1:0] m_axi_rresp = '0;
  logic                     m_axi_rlast = 1'b0;
  // verilator lint_on MULTIDRIVEN

  nv_axi_mux dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .gen_ar_valid (ar_valid[SRC_GEN]),
      .gen_ar_ready (ar_ready[SRC_GEN]),
      .gen_ar       (ar[SRC_GEN]),
      .gen_r_valid  (r_valid[SRC_GEN]),
      .gen_r_ready  (1'b1),
      .gen_r        (r[SRC_GEN]),
      .wq_ar_valid  (ar_valid[SRC_WQ]),
      .wq_ar_ready  (ar_ready[SRC_WQ]),
      .wq_ar        (ar[SRC_WQ]),
      .wq_r_valid   (r_valid[SRC_WQ]),
      .wq_r_ready   (1'b1),
      .wq_r         (r[SRC_WQ]),
      .cpl_ar_valid (ar_valid[SRC_CPL_RD]),
      .cpl_ar_ready (ar_ready[SRC_CPL_RD]),
      .cpl_ar       (ar[SRC_CPL_RD]),
      .cpl_r_valid  (r_valid[SRC_CPL_RD]),
      .cpl_r_ready  (1'b1),
      .cpl_r        (r[SRC_CPL_RD]),
      .pl_aw_valid  (aw_valid[0]),
      .pl_aw_ready  (aw_ready[0]),
      .pl_aw        (aw[0]),
      .pl_w_valid   (w_valid[0]),
      .pl_w_ready   (w_ready[0]),
      .pl_w         (w[0]),
      .pl_b_valid   (b_valid[0]),
      .pl_b_ready   (1'b1),
      .pl_b         (b[0]),
      .cpl_aw_valid (aw_valid[1]),
      .cpl_aw_ready (aw_ready[1]),
      .cpl_aw       (aw[1]),
      .cpl_w_valid  (w_valid[1]),
      .cpl_w_ready  (w_ready[1]),
      .cpl_w        (w[1]),
      .cpl_b_valid  (b_valid[1]),
      .cpl_b_ready  (1'b1),
      .cpl_b        (b[1]),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast)
  );

  // TEST KNOBS
  int pct_offer = 40;
  int pct_w_offer = 70;
  int pct_arready = 60;
  int pct_awready = 60;
  int pct_wready = 60;
  int pct_rvalid = 70;
  int pct_bvalid = 70;
  int lat_max = 30;

  // BURST RECORDS
  // The address carries a unique tag above the 4 KB page, so every beat and
  // response can be traced to the burst that asked for it.
  int unsigned next_tag = 1;

  function automatic logic [63:0] tag_addr(input int unsigned tag, input int first_beat);
    return (64'(tag) << 12) | (64'(first_beat) << BEAT_LOG);
  endfunction

  function automatic int unsigned addr_tag(input logic [63:0] addr);
    return int'(addr >> 12);
  endfunction

  function automatic logic [DATA_W-1:0] read_pattern(input logic [63:0] addr, input int beat);
    logic [DATA_W-1:0] d;
    for (int i = 0; i < DATA_W / 64; i++) d[64*i+:64] = addr + 64'(beat * 128) + 64'(i * 7919);
    return d;
  endfunction

  function automatic logic [DATA_W-1:0] write_pattern(input int src, input int unsigned tag,
                                                      input int beat);
    logic [DATA_W-1:0] d;
    for (int i = 0; i < DATA_W / 64; i++) d[64*i+:64] = {8'(src), 24'(beat), 32'(tag)} ^ 64'(i);
    return d;
  endfunction

  function automatic nv_axi_a_t new_address(input axi_id_t id);
    nv_axi_a_t a;
    int        len;
    len    = $urandom_range(MAX_LEN, 0);
    a.id   = id;
    a.len  = 8'(len);
    a.addr = tag_addr(next_tag++, $urandom_range(31 - len, 0));
    return a;
  endfunction

  // READ SOURCES
  nv_axi_a_t rd_sent[3][$];  // by source, accepted by the arbiter, in order
  int rd_beat[3][int];  // by source and ID: beats of the head burst received
  int rd_made[3] = '{default: 0};
  int rd_closed[3] = '{default: 0};
  int rd_wait[3] = '{default: 0};

  function automatic axi_id_t read_id(input int src);
    case (src)
      SRC_GEN: return axi_id_t'($urandom_range(47, 0));
      SRC_WQ:  return AXI_ID_WQE_FETCH;
      default: return AXI_ID_WRID_READ;
    endcase
  endfunction

  // Head burst of one ID among the source's bursts in flight
  function automatic int find_burst(input int src, input axi_id_t id);
    for (int i = 0; i < rd_sent[src].size(); i++) begin
      if (rd_sent[src][i].id == id) return i;
    end
    return -1;
  endfunction

  always @(posedge clk) begin
    int k;
    int beat;
    if (rst_n && !probe) begin
      for (int src = 0; src < 3; src++) begin
        if (ar_valid[src] && ar_ready[src]) begin
          rd_sent[src].push_back(ar[src]);
          rd_wait[src] = 0;
        end else if (ar_valid[src]) begin
          rd_wait[src]++;
          if (rd_wait[src] > int'(STARVE_LIMIT)) fail($sformatf("read source %0d starved", src));
        end

        if (r_valid[src]) begin
          k = find_burst(src, r[src].id);
          if (k < 0) begin
            fail($sformatf("source %0d got read data for ID %h it never asked for", src, r[src].id
                 ));
          end else begin
            beat = rd_beat[src].exists(r[src].id) ? rd_beat[src][r[src].id] : 0;
            if (r[src].data !== read_pattern(rd_sent[src][k].addr, beat)) begin
              fail($sformatf("source %0d ID %h beat %0d data", src, r[src].id, beat));
            end
            if (r[src].last !== (beat == int'(rd_sent[src][k].len))) fail("rlast");
            if (r[src].resp !== AXI_OKAY) fail("rresp");
            if (r[src].last) begin
              rd_sent[src].delete(k);
              rd_beat[src][r[src].id] = 0;
              rd_closed[src]++;
            end else begin
              rd_beat[src][r[src].id] = beat + 1;
            end
          end
        end

        if (!ar_valid[src] || ar_ready[src]) begin
          if (rd_made[src] < int'(BURSTS_PER_SRC) && $urandom_range(99, 0) < pct_offer) begin
            ar_valid[src] <= 1'b1;
            ar[src]       <= new_address(read_id(src));
            rd_made[src]++;
          end else begin
            ar_valid[src] <= 1'b0;
            ar[src]       <= nv_axi_a_t'({$urandom, $urandom, $urandom});
          end
        end
      end
    end
  end

  // WRITE SOURCES
  nv_axi_a_t wr_aw_q[2][$];  // bursts not yet offered on AW
  int wr_beats[2][$];  // per burst beats still to offer on W, in order
  int wr_tags[2][$];
  int wr_b_due[2] = '{default: 0};  // write responses still to come
  int wr_made[2] = '{default: 0};
  int wr_closed[2] = '{default: 0};
  int wr_beat[2] = '{default: 0};
  int wr_wait[2] = '{default: 0};

  function automatic int wr_src_id(input int port);
    return (port == 0) ? SRC_PL : SRC_CPL_WR;
  endfunction

  always @(posedge clk) begin
    nv_axi_a_t a;
    if (rst_n && !probe) begin
      for (int port = 0; port < 2; port++) begin
        if (b_valid[port]) begin
          if (b[port].id !== ((port == 0) ? AXI_ID_PLACEMENT : AXI_ID_CQE_WRITE)) begin
            fail($sformatf("write port %0d got a response for ID %h", port, b[port].id));
          end
          if (wr_b_due[port] == 0) fail($sformatf("write port %0d: response with none due", port));
          wr_b_due[port]--;
          wr_closed[port]++;
        end

        if (aw_valid[port] && aw_ready[port]) begin
          void'(wr_aw_q[port].pop_front());
          wr_b_due[port]++;
          wr_wait[port] = 0;
        end else if (aw_valid[port]) begin
          wr_wait[port]++;
          if (wr_wait[port] > int'(STARVE_LIMIT)) fail($sformatf("write port %0d starved", port));
        end
        if (w_valid[port] && w_ready[port]) begin
          if (w[port].last) begin
            void'(wr_tags[port].pop_front());
            void'(wr_beats[port].pop_front());
            wr_beat[port] = 0;
          end else begin
            wr_beat[port]++;
          end
        end

        if (wr_made[port] < int'(BURSTS_PER_SRC) && wr_tags[port].size() < 6 && $urandom_range(
                99, 0
            ) < pct_offer) begin
          a = new_address((port == 0) ? AXI_ID_PLACEMENT : AXI_ID_CQE_WRITE);
          wr_aw_q[port].push_back(a);
          wr_tags[port].push_back(addr_tag(a.addr));
          wr_beats[port].push_back(int'(a.len) + 1);
          wr_made[port]++;
        end

        if (!aw_valid[port] || aw_ready[port]) begin
          if (wr_aw_q[port].size() > 0 && $urandom_range(99, 0) < pct_w_offer) begin
            aw_valid[port] <= 1'b1;
            aw[port]       <= wr_aw_q[port][0];
          end else begin
            aw_valid[port] <= 1'b0;
          end
        end

        if (!w_valid[port] || w_ready[port]) begin
          if (wr_tags[port].size() > 0 && $urandom_range(99, 0) < pct_w_offer) begin
            w_valid[port] <= 1'b1;
            w[port].data  <= write_pattern(wr_src_id(port), wr_tags[port][0], wr_beat[port]);
            w[port].strb  <= {$urandom, $urandom, $urandom, $urandom};
            w[port].last  <= (wr_beat[port] == wr_beats[port][0] - 1);
          end else begin
            w_valid[port] <= 1'b0;
          end
        end
      end
    end
  end

  // HOST MEMORY PORT
  typedef struct {
    nv_axi_a_t a;
    longint    due;
    int        beat;
  } slave_burst_t;

  slave_burst_t rd_q       [$];
  nv_axi_a_t    aw_got     [$];
  nv_axi_w_t    w_got      [$];
  slave_burst_t b_q        [$];
  int           w_beat = 0;

  // First burst of its ID in a list, so each ID stays in order
  function automatic bit first_read_of_id(input int k);
    for (int i = 0; i < k; i++) begin
      if (rd_q[i].a.id == rd_q[k].a.id) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit first_b_of_id(input int k);
    for (int i = 0; i < k; i++) begin
      if (b_q[i].a.id == b_q[k].a.id) return 1'b0;
    end
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    int           pick;
    int           src;
    nv_axi_a_t    a;
    slave_burst_t sb;
    if (rst_n && !probe) begin
      if (m_axi_arvalid && (m_axi_arsize !== 3'd7 || m_axi_arburst !== 2'b01)) fail("AR size");
      if (m_axi_awvalid && (m_axi_awsize !== 3'd7 || m_axi_awburst !== 2'b01)) fail("AW size");
      if (m_axi_arvalid && m_axi_arready) begin
        sb.a.id   = m_axi_arid;
        sb.a.addr = m_axi_araddr;
        sb.a.len  = m_axi_arlen;
        sb.due    = cycle + longint'($urandom_range(lat_max, 1));
        sb.beat   = 0;
        rd_q.push_back(sb);
      end
      if (m_axi_rvalid && m_axi_rready) begin
        for (int i = 0; i < rd_q.size(); i++) begin
          if (rd_q[i].a.id == m_axi_rid && first_read_of_id(i)) begin
            if (m_axi_rlast) rd_q.delete(i);
            else rd_q[i].beat++;
            break;
          end
        end
      end
      if (m_axi_awvalid && m_axi_awready) begin
        a.id   = m_axi_awid;
        a.addr = m_axi_awaddr;
        a.len  = m_axi_awlen;
        aw_got.push_back(a);
      end
      if (m_axi_wvalid && m_axi_wready) begin
        w_got.push_back('{data: m_axi_wdata, strb: m_axi_wstrb, last: m_axi_wlast});
      end
      if (m_axi_bvalid && m_axi_bready) begin
        for (int i = 0; i < b_q.size(); i++) begin
          if (b_q[i].a.id == m_axi_bid && first_b_of_id(i)) begin
            b_q.delete(i);
            break;
          end
        end
      end

      // W beats must follow the granted addresses in order
      while (aw_got.size() > 0 && w_got.size() > 0) begin
        src = (aw_got[0].id == AXI_ID_PLACEMENT) ? SRC_PL : SRC_CPL_WR;
        if (w_got[0].data !== write_pattern(src, addr_tag(aw_got[0].addr), w_beat)) begin
          fail($sformatf("W beat %0d does not belong to the burst at %h", w_beat, aw_got[0].addr));
        end
        if (w_got[0].last !== (w_beat == int'(aw_got[0].len))) fail("wlast");
        void'(w_got.pop_front());
        if (w_beat == int'(aw_got[0].len)) begin
          sb.a = aw_got.pop_front();
          sb.due = cycle + longint'($urandom_range(lat_max, 1));
          sb.beat = 0;
          b_q.push_back(sb);
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end

      // Ready and response drive for the next cycle
      m_axi_arready <= ($urandom_range(99, 0) < pct_arready);
      m_axi_awready <= ($urandom_range(99, 0) < pct_awready);
      m_axi_wready  <= ($urandom_range(99, 0) < pct_wready);

      if (!m_axi_rvalid || m_axi_rready) begin
        m_axi_rvalid <= 1'b0;
        pick = -1;
        if (rd_q.size() > 0 && $urandom_range(99, 0) < pct_rvalid) begin
          pick = $urandom_range(rd_q.size() - 1, 0);
          while (pick >= 0 && !(first_read_of_id(pick) && rd_q[pick].due <= cycle)) pick--;
        end
        if (pick >= 0) begin
          // The beat counter is advanced when the beat is taken.
          m_axi_rvalid <= 1'b1;
          m_axi_rid    <= rd_q[pick].a.id;
          m_axi_rdata  <= read_pattern(rd_q[pick].a.addr, rd_q[pick].beat);
          m_axi_rresp  <= AXI_OKAY;
          m_axi_rlast  <= (rd_q[pick].beat == int'(rd_q[pick].a.len));
        end
      end

      if (!m_axi_bvalid || m_axi_bready) begin
        m_axi_bvalid <= 1'b0;
        pick = -1;
        if (b_q.size() > 0 && $urandom_range(99, 0) < pct_bvalid) begin
          pick = $urandom_range(b_q.size() - 1, 0);
          while (pick >= 0 && !(first_b_of_id(pick) && b_q[pick].due <= cycle)) pick--;
        end
        if (pick >= 0) begin
          m_axi_bvalid <= 1'b1;
          m_axi_bid    <= b_q[pick].a.id;
          m_axi_bresp  <= AXI_OKAY;
        end
      end
    end
  end

  // RESPONSES HELD THROUGH RESET
  // A read beat and a write response are offered from the first reset cycle. Neither may be
  // taken while rst_n is low, and both must reach their source after reset.
  localparam logic [63:0] PROBE_ADDR = 64'h0000_0FFF_F000;
  localparam logic [1:0] AXI_SLVERR = 2'b10;

  task automatic reset_probe();
    int reset_cycles = $urandom_range(12, 3);
    int edges = 0;
    bit r_taken = 1'b0;
    bit b_taken = 1'b0;
    bit r_seen = 1'b0;
    bit b_seen = 1'b0;
    m_axi_rvalid = 1'b1;
    m_axi_rid    = AXI_ID_WQE_FETCH;
    m_axi_rdata  = read_pattern(PROBE_ADDR, 0);
    m_axi_rresp  = AXI_OKAY;
    m_axi_rlast  = 1'b1;
    m_axi_bvalid = 1'b1;
    m_axi_bid    = AXI_ID_CQE_WRITE;
    m_axi_bresp  = AXI_SLVERR;
    repeat (reset_cycles) begin
      @(posedge clk);
      if (m_axi_rready !== 1'b0 || m_axi_bready !== 1'b0) begin
        fail($sformatf("rready %b bready %b in reset", m_axi_rready, m_axi_bready));
      end
      @(negedge clk);
    end
    rst_n = 1'b1;
    while (!(r_seen && b_seen) && edges < 8) begin
      @(posedge clk);
      edges++;
      if (r_valid[SRC_WQ]) begin
        r_seen = 1'b1;
        if (!r_taken) fail("read beat reached its source before it was taken");
        if (r[SRC_WQ].data !== read_pattern(PROBE_ADDR, 0) || r[SRC_WQ].resp !== AXI_OKAY ||
            r[SRC_WQ].last !== 1'b1 || r[SRC_WQ].id !== AXI_ID_WQE_FETCH) begin
          fail("read beat held through reset reached its source changed");
        end
      end
      if (b_valid[1]) begin
        b_seen = 1'b1;
        if (!b_taken) fail("write response reached its source before it was taken");
        if (b[1].id !== AXI_ID_CQE_WRITE || b[1].resp !== AXI_SLVERR) begin
          fail("write response held through reset reached its source changed");
        end
      end
      if (r_valid[SRC_GEN] || r_valid[SRC_CPL_RD] || b_valid[0]) fail("held response misrouted");
      if (m_axi_rvalid && m_axi_rready) begin
        if (edges != 2) fail($sformatf("read beat taken at edge %0d after reset, expected 2", edges));
        r_taken = 1'b1;
        m_axi_rvalid <= 1'b0;
      end
      if (m_axi_bvalid && m_axi_bready) begin
        if (edges != 2) fail($sformatf("write response taken at edge %0d after reset, expected 2", edges));
        b_taken = 1'b1;
        m_axi_bvalid <= 1'b0;
      end
    end
    if (!r_seen || !b_seen) fail("responses held through reset never reached their sources");
    @(negedge clk);
    rst_n = 1'b0;
    probe = 1'b0;
  endtask

  // SEQUENCE
  int seed = 1;

  function automatic bit all_closed();
    for (int src = 0; src < 3; src++) begin
      if (rd_closed[src] != int'(BURSTS_PER_SRC)) return 1'b0;
    end
    for (int port = 0; port < 2; port++) begin
      if (wr_closed[port] != int'(BURSTS_PER_SRC)) return 1'b0;
    end
    return 1'b1;
  endfunction

  initial begin
    if ($value$plusargs("seed=%d", seed)) process::self().srandom(seed);
    $display("seed %0d", seed);
    reset_probe();
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    // Random rates, then every source offering every cycle for fairness
    repeat (1200) @(posedge clk);
    pct_offer   = 100;
    pct_w_offer = 100;
    repeat (1500) @(posedge clk);
    pct_offer   = 60;
    pct_arready = 100;
    pct_awready = 100;
    pct_wready  = 100;
    pct_rvalid  = 100;
    pct_bvalid  = 100;
    while (!all_closed()) @(posedge clk);
    repeat (50) @(posedge clk);

    if (rd_q.size() != 0 || b_q.size() != 0 || aw_got.size() != 0 || w_got.size() != 0) begin
      fail("memory port still holds transfers");
    end
    for (int src = 0; src < 3; src++) begin
      if (rd_sent[src].size() != 0) fail($sformatf("source %0d reads outstanding", src));
    end
    for (int port = 0; port < 2; port++) begin
      if (wr_b_due[port] != 0) fail($sformatf("write port %0d responses outstanding", port));
    end
    $display("cycles %0d, reads %0d %0d %0d, writes %0d %0d", cycle, rd_closed[0], rd_closed[1],
             rd_closed[2], wr_closed[0], wr_closed[1]);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
