package nv_tb_pkg;

  // REGISTER MAP
  localparam logic [15:0] REG_ID            = 16'h000;
  localparam logic [15:0] REG_STATUS        = 16'h004;
  localparam logic [15:0] REG_LOCAL_MAC_LO  = 16'h010;
  localparam logic [15:0] REG_LOCAL_MAC_HI  = 16'h014;
  localparam logic [15:0] REG_GW_MAC_LO     = 16'h018;
  localparam logic [15:0] REG_GW_MAC_HI     = 16'h01C;
  localparam logic [15:0] REG_LOCAL_IP      = 16'h020;
  localparam logic [15:0] REG_UDP_PORT      = 16'h024;
  localparam logic [15:0] REG_TIMER_DIV     = 16'h028;
  localparam logic [15:0] REG_TIMEOUT_BASE  = 16'h02C;
  localparam logic [15:0] REG_RETRY_LIMIT   = 16'h030;
  localparam logic [15:0] REG_ACK_COALESCE  = 16'h034;
  localparam logic [15:0] REG_DUP_THRESH    = 16'h038;
  localparam logic [15:0] REG_QP_CAP        = 16'h03C;
  localparam logic [15:0] REG_QP_SQ_BASE_LO = 16'h100;
  localparam logic [15:0] REG_QP_SQ_BASE_HI = 16'h104;
  localparam logic [15:0] REG_QP_RQ_BASE_LO = 16'h108;
  localparam logic [15:0] REG_QP_RQ_BASE_HI = 16'h10C;
  localparam logic [15:0] REG_QP_RING_LOG   = 16'h110;
  localparam logic [15:0] REG_QP_PEER_QPN   = 16'h114;
  localparam logic [15:0] REG_QP_PEER_IP    = 16'h118;
  localparam logic [15:0] REG_QP_MTU_LOG    = 16'h11C;
  localparam logic [15:0] REG_QP_SQ_PSN     = 16'h120;
  localparam logic [15:0] REG_QP_RQ_PSN     = 16'h124;
  localparam logic [15:0] REG_QP_CQ         = 16'h128;
  localparam logic [15:0] REG_QP_CMD        = 16'h12C;
  localparam logic [15:0] REG_QP_CMD_STATUS = 16'h130;
  localparam logic [15:0] REG_QP_STAT_SEL   = 16'h134;
  localparam logic [15:0] REG_QP_STAT       = 16'h138;
  localparam logic [15:0] REG_CQ_BASE_LO    = 16'h180;
  localparam logic [15:0] REG_CQ_BASE_HI    = 16'h184;
  localparam logic [15:0] REG_CQ_LOG        = 16'h188;
  localparam logic [15:0] REG_CQ_CMD        = 16'h18C;
  localparam logic [15:0] REG_CQ_STAT_SEL   = 16'h190;
  localparam logic [15:0] REG_CQ_STAT       = 16'h194;
  localparam logic [15:0] REG_CQ_ERR_INDEX  = 16'h198;
  localparam logic [15:0] REG_SQ_DOORBELL   = 16'h200;
  localparam logic [15:0] REG_RQ_DOORBELL   = 16'h204;
  localparam logic [15:0] REG_CQ_DOORBELL   = 16'h208;
  localparam logic [15:0] REG_COUNTER_BASE  = 16'h400;
  localparam int          NUM_COUNTERS      = 30;

  localparam logic [31:0] ID_VALUE = 32'h4E56_0100;

  localparam logic [3:0] QP_CMD_OPEN  = 4'd1;
  localparam logic [3:0] QP_CMD_RESET = 4'd2;

  localparam int QP_STATE_RESET    = 0;
  localparam int QP_STATE_READY    = 1;
  localparam int QP_STATE_DRAINING = 2;
  localparam int QP_STATE_ERROR    = 3;

  // COMPLETION STATUS
  localparam int ST_OK             = 0;
  localparam int ST_LENGTH_ERROR   = 1;
  localparam int ST_RETRY_EXCEEDED = 2;
  localparam int ST_DMA_ERROR      = 3;
  localparam int ST_FLUSHED        = 4;

  // WIRE FORMAT
  localparam int OP_FIRST  = 8'h01;
  localparam int OP_MIDDLE = 8'h02;
  localparam int OP_LAST   = 8'h03;
  localparam int OP_ONLY   = 8'h04;
  localparam int OP_ACK    = 8'h10;

  localparam longint unsigned MAX_MSG_BYTES = 64'h0100_0000;
  localparam int WQE_BYTES = 64;
  localparam int CQE_BYTES = 32;
  localparam int LINE_BYTES = 128;

  function automatic string counter_name(int index);
    string names[NUM_COUNTERS] = '{
      "RX_FRAMES", "RX_BAD_FLAG", "RX_MALFORMED", "RX_UNKNOWN_QP",
      "RX_NO_CREDIT", "RX_FIFO_FULL", "PL_ACCEPTED", "PL_DUPLICATE",
      "PL_OUT_OF_WINDOW", "PL_NO_BUFFER", "PL_LENGTH_ERROR",
      "PL_COMPLETE_SKIPPED", "PP_EVENTS", "PP_ACK_IGNORED",
      "PP_STALE_TIMEOUT", "PP_NOT_READY", "PP_TIMEOUTS", "PP_RETX_REQ",
      "TX_DATA_PKTS", "TX_RETX_PKTS", "TX_ACK_PKTS", "TX_RETX_DROPPED",
      "HI_DB_IGNORED", "HI_CQ_OVERRUN", "HI_AXI_ERROR", "HI_CMD_REFUSED",
      "EV_ENQUEUED", "EV_WAIT_FULL", "TX_NOT_READY", "HI_CQ_ERROR"};
    return names[index];
  endfunction

  function automatic int counter_index(string name);
    for (int i = 0; i < NUM_COUNTERS; i++)
      if (counter_name(i) == name) return i;
    return -1;
  endfunction

  function automatic string status_name(int status);
    case (status)
      ST_OK:             return "OK";
      ST_LENGTH_ERROR:   return "LENGTH_ERROR";
      ST_RETRY_EXCEEDED: return "RETRY_EXCEEDED";
      ST_DMA_ERROR:      return "DMA_ERROR";
      ST_FLUSHED:        return "FLUSHED";
      default:           return $sformatf("STATUS_%0d", status);
    endcase
  endfunction

  // ERROR COUNT
  // Errors are printed and counted, and the test ends with one $error, so
  // every simulator reports the same list before stopping.
  int error_count;
  int error_limit = 30;
  string first_error;

  function automatic void tb_error(string message);
    error_count++;
    if (error_count == 1) first_error = message;
    if (error_count <= error_limit) $display("[%0t] ERROR: %s", $time, message);
  endfunction

  // CLOCK FOR CLASSES
  // Class code waits on this event, raised by the testbench at every rising
  // clock edge, since classes cannot wait on module signals.
  event tick;
  longint unsigned cycle;

  // REGISTER REQUESTS
  class nv_tb_axil_req;
    bit          write;
    logic [15:0] addr;
    logic [31:0] data;
    logic [1:0]  resp;
    bit          no_delay;
    bit          done;
    realtime     done_time;      // handshake of the response
  endclass

  nv_tb_axil_req axil_queue[2][$];

  // PSN AND PACKET ARITHMETIC
  function automatic logic [23:0] psn_add(logic [23:0] psn, longint n);
    return psn + n[23:0];
  endfunction

  function automatic longint unsigned packets_of(longint unsigned length, int mtu_log);
    longint unsigned mtu = 64'd1 << mtu_log;
    if (length == 0) return 1;
    return (length + mtu - 1) >> mtu_log;
  endfunction

  // DEFAULT MEMORY CONTENT
  // Lines never written read as a hash of their address, so send buffers need
  // no fill and the bytes a message should carry follow from its address.
  function automatic logic [63:0] mix64(logic [63:0] x);
    x = x ^ (x >> 33);
    x = x * 64'hFF51_AFD7_ED55_8CCD;
    x = x ^ (x >> 33);
    x = x * 64'hC4CE_B9FE_1A85_EC53;
    x = x ^ (x >> 33);
    return x;
  endfunction

  function automatic logic [1023:0] default_line(longint unsigned line);
    logic [1023:0] value;
    for (int w = 0; w < 16; w++)
      value[64*w +: 64] = mix64({line[58:0], w[3:0], 1'b1});
    return value;
  endfunction

  function automatic byte unsigned default_byte(longint unsigned addr);
    longint unsigned line = addr >> 7;
    logic [63:0] word = mix64({line[58:0], addr[6:3], 1'b1});
    return word[8*addr[2:0] +: 8];
  endfunction

  // HOST MEMORY STORE
  class nv_tb_region;
    longint unsigned lo;
    longint unsigned hi;          // one past the last byte
    bit              open;
    string           tag;
  endclass

  class nv_tb_error_range;
    longint unsigned lo;
    longint unsigned hi;          // one past the last byte
    bit              write;
    int              id;
    bit              once;
    int              hits;
  endclass

  // Latency of one read burst, from its address to its first beat, chosen by a test
  virtual class nv_tb_read_delay;
    pure virtual function int latency(int id, longint unsigned addr, int beats, int drawn);

    function int draw(int lo, int hi);
      return lo + int'($urandom % (hi - lo + 1));
    endfunction
  endclass

  class nv_tb_store;
    int engine;
    logic [1023:0] lines[longint unsigned];
    nv_tb_region regions[$];
    int page_regions[longint unsigned][$];    // 64 KB page to region indices
    longint unsigned next_addr;
    longint unsigned write_beats;
    longint unsigned checked_writes;

    // AXI slave settings and statistics
    int rd_lat_min = 4;
    int rd_lat_max = 40;
    int wr_lat_min = 2;
    int wr_lat_max = 24;
    int ready_pct = 100;
    int valid_pct = 100;
    bit out_of_order = 1;
    bit interleave = 0;
    longint unsigned err_lo;
    longint unsigned err_hi;
    longint unsigned err_rd_nth;
    longint unsigned err_wr_nth;
    longint unsigned rd_bursts;
    longint unsigned wr_bursts;
    longint unsigned rd_reordered;
    longint unsigned wr_reordered;
    longint unsigned rd_errors;
    longint unsigned wr_errors;
    longint unsigned placed_bytes;    // strobed bytes of OKAY payload writes (ID 0)
    nv_tb_error_range err_ranges[$];
    nv_tb_read_delay rd_delay;  // overrides the drawn read latency when set

    // Error on the Nth read or write burst from now, 0 for none
    function void set_error_nth(longint unsigned read_nth, longint unsigned write_nth);
      err_rd_nth = read_nth == 0 ? 0 : rd_bursts + read_nth;
      err_wr_nth = write_nth == 0 ? 0 : wr_bursts + write_nth;
    endfunction

    function void set_error_range(longint unsigned lo, longint unsigned hi);
      err_lo = lo;
      err_hi = hi;
    endfunction

    // One more SLVERR range, for reads or writes, on one AXI ID (-1 for any),
    // and for its first hit only when once is set
    function void add_error_range(longint unsigned lo, longint unsigned hi, bit write, int id = -1, bit once = 0);
      nv_tb_error_range r = new;
      r.lo = lo;
      r.hi = hi;
      r.write = write;
      r.id = id;
      r.once = once;
      err_ranges.push_back(r);
    endfunction

    // Whether a burst gets SLVERR from the added ranges, counting the hit
    function bit error_range_hit(bit write, int id, longint unsigned addr, int beats);
      bit hit = 0;
      foreach (err_ranges[i]) begin
        nv_tb_error_range r = err_ranges[i];
        if (r.write != write || (r.id >= 0 && r.id != id) || (r.once && r.hits != 0)) continue;
        if (addr < r.hi && addr + beats * LINE_BYTES > r.lo) begin
          r.hits++;
          hit = 1;
        end
      end
      return hit;
    endfunction

    // Fixed latency in cycles, from address (reads) or last data beat (writes) to the answer
    function void set_latency(int read_cycles, int write_cycles);
      rd_lat_min = read_cycles;
      rd_lat_max = read_cycles;
      wr_lat_min = write_cycles;
      wr_lat_max = write_cycles;
    endfunction

    function string summary();
      return $sformatf("axi%0d: %0d read bursts (%0d returned out of order, %0d errors), %0d write bursts (%0d out of order, %0d errors), %0d write beats region-checked",
                       engine, rd_bursts, rd_reordered, rd_errors, wr_bursts, wr_reordered, wr_errors, checked_writes);
    endfunction

    function new(int engine);
      string prefix = $sformatf("AXI%0d_", engine);
      this.engine = engine;
      void'($value$plusargs("AXI_RD_LAT_MIN=%d", rd_lat_min));
      void'($value$plusargs("AXI_RD_LAT_MAX=%d", rd_lat_max));
      void'($value$plusargs("AXI_WR_LAT_MIN=%d", wr_lat_min));
      void'($value$plusargs("AXI_WR_LAT_MAX=%d", wr_lat_max));
      void'($value$plusargs("AXI_READY_PCT=%d", ready_pct));
      void'($value$plusargs("AXI_VALID_PCT=%d", valid_pct));
      void'($value$plusargs("AXI_OOO=%d", out_of_order));
      void'($value$plusargs("AXI_INTERLEAVE=%d", interleave));
      void'($value$plusargs({prefix, "ERR_LO=%h"}, err_lo));
      void'($value$plusargs({prefix, "ERR_HI=%h"}, err_hi));
      void'($value$plusargs({prefix, "ERR_RD_NTH=%d"}, err_rd_nth));
      void'($value$plusargs({prefix, "ERR_WR_NTH=%d"}, err_wr_nth));
      next_addr = 64'h0000_0001_0000_0000 + (longint'(engine) << 40);
    endfunction

    function logic [1023:0] read_line(longint unsigned line);
      if (lines.exists(line)) return lines[line];
      return default_line(line);
    endfunction

    function void write_line(longint unsigned line, logic [1023:0] data, logic [127:0] strb);
      logic [1023:0] value = read_line(line);
      for (int i = 0; i < LINE_BYTES; i++)
        if (strb[i]) value[8*i +: 8] = data[8*i +: 8];
      lines[line] = value;
    endfunction

    function byte unsigned read_byte(longint unsigned addr);
      logic [1023:0] value;
      if (!lines.exists(addr >> 7)) return default_byte(addr);
      value = lines[addr >> 7];
      return value[8*addr[6:0] +: 8];
    endfunction

    function void write_byte(longint unsigned addr, byte unsigned data);
      logic [1023:0] value = read_line(addr >> 7);
      value[8*addr[6:0] +: 8] = data;
      lines[addr >> 7] = value;
    endfunction

    function longint unsigned read_le(longint unsigned addr, int bytes);
      longint unsigned value = 0;
      for (int i = bytes - 1; i >= 0; i--)
        value = (value << 8) | read_byte(addr + i);
      return value;
    endfunction

    function void write_le(longint unsigned addr, longint unsigned value, int bytes);
      for (int i = 0; i < bytes; i++)
        write_byte(addr + i, byte'(value >> (8 * i)));
    endfunction

    function void write_bytes(longint unsigned addr, const ref byte unsigned data[$]);
      foreach (data[i]) write_byte(addr + i, data[i]);
    endfunction

    function void read_bytes(longint unsigned addr, int length, ref byte unsigned data[$]);
      data.delete();
      for (int i = 0; i < length; i++) data.push_back(read_byte(addr + i));
    endfunction

    function void fill(longint unsigned addr, longint unsigned length, byte unsigned data);
      longint unsigned a = addr;
      longint unsigned stop = addr + length;
      while (a < stop) begin
        if (a[6:0] == 0 && stop - a >= LINE_BYTES) begin
          lines[a >> 7] = {LINE_BYTES{data}};
          a += LINE_BYTES;
        end else begin
          write_byte(a, data);
          a++;
        end
      end
    endfunction

    // Overwrite with fresh hash content
    function void scramble(longint unsigned addr, longint unsigned length, int salt);
      for (longint unsigned a = addr; a < addr + length; a++)
        write_byte(a, default_byte(a) ^ byte'(8'h5A + salt) ^ 8'hFF);
    endfunction

    // Bump allocator with a random start offset in the first line
    function longint unsigned alloc(longint unsigned length, longint unsigned align, int offset);
      longint unsigned a = (next_addr + align - 1) & ~(align - 1);
      a += offset;
      next_addr = (a + length + 2 * LINE_BYTES + 4095) & ~64'd4095;
      next_addr += LINE_BYTES * ($urandom % 8);
      return a;
    endfunction

    // WRITE REGIONS
    function int add_region(longint unsigned lo, longint unsigned length, string tag);
      nv_tb_region r = new;
      int index = regions.size();
      r.lo = lo;
      r.hi = lo + length;
      r.open = 1;
      r.tag = tag;
      regions.push_back(r);
      for (longint unsigned p = lo >> 16; p <= (lo + (length > 0 ? length - 1 : 0)) >> 16; p++)
        page_regions[p].push_back(index);
      return index;
    endfunction

    function void close_region(int index);
      if (index >= 0 && index < regions.size()) regions[index].open = 0;
    endfunction

    // Returns an empty string when every strobed byte of the beat lies in one
    // open region.
    function string check_write(longint unsigned line_addr, logic [127:0] strb);
      int first = -1;
      int last = -1;
      longint unsigned lo;
      longint unsigned hi;
      longint unsigned page;
      string closed_tag = "";
      int ids[$];
      write_beats++;
      for (int i = 0; i < LINE_BYTES; i++)
        if (strb[i]) begin
          if (first < 0) first = i;
          last = i;
        end
      if (first < 0) return "";
      lo = line_addr + first;
      hi = line_addr + last + 1;
      page = lo >> 16;
      if (page_regions.exists(page)) ids = page_regions[page];
      foreach (ids[k]) begin
          nv_tb_region r = regions[ids[k]];
          if (lo >= r.lo && hi <= r.hi) begin
            if (r.open) begin
              checked_writes++;
              return "";
            end
            closed_tag = r.tag;
          end
        end
      if (closed_tag != "")
        return $sformatf("write to bytes 0x%0h..0x%0h of %s after its completion", lo, hi - 1, closed_tag);
      return $sformatf("write to bytes 0x%0h..0x%0h outside every buffer and ring", lo, hi - 1);
    endfunction
  endclass

  nv_tb_store stores[2];

  function automatic nv_tb_store get_store(int engine);
    if (stores[engine] == null) stores[engine] = new(engine);
    return stores[engine];
  endfunction

  // COMPLETION ENTRY
  typedef struct {
    longint unsigned wr_id;
    int unsigned     byte_count;
    int unsigned     index;
    int unsigned     qpn;
    int unsigned     status;
    bit              recv;
    bit              reserved_ok;
    int unsigned     cq;
    int unsigned     slot;
  } nv_tb_cqe_t;

  // One completion entry as 32 bytes
  function automatic nv_tb_cqe_t unpack_cqe(logic [255:0] bits);
    nv_tb_cqe_t c;
    c.wr_id = bits[63:0];
    c.byte_count = bits[95:64];
    c.index = bits[111:96];
    c.qpn = bits[127:112];
    c.status = bits[135:128];
    c.recv = bits[136];
    c.reserved_ok = bits[143:137] == 0 && bits[247:144] == 0 && bits[255:249] == 0;
    return c;
  endfunction

  function automatic nv_tb_cqe_t decode_cqe(nv_tb_store store, longint unsigned addr);
    nv_tb_cqe_t c;
    c.wr_id = store.read_le(addr, 8);
    c.byte_count = store.read_le(addr + 8, 4);
    c.index = store.read_le(addr + 12, 2);
    c.qpn = store.read_le(addr + 14, 2);
    c.status = store.read_byte(addr + 16);
    c.recv = store.read_byte(addr + 17) & 1;
    c.reserved_ok = (store.read_byte(addr + 17) & 8'hFE) == 0 && (store.read_byte(addr + 31) & 8'hFE) == 0;
    for (int i = 18; i <= 30; i++)
      if (store.read_byte(addr + i) != 0) c.reserved_ok = 0;
    return c;
  endfunction

endpackage
