// AXI4 host memory for the host interface testbench
module tb_host_mem #(
    parameter int ID_W = 6
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic            awvalid,
    output logic            awready,
    input  logic [ID_W-1:0] awid,
    input  logic [    63:0] awaddr,
    input  logic [     7:0] awlen,
    input  logic [     2:0] awsize,
    input  logic [     1:0] awburst,
    input  logic            wvalid,
    output logic            wready,
    input  logic [  1023:0] wdata,
    input  logic [   127:0] wstrb,
    input  logic            wlast,
    output logic            bvalid,
    input  logic            bready,
    output logic [ID_W-1:0] bid,
    output logic [     1:0] bresp,
    input  logic            arvalid,
    output logic            arready,
    input  logic [ID_W-1:0] arid,
    input  logic [    63:0] araddr,
    input  logic [     7:0] arlen,
    input  logic [     2:0] arsize,
    input  logic [     1:0] arburst,
    output logic            rvalid,
    input  logic            rready,
    output logic [ID_W-1:0] rid,
    output logic [  1023:0] rdata,
    output logic [     1:0] rresp,
    output logic            rlast
);

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  typedef struct {
    logic [ID_W-1:0] id;
    longint unsigned addr;
    int              beats;
    longint unsigned due;
    bit              error;
  } burst_t;

  // STORE AND KNOBS
  logic            [1023:0] lines            [longint unsigned];
  longint unsigned          bad_lo           [$];
  longint unsigned          bad_hi           [$];
  bit                       bad_once         [$];  // range removed after its first error
  int                       ready_pct = 80;
  int                       latency_min = 4;
  int                       latency_max = 40;
  int                       gap_pct = 10;
  longint unsigned          cycle;
  longint unsigned          reads;
  longint unsigned          writes;
  longint unsigned          errors;
  longint unsigned          bad_bursts;  // bursts with at least one error response

  function automatic bit is_bad(longint unsigned addr);
    foreach (bad_lo[i]) begin
      if (addr >= bad_lo[i] && addr < bad_hi[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Called once per error response returned
  function automatic void used_bad(longint unsigned addr);
    foreach (bad_lo[i]) begin
      if (addr >= bad_lo[i] && addr < bad_hi[i] && bad_once[i]) begin
        bad_lo.delete(i);
        bad_hi.delete(i);
        bad_once.delete(i);
        return;
      end
    end
  endfunction

  function automatic void add_bad(longint unsigned lo, longint unsigned hi, bit once = 1'b0);
    bad_lo.push_back(lo);
    bad_hi.push_back(hi);
    bad_once.push_back(once);
  endfunction

  function automatic void clear_bad();
    bad_lo.delete();
    bad_hi.delete();
    bad_once.delete();
  endfunction

  function automatic logic [1023:0] line(longint unsigned addr);
    longint unsigned key = addr >> 7;
    if (lines.exists(key)) return lines[key];
    return '0;
  endfunction

  function automatic void poke8(longint unsigned addr, logic [7:0] value);
    logic [1023:0] data = line(addr);
    data[(addr%128)*8+:8] = value;
    lines[addr>>7] = data;
  endfunction

  function automatic logic [7:0] peek8(longint unsigned addr);
    logic [1023:0] data = line(addr);
    return data[(addr%128)*8+:8];
  endfunction

  function automatic void poke(longint unsigned addr, longint unsigned value, int bytes);
    for (int i = 0; i < bytes; i++) poke8(addr + i, value[i*8+:8]);
  endfunction

  function automatic longint unsigned peek(longint unsigned addr, int bytes);
    longint unsigned value = 0;
    for (int i = 0; i < bytes; i++) value[i*8+:8] = peek8(addr + i);
    return value;
  endfunction

  function automatic void check_burst(string kind, longint unsigned addr, int len, logic [2:0] size,
                                      logic [1:0] burst);
    if (addr % 128 != 0) $error("%s address %h not 128-byte aligned", kind, addr);
    if (size != 3'd7) $error("%s size %0d, expected 7", kind, size);
    if (burst != 2'b01) $error("%s burst type %0d, expected INCR", kind, burst);
    if (len > 31) $error("%s of %0d beats", kind, len + 1);
    if ((addr % 4096) / 128 + len >= 32)
      $error("%s at %h of %0d beats crosses 4 KB", kind, addr, len + 1);
  endfunction

  // READS
  burst_t rq     [$];
  int     r_beat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq.delete();
      arready <= 1'b0;
      rvalid  <= 1'b0;
      rlast   <= 1'b0;
      rid     <= '0;
      rdata   <= '0;
      rresp   <= OKAY;
      r_beat = 0;
      cycle  = 0;
    end else begin
      cycle++;
      if (arvalid && arready) begin
        burst_t b;
        check_burst("read", araddr, arlen, arsize, arburst);
        b.id    = arid;
        b.addr  = araddr;
        b.beats = arlen + 1;
        b.due   = cycle + $urandom_range(latency_max, latency_min);
        b.error = 1'b0;
        rq.push_back(b);
        reads++;
      end
      arready <= ($urandom_range(99) < ready_pct);

      if (rvalid && !rready) $error("read data not taken: rready low");
      if (rvalid && rready) begin
        rvalid <= 1'b0;
        if (rlast) begin
          if (rq[0].error) bad_bursts++;
          void'(rq.pop_front());
          r_beat = 0;
        end else begin
          r_beat++;
        end
      end
      if ((!rvalid || rready) && rq.size() != 0 && $urandom_range(99) >= gap_pct) begin
        if (rq[0].due <= cycle) begin
          automatic longint unsigned addr = rq[0].addr + 128 * r_beat;
          rvalid <= 1'b1;
          rid    <= rq[0].id;
          rdata  <= line(addr);
          rresp  <= is_bad(addr) ? SLVERR : OKAY;
          rlast  <= (r_beat == rq[0].beats - 1);
          if (is_bad(addr)) begin
            errors++;
            rq[0].error = 1'b1;
            used_bad(addr);
          end
        end
      end
    end
  end

  // WRITES
  typedef struct {
    logic [1023:0] data;
    logic [127:0]  strb;
    bit            last;
  } wbeat_t;

  burst_t aw_q   [$];
  burst_t b_q    [$];
  wbeat_t w_q    [$];
  int     w_beat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_q.delete();
      b_q.delete();
      w_q.delete();
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      bid     <= '0;
      bresp   <= OKAY;
      w_beat = 0;
    end else begin
      if (awvalid && awready) begin
        burst_t b;
        check_burst("write", awaddr, awlen, awsize, awburst);
        b.id    = awid;
        b.addr  = awaddr;
        b.beats = awlen + 1;
        b.error = 1'b0;
        b.due   = 0;
        aw_q.push_back(b);
      end
      if (wvalid && wready) begin
        wbeat_t beat;
        beat.data = wdata;
        beat.strb = wstrb;
        beat.last = wlast;
        w_q.push_back(beat);
      end
      // Write data may arrive ahead of its address
      while (aw_q.size() != 0 && w_q.size() != 0) begin
        automatic wbeat_t beat = w_q.pop_front();
        automatic longint unsigned addr = aw_q[0].addr + 128 * w_beat;
        if (is_bad(addr)) begin
          aw_q[0].error = 1'b1;
          used_bad(addr);
        end else begin
          automatic logic [1023:0] data = line(addr);
          for (int i = 0; i < 128; i++) begin
            if (beat.strb[i]) data[i*8+:8] = beat.data[i*8+:8];
          end
          lines[addr>>7] = data;
        end
        if (beat.last != (w_beat == aw_q[0].beats - 1)) begin
          $error("wlast at beat %0d of %0d", w_beat, aw_q[0].beats);
        end
        if (beat.last) begin
          automatic burst_t b = aw_q.pop_front();
          b.due = cycle + $urandom_range(latency_max, latency_min);
          b_q.push_back(b);
          w_beat = 0;
          writes++;
        end else begin
          w_beat++;
        end
      end
      awready <= ($urandom_range(99) < ready_pct);
      wready  <= ($urandom_range(99) < ready_pct);

      if (bvalid && bready) bvalid <= 1'b0;
      if ((!bvalid || bready) && b_q.size() != 0 && b_q[0].due <= cycle) begin
        automatic burst_t b = b_q.pop_front();
        bvalid <= 1'b1;
        bid    <= b.id;
        bresp  <= b.error ? SLVERR : OKAY;
        if (b.error) begin
          errors++;
          bad_bursts++;
        end
      end
    end
  end

endmodule
