// AXI4 slave host memory on a sparse store of 128-byte lines
module nv_tb_axi_mem
  import nv_tb_pkg::*;
#(
  parameter int ENGINE = 0,
  parameter int ID_W = 6
) (
  input  logic              clk,
  input  logic              rst_n,

  input  logic              awvalid,
  output logic              awready,
  input  logic [ID_W-1:0]   awid,
  input  logic [63:0]       awaddr,
  input  logic [7:0]        awlen,
  input  logic [2:0]        awsize,
  input  logic [1:0]        awburst,
  input  logic              wvalid,
  output logic              wready,
  input  logic [1023:0]     wdata,
  input  logic [127:0]      wstrb,
  input  logic              wlast,
  output logic              bvalid,
  input  logic              bready,
  output logic [ID_W-1:0]   bid,
  output logic [1:0]        bresp,
  input  logic              arvalid,
  output logic              arready,
  input  logic [ID_W-1:0]   arid,
  input  logic [63:0]       araddr,
  input  logic [7:0]        arlen,
  input  logic [2:0]        arsize,
  input  logic [1:0]        arburst,
  output logic              rvalid,
  input  logic              rready,
  output logic [ID_W-1:0]   rid,
  output logic [1023:0]     rdata,
  output logic [1:0]        rresp,
  output logic              rlast
);

  localparam logic [1:0] RESP_OKAY   = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int MAX_BURSTS = 64;

  typedef struct {
    int              id;
    longint unsigned addr;
    int              beats;
    longint unsigned ready_cycle;
    bit              error;
    longint unsigned serial;
    int              done;
  } burst_t;

  typedef struct {
    logic [1023:0] data;
    logic [127:0]  strb;
    bit            last;
  } wbeat_t;

  typedef struct {
    burst_t        burst;
    wbeat_t        beats[$];
  } wburst_t;

  nv_tb_store store = get_store(ENGINE);
  bit hold_errors;

  initial void'($value$plusargs("AXI_WR_ERR_HOLD=%d", hold_errors));

  // Fixed latency in cycles, overriding the random range
  initial begin
    int latency;
    if ($value$plusargs("AXI_RD_LAT=%d", latency)) begin
      store.rd_lat_min = latency;
      store.rd_lat_max = latency;
    end
    if ($value$plusargs("AXI_WR_LAT=%d", latency)) begin
      store.wr_lat_min = latency;
      store.wr_lat_max = latency;
    end
  end

  // STATE
  longint unsigned cycle;
  burst_t rd_q[int][$];
  int rd_outstanding;
  int rd_id;
  bit rd_busy;
  wburst_t aw_q[$];
  wbeat_t w_q[$];
  wburst_t b_q[int][$];
  longint unsigned serial;
  longint unsigned rd_returned_serial;
  longint unsigned wr_returned_serial;

  function automatic int rand_range(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit coin(int pct);
    return pct >= 100 || int'($urandom % 100) < pct;
  endfunction

  function automatic bit in_error_range(longint unsigned addr, int beats);
    return store.err_hi > store.err_lo && addr < store.err_hi && addr + beats * LINE_BYTES > store.err_lo;
  endfunction

  // BURST RULES
  function automatic void check_burst(string kind, int id, longint unsigned addr, int len, int size, int burst);
    bit id_ok;
    if (kind == "read") id_ok = id <= 'h21 || id == 'h30 || id == 'h31;
    else id_ok = id == 'h00 || id == 'h30;
    if (!id_ok)
      tb_error($sformatf("axi%0d: %s ID 0x%0h is not in the ID map", ENGINE, kind, id));
    if (size != 7 || burst != 1)
      tb_error($sformatf("axi%0d: %s burst at 0x%0h has size %0d burst type %0d", ENGINE, kind, addr, size, burst));
    if (addr[6:0] != 0)
      tb_error($sformatf("axi%0d: %s address 0x%0h is not aligned to 128 bytes", ENGINE, kind, addr));
    if (len > 31)
      tb_error($sformatf("axi%0d: %s burst at 0x%0h has %0d beats", ENGINE, kind, addr, len + 1));
    if ((addr & 64'hFFF) + (len + 1) * LINE_BYTES > 4096)
      tb_error($sformatf("axi%0d: %s burst at 0x%0h of %0d beats crosses 4 KB", ENGINE, kind, addr, len + 1));
  endfunction

  // CHANNELS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready <= 1'b0;
      arready <= 1'b0;
      bvalid <= 1'b0;
      rvalid <= 1'b0;
      rlast <= 1'b0;
      bid <= '0;
      rid <= '0;
      bresp <= '0;
      rresp <= '0;
      rdata <= '0;
      rd_q.delete();
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      rd_busy = 0;
      rd_outstanding = 0;
    end else begin
      cycle++;
      accept_read();
      accept_write();
      merge_write();
      drive_read();
      drive_write_response();
      arready <= rd_outstanding < MAX_BURSTS && coin(store.ready_pct);
      awready <= aw_q.size() < MAX_BURSTS && coin(store.ready_pct);
      wready <= w_q.size() < MAX_BURSTS * 32 && coin(store.ready_pct);
    end
  end

  task automatic accept_read();
    burst_t b;
    if (!(arvalid && arready)) return;
    check_burst("read", arid, araddr, arlen, arsize, arburst);
    store.rd_bursts++;
    b.id = arid;
    b.addr = {araddr[63:7], 7'd0};
    b.beats = arlen + 1;
    b.ready_cycle = rand_range(store.rd_lat_min, store.rd_lat_max);
    if (store.rd_delay != null) b.ready_cycle = store.rd_delay.latency(b.id, b.addr, b.beats, b.ready_cycle);
    b.ready_cycle += cycle;
    b.error = store.error_range_hit(0, b.id, b.addr, b.beats) || in_error_range(b.addr, b.beats) ||
              store.rd_bursts == store.err_rd_nth;
    b.serial = ++serial;
    b.done = 0;
    rd_q[b.id].push_back(b);
    rd_outstanding++;
  endtask

  task automatic accept_write();
    if (awvalid && awready) begin
      wburst_t w;
      check_burst("write", awid, awaddr, awlen, awsize, awburst);
      store.wr_bursts++;
      w.burst.id = awid;
      w.burst.addr = {awaddr[63:7], 7'd0};
      w.burst.beats = awlen + 1;
      w.burst.error = store.error_range_hit(1, w.burst.id, w.burst.addr, w.burst.beats) ||
                      in_error_range(w.burst.addr, w.burst.beats) || store.wr_bursts == store.err_wr_nth;
      w.burst.serial = ++serial;
      aw_q.push_back(w);
    end
    if (wvalid && wready) begin
      wbeat_t beat;
      beat.data = wdata;
      beat.strb = wstrb;
      beat.last = wlast;
      w_q.push_back(beat);
    end
  endtask

  // Write data waits here until its address has arrived, in AW order
  task automatic merge_write();
    while (aw_q.size() != 0 && w_q.size() != 0) begin
      wbeat_t beat = w_q.pop_front();
      int index = aw_q[0].beats.size();
      bit last = index == aw_q[0].burst.beats - 1;
      if (beat.last != last)
        tb_error($sformatf("axi%0d: WLAST %0d on beat %0d of a %0d-beat burst at 0x%0h", ENGINE, beat.last,
                           index, aw_q[0].burst.beats, aw_q[0].burst.addr));
      if (index != 0 && !last && beat.strb != '1)
        tb_error($sformatf("axi%0d: middle beat %0d of the write at 0x%0h has WSTRB %h", ENGINE, index,
                           aw_q[0].burst.addr, beat.strb));
      aw_q[0].beats.push_back(beat);
      if (last) begin
        wburst_t w = aw_q.pop_front();
        w.burst.ready_cycle = cycle + rand_range(store.wr_lat_min, store.wr_lat_max);
        b_q[w.burst.id].push_back(w);
      end
    end
  endtask

  // With AXI_WR_ERR_HOLD a failed write is not answered until every write
  // error range of the store has failed a write, so that failed writes to
  // several ranges are out together. Later writes of its ID wait behind it.
  function automatic bit response_held(burst_t b);
    if (!hold_errors || !b.error) return 0;
    foreach (store.err_ranges[i])
      if (store.err_ranges[i].write && store.err_ranges[i].hits == 0) return 1;
    return 0;
  endfunction

  // Pick one ready head among the IDs, the oldest when in order
  function automatic int pick_read();
    int ids[$];
    int best = -1;
    foreach (rd_q[id])
      if (rd_q[id].size() != 0 && rd_q[id][0].ready_cycle <= cycle) ids.push_back(id);
    if (ids.size() == 0) return -1;
    if (store.out_of_order) return ids[$urandom % ids.size()];
    foreach (ids[i])
      if (best < 0 || rd_q[ids[i]][0].serial < rd_q[best][0].serial) best = ids[i];
    foreach (rd_q[id])
      if (rd_q[id].size() != 0 && rd_q[id][0].serial < rd_q[best][0].serial) return -1;
    return best;
  endfunction

  function automatic int pick_write_response();
    int ids[$];
    int best = -1;
    foreach (b_q[id])
      if (b_q[id].size() != 0 && b_q[id][0].burst.ready_cycle <= cycle && !response_held(b_q[id][0].burst))
        ids.push_back(id);
    if (ids.size() == 0) return -1;
    if (store.out_of_order) return ids[$urandom % ids.size()];
    foreach (ids[i])
      if (best < 0 || b_q[ids[i]][0].burst.serial < b_q[best][0].burst.serial) best = ids[i];
    foreach (b_q[id])
      if (b_q[id].size() != 0 && b_q[id][0].burst.serial < b_q[best][0].burst.serial) return -1;
    return best;
  endfunction

  task automatic drive_read();
    if (rvalid) begin
      if (!rready) tb_error($sformatf("axi%0d: RREADY low while RVALID is high", ENGINE));
      rd_q[rd_id][0].done++;
      if (rlast) begin
        void'(rd_q[rd_id].pop_front());
        rd_outstanding--;
        rd_busy = 0;
      end else if (store.interleave) begin
        rd_busy = 0;
      end
    end
    rvalid <= 1'b0;
    rlast <= 1'b0;
    if (!rd_busy) begin
      rd_id = pick_read();
      if (rd_id < 0) return;
      rd_busy = 1;
      if (rd_q[rd_id][0].done == 0) begin
        if (rd_q[rd_id][0].serial < rd_returned_serial) store.rd_reordered++;
        else rd_returned_serial = rd_q[rd_id][0].serial;
        if (rd_q[rd_id][0].error) store.rd_errors++;
      end
    end
    if (!coin(store.valid_pct)) return;
    rvalid <= 1'b1;
    rid <= rd_id;
    rdata <= store.read_line((rd_q[rd_id][0].addr >> 7) + rd_q[rd_id][0].done);
    rresp <= rd_q[rd_id][0].error ? RESP_SLVERR : RESP_OKAY;
    rlast <= rd_q[rd_id][0].done == rd_q[rd_id][0].beats - 1;
  endtask

  // Data lands in the store when its response leaves, so a completion written
  // before the data's response shows as missing data.
  task automatic drive_write_response();
    if (bvalid) begin
      if (!bready) tb_error($sformatf("axi%0d: BREADY low while BVALID is high", ENGINE));
    end
    bvalid <= 1'b0;
    if (!coin(store.valid_pct)) return;
    begin
      int id = pick_write_response();
      wburst_t w;
      if (id < 0) return;
      w = b_q[id].pop_front();
      if (w.burst.serial < wr_returned_serial) store.wr_reordered++;
      else wr_returned_serial = w.burst.serial;
      if (w.burst.error) store.wr_errors++;
      else
        foreach (w.beats[i]) begin
          longint unsigned line = (w.burst.addr >> 7) + i;
          string problem = store.check_write(line << 7, w.beats[i].strb);
          if (problem != "") tb_error($sformatf("axi%0d: %s", ENGINE, problem));
          store.write_line(line, w.beats[i].data, w.beats[i].strb);
          if (id == 0) store.placed_bytes += $countones(w.beats[i].strb);
        end
      bvalid <= 1'b1;
      bid <= id;
      bresp <= w.burst.error ? RESP_SLVERR : RESP_OKAY;
    end
  endtask

endmodule
