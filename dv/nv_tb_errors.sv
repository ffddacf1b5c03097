// Top-level tests of error classes, counters, registers and resets
package nv_tb_errors_pkg;
  import nv_tb_pkg::*;
  import nv_tb_model_pkg::*;
  import nv_tb_axil_pkg::*;
  import nv_tb_host_pkg::*;
  import nv_tb_link_pkg::*;
  import nv_tb_tests_pkg::*;
  import nv_tb_directed_pkg::*;

  // Raised by a test to hold one engine in reset, applied at the next falling edge
  bit engine_reset_request[2];

  typedef int unsigned counters_t[2][NUM_COUNTERS];

  // FRAME BYTES
  function automatic void put_be(ref byte unsigned b[$], input longint unsigned value, input int bytes);
    for (int i = bytes - 1; i >= 0; i--) b.push_back(byte'(value >> (8 * i)));
  endfunction

  function automatic void set_be(ref byte unsigned b[$], input int at, input longint unsigned value, input int bytes);
    for (int i = 0; i < bytes; i++) b[at + i] = byte'(value >> (8 * (bytes - 1 - i)));
  endfunction

  function automatic longint unsigned get_be(const ref byte unsigned b[$], input int at, input int bytes);
    longint unsigned value = 0;
    for (int i = 0; i < bytes; i++) value = (value << 8) | b[at + i];
    return value;
  endfunction

  // Start of the IPv4 header, behind any tags
  function automatic int ip_start(const ref byte unsigned b[$]);
    int at = 12;
    while (get_be(b, at, 2) == 16'h8100 || get_be(b, at, 2) == 16'h88A8) at += 4;
    return at + 2;
  endfunction

  function automatic void fix_checksum(ref byte unsigned b[$], input int ip);
    int unsigned sum = 0;
    int words = 2 * (b[ip] & 4'hF);
    set_be(b, ip + 10, 0, 2);
    for (int i = 0; i < words; i++) sum += get_be(b, ip + 2 * i, 2);
    while (sum > 16'hFFFF) sum = (sum & 16'hFFFF) + (sum >> 16);
    set_be(b, ip + 10, ~sum & 16'hFFFF, 2);
  endfunction

  // A transport frame as a peer would send it. Options, tag contents and the
  // UDP checksum are noise, since the receiver must skip them.
  function automatic void build_frame(ref byte unsigned b[$], input int opcode, input int dest_qpn,
                                      input logic [23:0] psn, input int msn, input longint unsigned offset,
                                      input int payload, input int tags = 0, input int ihl = 5,
                                      input longint unsigned sack = 0);
    int header = opcode == OP_ACK ? 24 : 16;
    int total = ihl * 4 + 8 + header + (opcode == OP_ACK ? 0 : payload);
    int ip;
    b.delete();
    put_be(b, 48'h02_00_00_00_00_0B, 6);
    put_be(b, 48'h02_00_00_00_01_0A, 6);
    for (int t = 0; t < tags; t++) begin
      put_be(b, $urandom % 2 ? 16'h88A8 : 16'h8100, 2);
      put_be(b, $urandom, 2);
    end
    put_be(b, 16'h0800, 2);
    ip = b.size();
    b.push_back(8'h40 | ihl[3:0]);
    b.push_back(0);
    put_be(b, total, 2);
    put_be(b, 0, 2);
    put_be(b, 16'h4000, 2);
    b.push_back(64);
    b.push_back(17);
    put_be(b, 0, 2);
    put_be(b, IP_A, 4);
    put_be(b, IP_B, 4);
    for (int i = 20; i < ihl * 4; i++) b.push_back($urandom);
    put_be(b, 16'hC000, 2);
    put_be(b, UDP_PORT, 2);
    put_be(b, total - ihl * 4, 2);
    put_be(b, $urandom, 2);
    b.push_back(opcode);
    put_be(b, dest_qpn, 3);
    b.push_back(0);
    put_be(b, psn, 3);
    put_be(b, msn, 2);
    if (opcode == OP_ACK) begin
      put_be(b, 0, 6);
      put_be(b, sack, 8);
    end else begin
      put_be(b, 0, 2);
      put_be(b, offset, 4);
      for (int i = 0; i < payload; i++) b.push_back($urandom);
    end
    fix_checksum(b, ip);
  endfunction

  // Tags, IPv4 options and padding on a frame an engine sent
  function automatic void reshape(ref byte unsigned b[$], input int tags, input int ihl, input int pad);
    int ip;
    int total;
    for (int t = 0; t < tags; t++) begin
      logic [15:0] tpid = $urandom % 2 ? 16'h88A8 : 16'h8100;
      b.insert(12, byte'($urandom));
      b.insert(12, byte'($urandom));
      b.insert(12, tpid[7:0]);
      b.insert(12, tpid[15:8]);
    end
    ip = 14 + 4 * tags;
    total = get_be(b, ip + 2, 2);
    for (int i = 20; i < ihl * 4; i++) b.insert(ip + 20, byte'($urandom));
    b[ip] = 8'h40 | ihl[3:0];
    set_be(b, ip + 2, total + ihl * 4 - 20, 2);
    fix_checksum(b, ip);
    for (int i = 0; i < pad; i++) b.push_back($urandom);
  endfunction

  // LINK FILTERS
  // Gives every frame of both directions random tags, options and padding.
  // The first six frames take the corners: 0, 1 and 2 tags with IHL 15 and 5.
  class nv_tb_reshape_filter extends nv_tb_link_filter;
    int frames;
    int shapes[3][16];
    int padded;

    virtual function void rewrite(int src, ref byte unsigned bytes[$]);
      int tags = $urandom % 3;
      int ihl = 5 + $urandom % 11;
      int pad = $urandom % 4 == 0 ? 1 + $urandom % 200 : 0;
      if (frames < 6) begin
        tags = frames % 3;
        ihl = frames < 3 ? 15 : 5;
      end
      frames++;
      shapes[tags][ihl]++;
      if (pad > 0) padded++;
      reshape(bytes, tags, ihl, pad);
    endfunction
  endclass

  // REGISTER TABLE
  // Read from the register map of the interface document
  typedef struct {
    string       name;
    logic [15:0] addr;
    string       access;
    logic [31:0] reset;
    logic [31:0] mask;
  } reg_entry_t;

  function automatic int split(string text, byte separator, ref string words[$]);
    string word = "";
    words.delete();
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] == separator) begin
        words.push_back(word);
        word = "";
      end else if (text[i] != "\n" && text[i] != "\r") begin
        word = $sformatf("%s%c", word, text[i]);
      end
    end
    words.push_back(word);
    return words.size();
  endfunction

  function automatic logic [31:0] field_mask(string fields);
    string words[$];
    logic [31:0] mask = 0;
    void'(split(fields, " ", words));
    foreach (words[i]) begin
      int open_at = -1;
      int colon = -1;
      int hi;
      int lo;
      for (int k = 0; k < words[i].len(); k++) begin
        if (words[i][k] == "[") open_at = k;
        if (words[i][k] == ":") colon = k;
      end
      if (open_at < 0) continue;
      if (colon < 0) begin
        hi = words[i].substr(open_at + 1, words[i].len() - 2).atoi();
        lo = hi;
      end else begin
        hi = words[i].substr(open_at + 1, colon - 1).atoi();
        lo = words[i].substr(colon + 1, words[i].len() - 2).atoi();
      end
      for (int bit_index = lo; bit_index <= hi; bit_index++) mask[bit_index] = 1'b1;
    end
    return mask;
  endfunction

  function automatic void read_register_table(string path, ref reg_entry_t map[$]);
    int fd = $fopen(path, "r");
    string line;
    string words[$];
    map.delete();
    if (fd == 0) begin
      tb_error($sformatf("cannot read the register map %s", path));
      return;
    end
    void'($fgets(line, fd));
    while ($fgets(line, fd)) begin
      reg_entry_t entry;
      if (split(line, ",", words) != 5) continue;
      entry.name = words[0];
      entry.addr = words[1].substr(2, words[1].len() - 1).atohex();
      entry.access = words[2];
      entry.reset = words[3].substr(2, words[3].len() - 1).atohex();
      entry.mask = field_mask(words[4]);
      map.push_back(entry);
    end
    $fclose(fd);
    if (map.size() < 60) tb_error($sformatf("register map %s has only %0d registers", path, map.size()));
  endfunction

  // TESTS
  class nv_tb_errors extends nv_tb_directed;
    int unsigned injected[2][NUM_COUNTERS];
    int unsigned doorbells_ignored[2];
    bit check_doorbells;
    bit stop_background;
    int background_injected;
    int unmapped_accesses;

    function new();
      super.new();
      case (test_name)
        "engine_reset_a", "engine_reset_b": begin
          timer_defaults(16, 64, 3);
        end
        "rx_drops", "no_recv_buffer": begin
          timer_defaults(16, 64);
        end
        default: ;
      endcase
    endfunction

    // COUNTERS
    task read_all(output counters_t values);
      int unsigned one[NUM_COUNTERS];
      for (int e = 0; e < 2; e++) begin
        hosts[e].read_counters(one);
        values[e] = one;
      end
    endtask

    function int count_named(string names, string name);
      string words[$];
      int count = 0;
      void'(split(names, " ", words));
      foreach (words[i]) if (words[i] == name) count++;
      return count;
    endfunction

    // Every counter of both engines must move by the number of times it is
    // named, and no other.
    function void check_moves(string what, int e, const ref counters_t earlier, const ref counters_t later,
                              input string moved_here, input string moved_there = "");
      string words[$];
      void'(split({moved_here, " ", moved_there}, " ", words));
      foreach (words[i])
        if (words[i] != "" && counter_index(words[i]) < 0) tb_error($sformatf("%s: no counter %s", what, words[i]));
      for (int side = 0; side < 2; side++)
        for (int i = 0; i < NUM_COUNTERS; i++) begin
          int expected = count_named(side == e ? moved_here : moved_there, counter_name(i));
          int unsigned delta = later[side][i] - earlier[side][i];
          if (verbose && (delta != 0 || expected != 0))
            $display("[%0t] %s: engine %0d %s moved by %0d, expected %0d", $time, what, side, counter_name(i), delta,
                     expected);
          if (delta != expected)
            tb_error($sformatf("%s: engine %s %s moved by %0d, expected %0d", what, side == 0 ? "A" : "B",
                               counter_name(i), delta, expected));
        end
    endfunction

    // FRAME INJECTION
    task inject(input int e, input byte unsigned frame[$], input bit bad = 0, input int delay = 0);
      links[1 - e].inject(frame, bad, delay);
    endtask

    task wait_link_empty(input int e);
      while (links[1 - e].flight.size() != 0) @(tick);
    endtask

    // One frame into engine e alone, with the counters it may move on each
    // engine. Memory, completions and the other link stay untouched, apart
    // from the ACK frames named.
    task probe(input string what, input int e, input byte unsigned frame[$], input bit bad,
               input string moved_here, input string moved_there = "");
      counters_t earlier;
      counters_t later;
      longint unsigned writes[2];
      longint unsigned reads[2];
      longint unsigned sent[2];
      longint unsigned completions = model.completions_seen[0] + model.completions_seen[1];
      read_all(earlier);
      for (int side = 0; side < 2; side++) begin
        writes[side] = get_store(side).wr_bursts;
        reads[side] = get_store(side).rd_bursts;
        sent[side] = links[side].frames;
      end
      inject(e, frame, bad);
      wait_link_empty(e);
      repeat (400) @(tick);
      read_all(later);
      check_moves(what, e, earlier, later, moved_here, moved_there);
      for (int side = 0; side < 2; side++) begin
        longint unsigned acks = count_named(side == e ? moved_here : moved_there, "TX_ACK_PKTS");
        if (get_store(side).wr_bursts != writes[side] || get_store(side).rd_bursts != reads[side])
          tb_error($sformatf("%s: engine %0d made %0d write and %0d read bursts", what, side,
                             get_store(side).wr_bursts - writes[side], get_store(side).rd_bursts - reads[side]));
        if (links[side].frames - sent[side] != acks)
          tb_error($sformatf("%s: engine %0d sent %0d frames, expected %0d", what, side,
                             links[side].frames - sent[side], acks));
      end
      if (model.completions_seen[0] + model.completions_seen[1] != completions)
        tb_error($sformatf("%s: a completion was written", what));
      injected[e][counter_index("RX_MALFORMED")] += count_named(moved_here, "RX_MALFORMED");
      injected[e][counter_index("RX_UNKNOWN_QP")] += count_named(moved_here, "RX_UNKNOWN_QP");
      if (verbose) $display("[%0t] probe %s done", $time, what);
    endtask

    // ENGINE RESET
    // The host stops, the engine and its side of every bus go into reset, and
    // everything the engine held is forgotten by the model and the host.
    task hold_engine(input int e);
      hosts[e].poll_enable = 0;
      repeat (1000) @(tick);
      hosts[e].lock();
      engine_reset_request[e] = 1;
      repeat (2) @(tick);
      foreach (model.qps[key])
        if (model.qps[key].engine == e) begin
          nv_tb_qp q = model.qps[key];
          foreach (q.rq_pending[i]) get_store(e).close_region(q.rq_pending[i].region);
          q.sq_pending.delete();
          q.rq_pending.delete();
          q.opened = 0;
          if (hosts[e].rings.exists(q.qpn)) begin
            hosts[e].rings[q.qpn].sq_outstanding = 0;
            hosts[e].rings[q.qpn].rq_outstanding = 0;
          end
        end
      foreach (hosts[e].cqs[cq]) get_store(e).close_region(hosts[e].cqs[cq].region);
      hosts[e].cqs.delete();
      links[e].data_frames = 0;
      links[e].ack_frames = 0;
      links[e].frames = 0;
      links[e].retransmitted = 0;
      links[e].seen_psn.delete();
      links[1 - e].bad_frames = 0;
      model.packets_expected[e] = 0;
      cmd_refused_expected[e] = 0;
      doorbells_ignored[e] = 0;
      for (int i = 0; i < NUM_COUNTERS; i++) injected[e][i] = 0;
    endtask

    task release_engine(input int e);
      engine_reset_request[e] = 0;
      hosts[e].unlock();
    endtask

    task bring_up(input int e);
      hosts[e].wait_init_done();
      hosts[e].configure(e == 0 ? MAC_A : MAC_B, e == 0 ? GW_MAC_A : GW_MAC_B, e == 0 ? IP_A : IP_B, UDP_PORT,
                         timer_div, timeout_base, retry_limit, ack_coalesce, dup_thresh);
      fork
        hosts[e].run_poller();
      join_none
    endtask

    // Raw register accesses queued for the register master, which starts them
    // in the first cycle after reset.
    function nv_tb_axil_req queue_access(int e, bit write, logic [15:0] addr, logic [31:0] data = 0);
      nv_tb_axil_req request = new;
      request.write = write;
      request.addr = addr;
      request.data = data;
      request.no_delay = 1;
      axil_queue[e].push_back(request);
      return request;
    endfunction

    task doorbell(input int e, input logic [15:0] addr, input int qpn, input int index);
      hosts[e].lock();
      hosts[e].reg_write(addr, {4'd0, 12'(qpn), 16'(index)});
      hosts[e].unlock();
      doorbells_ignored[e]++;
    endtask

    // RECEIVE PARSER AND PLACEMENT
    // Engines send untagged frames with a 20-byte IPv4 header; every frame of
    // both directions here carries tags, options or padding instead.
    task test_rx_headers();
      nv_tb_reshape_filter filter = new;
      int lengths[8] = '{0, 1, 4095, 4096, 4097, 0, 20000, 65536};
      host_cq_setup(0, 0, 8);
      host_cq_setup(1, 0, 8);
      open_pair(30, 31, 12, 24'hFFFFF0, 24'h000010);
      open_pair(32, 33, 8, 24'h000100, 24'h7FFFFF);
      set_filter(filter);
      foreach (lengths[i]) begin
        recv(1, 31, lengths[i]);
        recv(0, 30, lengths[i]);
        recv(1, 33, lengths[i] % 5000);
        recv(0, 32, lengths[i] % 5000);
      end
      settle();
      foreach (lengths[i]) begin
        send(0, 30, lengths[i]);
        send(1, 31, lengths[i]);
        send(0, 32, lengths[i] % 5000);
        send(1, 33, lengths[i] % 5000);
      end
      wait_idle("rx_headers");
      $display("figure: rx_headers %0d frames reshaped, %0d padded; IHL 5/15 frames by tags: %0d/%0d, %0d/%0d, %0d/%0d",
               filter.frames, filter.padded, filter.shapes[0][5], filter.shapes[0][15], filter.shapes[1][5],
               filter.shapes[1][15], filter.shapes[2][5], filter.shapes[2][15]);
      for (int t = 0; t < 3; t++)
        if (filter.shapes[t][5] == 0 || filter.shapes[t][15] == 0)
          tb_error($sformatf("rx_headers: no frame with %0d tags and IHL 5 and 15", t));
      if (filter.padded == 0) tb_error("rx_headers: no frame was padded");
    endtask

    // Each drop class alone on a connection at rest, then traffic on it
    task test_rx_drops();
      byte unsigned f[$];
      logic [23:0] next_ab = 24'h00FFF0;
      logic [23:0] next_ba = 24'h800000;
      logic [23:0] dup;
      int messages;
      int ip;
      int qa = 40;
      int qb = 41;
      string accepted = "RX_FRAMES EV_ENQUEUED PP_EVENTS TX_ACK_PKTS";
      string acked = "RX_FRAMES EV_ENQUEUED PP_EVENTS";
      check_doorbells = 1;
      host_cq_setup(0, 0, 8);
      host_cq_setup(1, 0, 8);
      open_pair(qa, qb, 10, next_ab, next_ba);
      exchange(qa, qb, 2, 3000);
      wait_idle("rx_drops traffic");
      next_ab = model.find(0, qa).next_psn;
      next_ba = model.find(1, qb).next_psn;
      messages = model.find(0, qa).messages.size();
      dup = next_ab - 1;

      // Let timers of the traffic run out
      repeat (5000) @(tick);

      // Accepted frames and placement outcomes
      build_frame(f, OP_ONLY, qb, dup, messages - 1, 0, 64);
      probe("duplicate", 1, f, 0, {accepted, " PL_DUPLICATE"}, acked);
      build_frame(f, OP_ONLY, qb, dup, messages - 1, 0, 0, 2, 15);
      probe("duplicate, two tags, IHL 15, no payload", 1, f, 0, {accepted, " PL_DUPLICATE"}, acked);
      build_frame(f, OP_LAST, qb, dup, messages - 1, 1024, 100, 1, 9);
      probe("duplicate, one tag, IHL 9", 1, f, 0, {accepted, " PL_DUPLICATE"}, acked);
      build_frame(f, OP_ONLY, qb, dup, messages - 1, 0, 100);
      for (int i = 0; i < 200; i++) f.push_back($urandom);
      probe("duplicate with 200 bytes of padding", 1, f, 0, {accepted, " PL_DUPLICATE"}, acked);
      build_frame(f, OP_FIRST, qb, next_ab + 24'h800000, messages, 0, 1024);
      probe("duplicate half the PSN space back", 1, f, 0, {accepted, " PL_DUPLICATE"}, acked);
      build_frame(f, OP_ONLY, qb, next_ab + 256, messages, 0, 64);
      probe("out of window at rcv_nxt + 256", 1, f, 0, {accepted, " PL_OUT_OF_WINDOW"}, acked);
      build_frame(f, OP_ONLY, qb, next_ab + 24'h7FFFFF, messages, 0, 64);
      probe("out of window at rcv_nxt + 2^23 - 1", 1, f, 0, {accepted, " PL_OUT_OF_WINDOW"}, acked);
      build_frame(f, OP_ONLY, qb, next_ab + 255, messages + 3, 0, 64);
      probe("no receive entry at rcv_nxt + 255", 1, f, 0, {accepted, " PL_NO_BUFFER"}, acked);
      build_frame(f, OP_ONLY, qb, next_ab, messages, 0, 64);
      probe("no receive entry at rcv_nxt", 1, f, 0, {accepted, " PL_NO_BUFFER"}, acked);

      // ACKs to the sender at rest
      build_frame(f, OP_ACK, qa, next_ab, messages, 0, 0);
      probe("ACK at snd_una", 0, f, 0, "RX_FRAMES EV_ENQUEUED PP_EVENTS");
      build_frame(f, OP_ACK, qa, next_ab, messages, 0, 0, 2, 15);
      probe("ACK, two tags, IHL 15", 0, f, 0, "RX_FRAMES EV_ENQUEUED PP_EVENTS");
      build_frame(f, OP_ACK, qa, next_ab + 1, messages, 0, 0);
      probe("ACK past snd_nxt", 0, f, 0, "RX_FRAMES EV_ENQUEUED PP_EVENTS PP_ACK_IGNORED");
      build_frame(f, OP_ACK, qa, next_ab - 1, messages, 0, 0);
      probe("ACK before snd_una", 0, f, 0, "RX_FRAMES EV_ENQUEUED PP_EVENTS PP_ACK_IGNORED");

      // Bad flag and precedence
      build_frame(f, OP_ONLY, qb, dup, messages - 1, 0, 64);
      probe("MAC bad flag", 1, f, 1, "RX_BAD_FLAG");
      build_frame(f, OP_ONLY, qb, dup, messages - 1, 0, 300);
      probe("MAC bad flag on a three-beat frame", 1, f, 1, "RX_BAD_FLAG");
      build_frame(f, OP_ONLY, qb, dup, messages - 1, 0, 64);
      f[12] = 8'h86;
      f[13] = 8'hDD;
      probe("MAC bad flag on a malformed frame", 1, f, 1, "RX_BAD_FLAG");
      build_frame(f, 8'h07, 4096, dup, 0, 0, 64);
      probe("malformed frame for an unknown QP", 1, f, 0, "RX_MALFORMED");

      // Malformed, one rule each
      build_frame(f, OP_ONLY, qb, dup, messages - 1, 0, 64);
      set_be(f, 12, 16'h86DD, 2);
      probe("EtherType 0x86DD", 1, f, 0, "RX_MALFORMED");
      build_frame(f, OP_ONLY, qb, dup, messages - 1, 0, 64, 1);
      set_be(f, 16, 16'h0806, 2);
      probe("EtherType 0x0806 behind a tag", 1, f, 0, "RX_MALFORMED");
      build_frame(f, OP_ONLY, qb, dup, messages - 1, 0, 64, 2);
      f.insert(12, 8'h00);
      f.insert(12, 8'h05);
      f.insert(12, 8'h00);
      f.insert(12, 8'h81);
      probe("three tags", 1, f, 0, "RX_MALFORMED");
      build_frame(f, OP_ONLY, qb, dup, messages - 1, 0, 64);
      f = f[0:11];
      probe("frame of 12 bytes", 1, f, 0, "RX_MALFORMED");
      build_frame(f, OP_ONLY, qb, dup, messages - 1, 0, 64);
      f[14] = 8'h65;
      fix_checksum(f, 14);
      probe("IPv4 version 6", 1, f, 0, "RX_MALFORMED");
      build_frame(f, OP_ONLY, qb, dup, messages - 1, 0, 64);
      f[14] = 8'h44;
      fix_checksum(f, 14);
      probe("IHL 4", 1, f, 0, "RX_MALFORMED");
      build_frame(f, OP_ONLY, qb, dup, messages - 1, 0, 64, 0, 15);
      f = f[0:14 + 40 - 1];
      probe("IHL 15 with the frame ending inside the options", 1, f, 0, "RX_MALFORMED");
      build_frame(f, OP_ONLY, qb, dup, messages - 1, 0, 64);
      set_be(f, 16, get_be(f, 16, 2) + 1, 2);
      set_be(f, 38, get_be(f, 38, 2) + 1, 2);
      fix_checksum(f, 14);
      probe("total length one past the frame", 1, f, 0, "RX_MALFORMED");
      build_frame(f, OP_ONLY, qb, dup, messages - 1, 0, 0);
      set_be(f, 16, 27, 2);
      set_be(f, 38, 7, 2);
      fix_checksum(f, 14);
      f = f[0:14 + 27 - 1];
      probe("total length below the UDP header", 1, f, 0, "RX_MALFORMED");
      build_frame(f, OP_ONLY, qb, dup, messages - 1, 0, 0);
      set_be(f, 16, 20 + 8 + 15, 2);
      set_be(f, 38, 8 + 15, 2);
      fix_checksum(f, 14);
      f = f[0:14 + 43 - 1];
      probe("data header truncated by one byte", 1, f, 0, "RX_MALFORMED");
      build_frame(f, OP_ONLY, qb, dup, messages - 1, 0, 64, 1, 7);
      ip = ip_start(f);
      f[ip + 11] = f[ip + 11] ^ 8'h01;
      probe("header checksum", 1, f, 0, "RX_MALFORMED");
      build_frame(f, OP_ONLY, qb, dup, messages - 1, 0, 64);
      set_be(f, 20, 16'h6000, 2);
      fix_checksum(f, 14);
      probe("more fragments", 1, f, 0, "RX_MALFORMED");
      build_frame(f, OP_ONLY, qb, dup, messages - 1, 0, 64);
      set_be(f, 20, 16'h4001, 2);
      fix_checksum(f, 14);
      probe("fragment offset 8", 1, f, 0, "RX_MALFORMED");
      build_frame(f, OP_ONLY, qb, dup, messages - 1, 0, 64);
      f[23] = 6;
      fix_checksum(f, 14);
      probe("protocol 6", 1, f, 0, "RX_MALFORMED");
      build_frame(f, OP_ONLY, qb, dup, messages - 1, 0, 64);
      set_be(f, 36, UDP_PORT + 1, 2);
      probe("UDP destination port", 1, f, 0, "RX_MALFORMED");
      build_frame(f, OP_ONLY, qb, dup, messages - 1, 0, 64);
      set_be(f, 38, get_be(f, 38, 2) - 1, 2);
      probe("UDP length one short", 1, f, 0, "RX_MALFORMED");
      build_frame(f, OP_ONLY, qb, dup, messages - 1, 0, 64);
      set_be(f, 38, get_be(f, 38, 2) + 1, 2);
      probe("UDP length one long", 1, f, 0, "RX_MALFORMED");
      build_frame(f, 8'h05, qb, dup, messages - 1, 0, 64);
      probe("opcode 0x05", 1, f, 0, "RX_MALFORMED");
      build_frame(f, 8'h00, qb, dup, messages - 1, 0, 64);
      probe("opcode 0x00", 1, f, 0, "RX_MALFORMED");
      build_frame(f, 8'h11, qa, next_ab, messages, 0, 0);
      probe("opcode 0x11", 0, f, 0, "RX_MALFORMED");
      build_frame(f, OP_ONLY, qb, dup, messages - 1, 0, 4097);
      probe("data payload of 4,097 bytes", 1, f, 0, "RX_MALFORMED");
      build_frame(f, OP_ACK, qa, next_ab, messages, 0, 0);
      for (int i = 0; i < 8; i++) f.push_back(0);
      set_be(f, 16, get_be(f, 16, 2) + 8, 2);
      set_be(f, 38, get_be(f, 38, 2) + 8, 2);
      fix_checksum(f, 14);
      probe("ACK of 32 bytes", 0, f, 0, "RX_MALFORMED");
      build_frame(f, OP_ACK, qa, next_ab, messages, 0, 0);
      f = f[0:f.size() - 9];
      set_be(f, 16, get_be(f, 16, 2) - 8, 2);
      set_be(f, 38, get_be(f, 38, 2) - 8, 2);
      fix_checksum(f, 14);
      probe("ACK of 16 bytes", 0, f, 0, "RX_MALFORMED");

      // Unknown or not-ready QPs
      build_frame(f, OP_ONLY, 4096, dup, 0, 0, 64);
      probe("QPN 4096", 1, f, 0, "RX_UNKNOWN_QP");
      build_frame(f, OP_ONLY, 24'hFFFFFF, dup, 0, 0, 64);
      probe("QPN 0xFFFFFF", 1, f, 0, "RX_UNKNOWN_QP");
      build_frame(f, OP_ONLY, 777, dup, 0, 0, 64);
      probe("QP 777 in reset", 1, f, 0, "RX_UNKNOWN_QP");
      build_frame(f, OP_ACK, 4095, next_ab, 0, 0, 0, 1, 6);
      probe("ACK for QP 4095 in reset", 0, f, 0, "RX_UNKNOWN_QP");

      // The connection still carries traffic both ways
      exchange(qa, qb, 2, 5000);
      wait_idle("rx_drops after the probes");
    endtask

    // Back-to-back frames with a per-QP cap of one event
    task test_rx_no_credit();
      byte unsigned f[$];
      counters_t earlier;
      counters_t later;
      int frames = 24;
      int unsigned accepted;
      int unsigned refused;
      logic [31:0] value;
      hosts[1].lock();
      hosts[1].reg_write(REG_QP_CAP, 1);
      hosts[1].reg_read(REG_QP_CAP, value);
      hosts[1].unlock();
      if (value != 1) tb_error($sformatf("rx_no_credit: QP_CAP reads %0d after writing 1", value));
      host_cq_setup(0, 0, 8);
      host_cq_setup(1, 0, 8);
      open_pair(50, 51, 12, 24'h001000, 24'h002000);
      repeat (1000) @(tick);
      read_all(earlier);
      for (int i = 0; i < frames; i++) begin
        build_frame(f, OP_ONLY, 51, 24'h000FFF - i, 0, 0, 16);
        inject(1, f);
      end
      wait_link_empty(1);
      repeat (2000) @(tick);
      read_all(later);
      accepted = later[1][counter_index("RX_FRAMES")] - earlier[1][counter_index("RX_FRAMES")];
      refused = later[1][counter_index("RX_NO_CREDIT")] - earlier[1][counter_index("RX_NO_CREDIT")];
      $display("figure: rx_no_credit %0d back-to-back frames with QP_CAP 1: %0d accepted, %0d without a credit",
               frames, accepted, refused);
      if (accepted + refused != frames)
        tb_error($sformatf("rx_no_credit: %0d accepted and %0d refused of %0d frames", accepted, refused, frames));
      if (refused == 0) tb_error("rx_no_credit: no frame was refused a credit");
      if (accepted == 0) tb_error("rx_no_credit: no frame was accepted");
      if (later[1][counter_index("PL_DUPLICATE")] - earlier[1][counter_index("PL_DUPLICATE")] != accepted)
        tb_error("rx_no_credit: PL_DUPLICATE does not match the frames accepted");
      for (int i = 0; i < NUM_COUNTERS; i++)
        if (count_named("RX_BAD_FLAG RX_MALFORMED RX_UNKNOWN_QP RX_FIFO_FULL PL_ACCEPTED PL_OUT_OF_WINDOW PL_NO_BUFFER PL_LENGTH_ERROR HI_AXI_ERROR",
                        counter_name(i)) != 0 && later[1][i] != earlier[1][i])
          tb_error($sformatf("rx_no_credit: %s moved by %0d", counter_name(i), later[1][i] - earlier[1][i]));
      exchange(50, 51, 4, 20000);
      wait_idle("rx_no_credit");
    endtask

    // Slow host writes on B fill its frame FIFO
    task test_rx_fifo_full();
      int unsigned full;
      nv_tb_store store = get_store(1);
      int saved = store.ready_pct;
      host_cq_setup(0, 0, 8);
      host_cq_setup(1, 0, 8);
      open_pair(60, 61, 12, 24'h00F000, 24'h00E000);
      for (int m = 0; m < 8; m++) recv(1, 61, 16384);
      settle();
      store.ready_pct = 2;
      store.wr_lat_min = 200;
      store.wr_lat_max = 400;
      for (int m = 0; m < 8; m++) send(0, 60, 16384);
      for (int i = 0; i < 100; i++) begin
        repeat (1000) @(tick);
        counter(1, "RX_FIFO_FULL", full);
        if (full != 0) break;
      end
      store.ready_pct = saved;
      store.wr_lat_min = 2;
      store.wr_lat_max = 24;
      wait_idle("rx_fifo_full");
      counter(1, "RX_FIFO_FULL", full);
      $display("figure: rx_fifo_full %0d frames dropped for want of FIFO room", full);
      if (full == 0) tb_error("rx_fifo_full: RX_FIFO_FULL stayed 0 with host writes at 2% ready");
    endtask

    // A message to a QP with no receive entry, then the entry is posted
    task test_no_recv_buffer();
      int unsigned no_buffer;
      int unsigned timeouts;
      longint unsigned writes;
      host_cq_setup(0, 0, 8);
      host_cq_setup(1, 0, 8);
      open_pair(70, 71, 11, 24'h010000, 24'h020000);
      settle();
      writes = get_store(1).wr_bursts;
      send(0, 70, 7000);
      do begin
        repeat (500) @(tick);
        counter(1, "PL_NO_BUFFER", no_buffer);
      end while (no_buffer == 0);
      if (get_store(1).wr_bursts != writes)
        tb_error($sformatf("no_recv_buffer: B made %0d write bursts with no receive entry",
                           get_store(1).wr_bursts - writes));
      repeat (2000) @(tick);
      recv(1, 71, 7000);
      recv(1, 71, 3000);
      send(0, 70, 3000);
      wait_idle("no_recv_buffer");
      counter(1, "PL_NO_BUFFER", no_buffer);
      counter(0, "PP_TIMEOUTS", timeouts);
      $display("figure: no_recv_buffer PL_NO_BUFFER %0d, sender timeouts %0d", no_buffer, timeouts);
      if (timeouts == 0) tb_error("no_recv_buffer: the sender recovered without a timeout");
    endtask

    // HOST INTERFACE
    task check_reset_values(input int e, input string what, input bit configured);
      reg_entry_t map[$];
      logic [31:0] value;
      read_register_table("sw/nv_regs.csv", map);
      hosts[e].lock();
      foreach (map[i]) begin
        if (map[i].access == "WO") continue;
        if (configured && map[i].addr < 16'h100 && map[i].addr != REG_QP_CAP && map[i].addr >= REG_LOCAL_MAC_LO)
          continue;
        hosts[e].reg_read(map[i].addr, value);
        if (map[i].addr == REG_STATUS) value[0] = 1'b0;
        if (value != map[i].reset)
          tb_error($sformatf("%s: engine %0d %s reads 0x%08h, reset value 0x%08h", what, e, map[i].name, value,
                             map[i].reset));
      end
      for (int k = 0; k < 16; k++) begin
        int qpn = k == 0 ? 0 : k == 1 ? qp_count - 1 : $urandom % qp_count;
        int cq = k == 0 ? 0 : k == 1 ? 255 : $urandom % 256;
        hosts[e].reg_write(REG_QP_STAT_SEL, qpn);
        hosts[e].reg_read(REG_QP_STAT, value);
        if (value != 0) tb_error($sformatf("%s: engine %0d QP %0d state reads 0x%08h after reset", what, e, qpn, value));
        hosts[e].reg_write(REG_CQ_STAT_SEL, cq);
        hosts[e].reg_read(REG_CQ_STAT, value);
        if (value != 0) tb_error($sformatf("%s: engine %0d CQ %0d state reads 0x%08h after reset", what, e, cq, value));
      end
      hosts[e].unlock();
    endtask

    // Every register of the map on an engine just out of reset
    task test_registers();
      reg_entry_t map[$];
      logic [31:0] value;
      logic [31:0] patterns[3] = '{32'hFFFF_FFFF, 32'hA5A5_A5A5, 32'h5A5A_5A5A};
      logic [15:0] unmapped[$] = '{16'h008, 16'h00C, 16'h040, 16'h0FC, 16'h13C, 16'h17C, 16'h19C, 16'h1FC, 16'h20C,
                                   16'h3FC, 16'h478, 16'h7FC, 16'h1000, 16'h4000, 16'h4400, 16'h8000, 16'h812C,
                                   16'hFFFC};
      nv_tb_axil_req first_read;
      nv_tb_axil_req first_write;
      int reserved_reads;
      read_register_table("sw/nv_regs.csv", map);
      hold_engine(1);
      repeat (16) @(tick);
      first_read = queue_access(1, 0, REG_STATUS);
      first_write = queue_access(1, 1, REG_LOCAL_IP, 32'h0102_0304);
      release_engine(1);
      while (!first_write.done) @(tick);
      if (first_read.resp != RESP_OKAY || first_read.data != 0)
        tb_error($sformatf("registers: STATUS read in the first cycle after reset answered %0d with 0x%08h",
                           first_read.resp, first_read.data));
      if (first_write.resp != RESP_OKAY) tb_error("registers: write in the second access after reset refused");
      hosts[1].wait_init_done();
      hosts[1].lock();
      hosts[1].reg_read(REG_LOCAL_IP, value);
      if (value != 32'h0102_0304) tb_error($sformatf("registers: LOCAL_IP written after reset reads 0x%08h", value));
      hosts[1].reg_write(REG_LOCAL_IP, 0);
      hosts[1].unlock();
      check_reset_values(1, "registers", 0);

      // Read-write fields take every pattern, read-only registers refuse writes
      hosts[1].lock();
      foreach (map[i]) begin
        if (map[i].access == "RW") begin
          foreach (patterns[p]) begin
            hosts[1].reg_write(map[i].addr, patterns[p]);
            hosts[1].reg_read(map[i].addr, value);
            if ((value & map[i].mask) != (patterns[p] & map[i].mask))
              tb_error($sformatf("registers: %s reads 0x%08h after writing 0x%08h (fields 0x%08h)", map[i].name,
                                 value, patterns[p], map[i].mask));
            if ((value & ~map[i].mask) != 0) reserved_reads++;
          end
          hosts[1].reg_write(map[i].addr, map[i].reset);
          hosts[1].reg_read(map[i].addr, value);
          if (value != map[i].reset)
            tb_error($sformatf("registers: %s reads 0x%08h after writing its reset value back", map[i].name, value));
        end else if (map[i].access == "RO") begin
          logic [31:0] held;
          hosts[1].reg_read(map[i].addr, held);
          hosts[1].reg_write(map[i].addr, ~held, RESP_SLVERR);
          hosts[1].reg_read(map[i].addr, value);
          if (value != held)
            tb_error($sformatf("registers: read-only %s changed from 0x%08h to 0x%08h by a refused write",
                               map[i].name, held, value));
        end
      end

      // Unmapped addresses answer SLVERR both ways and change nothing
      foreach (unmapped[i]) begin
        hosts[1].reg_read(unmapped[i], value, RESP_SLVERR);
        hosts[1].reg_write(unmapped[i], 32'hFFFF_FFFF, RESP_SLVERR);
      end
      hosts[1].unlock();
      check_reset_values(1, "registers after unmapped writes", 0);
      $display("figure: registers %0d registers, %0d unmapped addresses, %0d reads of RW registers with bits set outside the fields",
               map.size(), unmapped.size(), reserved_reads);

      // The engine works after all that
      bring_up(1);
      host_cq_setup(0, 0, 8);
      host_cq_setup(1, 0, 8);
      open_pair(80, 81, 12, 24'h000000, 24'h000000);
      exchange(80, 81, 2, 10000);
      wait_idle("registers");
    endtask

    // Doorbells for a QP in reset, past the ring, and going backwards
    task test_doorbells();
      counters_t earlier;
      counters_t later;
      longint unsigned reads;
      int qa = 90;
      int qb = 91;
      check_doorbells = 1;
      host_cq_setup(0, 0, 8);
      host_cq_setup(1, 0, 8);
      host_qp_open(1, qb, qa, 12, 2, 3, 24'h000300, 24'h000400, 0, 0);
      host_qp_open(0, qa, qb, 12, 2, 2, 24'h000400, 24'h000300, 0, 0);
      settle();
      read_all(earlier);
      reads = get_store(0).rd_bursts;
      doorbell(0, REG_SQ_DOORBELL, 700, 1);
      doorbell(0, REG_RQ_DOORBELL, 700, 1);
      doorbell(0, REG_SQ_DOORBELL, qa, 5);
      doorbell(0, REG_RQ_DOORBELL, qa, 5);
      doorbell(0, REG_SQ_DOORBELL, qa, 16'hFFFF);
      repeat (500) @(tick);
      read_all(later);
      check_moves("doorbells refused", 0, earlier, later, "HI_DB_IGNORED HI_DB_IGNORED HI_DB_IGNORED HI_DB_IGNORED HI_DB_IGNORED");
      if (get_store(0).rd_bursts != reads)
        tb_error($sformatf("doorbells: %0d reads after refused doorbells", get_store(0).rd_bursts - reads));

      // Four entries behind one doorbell fill the ring exactly
      for (int i = 0; i < 8; i++) recv(1, qb, 3000);
      settle();
      for (int i = 0; i < 4; i++) begin
        longint unsigned addr = get_store(0).alloc(3000, 128, $urandom % 128);
        hosts[0].write_send_entry(qa, 64'hD000_0000 + i, addr, 3000);
      end
      hosts[0].lock();
      hosts[0].reg_write(REG_SQ_DOORBELL, {4'd0, 12'(qa), 16'd4});
      hosts[0].unlock();
      wait_qp_idle(0, qa);
      doorbell(0, REG_SQ_DOORBELL, qa, 3);
      doorbell(0, REG_SQ_DOORBELL, qa, 9);
      for (int i = 0; i < 4; i++) send(0, qa, 3000);
      wait_idle("doorbells");
    endtask

    // A send CQ of two entries that the host does not drain
    task test_cq_overrun();
      longint unsigned base;
      int cq = 5;
      int qa = 100;
      int qb = 101;
      int unsigned overruns;
      int unsigned producer;
      bit flag;
      nv_tb_cqe_t c;
      host_cq_setup(0, 0, 8);
      host_cq_setup(1, 0, 8);
      base = get_store(0).alloc(4096, 4096, 0);
      get_store(0).fill(base, 64, 8'h00);
      void'(get_store(0).add_region(base, 64, "CQ 5 ring"));
      hosts[0].lock();
      hosts[0].reg_write(REG_CQ_BASE_LO, base[31:0]);
      hosts[0].reg_write(REG_CQ_BASE_HI, base[63:32]);
      hosts[0].reg_write(REG_CQ_LOG, 1);
      hosts[0].reg_write(REG_CQ_CMD, cq);
      hosts[0].unlock();
      host_qp_open(1, qb, qa, 12, 6, 6, 24'h000000, 24'h000000, 0, 0);
      host_qp_open(0, qa, qb, 12, 6, 6, 24'h000000, 24'h000000, cq, 0);
      for (int i = 0; i < 4; i++) recv(1, qb, 2000);
      settle();
      for (int i = 0; i < 3; i++) send(0, qa, 2000);
      for (int i = 0; i < 200; i++) begin
        repeat (200) @(tick);
        counter(0, "HI_CQ_OVERRUN", overruns);
        if (overruns != 0) break;
      end
      repeat (2000) @(tick);
      hosts[0].cq_stat(cq, flag, producer);
      $display("figure: cq_overrun HI_CQ_OVERRUN %0d, CQ_STAT overrun %0d producer %0d", overruns, flag, producer);
      if (overruns != 1 || !flag || producer != 2)
        tb_error($sformatf("cq_overrun: HI_CQ_OVERRUN %0d, overrun flag %0d, producer %0d; expected 1, 1, 2",
                           overruns, flag, producer));
      injected[0][counter_index("HI_CQ_OVERRUN")] = 1;

      // Two entries reach the model, the third was dropped
      for (int slot = 0; slot < 2; slot++) begin
        c = decode_cqe(get_store(0), base + slot * CQE_BYTES);
        c.cq = cq;
        c.slot = slot;
        if ((get_store(0).read_byte(base + slot * CQE_BYTES + 31) & 1) != 1)
          tb_error($sformatf("cq_overrun: slot %0d has phase 0 on the first pass", slot));
        model.completion(0, c);
        hosts[0].rings[qa].sq_outstanding--;
      end
      begin
        nv_tb_qp q = model.find(0, qa);
        if (q.sq_pending.size() != 1)
          tb_error($sformatf("cq_overrun: %0d send entries left, expected the dropped one", q.sq_pending.size()));
        else void'(q.sq_pending.pop_front());
        hosts[0].rings[qa].sq_outstanding--;
      end

      // The ring goes on once the host returns its slots
      hosts[0].lock();
      hosts[0].reg_write(REG_CQ_DOORBELL, {8'd0, 8'(cq), 16'd2});
      hosts[0].unlock();
      send(0, qa, 500);
      for (int i = 0; i < 2000 && (get_store(0).read_byte(base + 31) & 1) != 0; i++) repeat (50) @(tick);
      c = decode_cqe(get_store(0), base);
      c.cq = cq;
      c.slot = 2;
      if ((get_store(0).read_byte(base + 31) & 1) != 0) tb_error("cq_overrun: no completion on the second pass");
      else begin
        model.completion(0, c);
        hosts[0].rings[qa].sq_outstanding--;
      end
      hosts[0].cq_stat(cq, flag, producer);
      if (!flag || producer != 3)
        tb_error($sformatf("cq_overrun: after the second pass overrun %0d producer %0d, expected 1 and 3", flag,
                           producer));
      hosts[0].lock();
      hosts[0].reg_write(REG_CQ_DOORBELL, {8'd0, 8'(cq), 16'd3});
      hosts[0].unlock();
      wait_idle("cq_overrun");
    endtask

    // A payload read error on the second message of A's send queue
    task read_error_pair(input int qa, input int qb);
      longint unsigned addr;
      longint unsigned wr_id;
      int state;
      int status;
      nv_tb_qp q;
      host_qp_open(1, qb, qa, 12, 4, 4, 24'h000000, 24'h000000, 0, 0);
      host_qp_open(0, qa, qb, 12, 4, 4, 24'h000000, 24'h000000, 0, 0);
      for (int m = 0; m < 3; m++) recv(1, qb, 16384);
      settle();
      model.expect_drain(0, qa, ST_DMA_ERROR);
      send(0, qa, 16384);
      addr = get_store(0).alloc(16384, 4096, 0);
      get_store(0).set_error_range(addr + 8192, addr + 8192 + 128);
      wr_id = {8'd0, 24'(qa), 32'(wr_id_serial++)};
      hosts[0].post_send(qa, wr_id, addr, 16384);
      send(0, qa, 16384);
      axi_error_expected[0] = 1;
      wait_qp_idle(0, qa);
      wait_qp_state(0, qa, QP_STATE_ERROR);
      expect_qp_state(0, qa, QP_STATE_ERROR, ST_DMA_ERROR);
      q = model.find(0, qa);
      if (q.status_count[ST_DMA_ERROR] != 1)
        tb_error($sformatf("read error: QP %0d completed %0d sends with DMA_ERROR, expected 1", qa,
                           q.status_count[ST_DMA_ERROR]));
      get_store(0).set_error_range(0, 0);
      host_qp_reset(1, qb);
      wait_qp_idle(1, qb);
      wait_qp_state(1, qb, QP_STATE_RESET);
    endtask

    task test_axi_read_error();
      host_cq_setup(0, 0, 8);
      host_cq_setup(1, 0, 8);
      check_packet_count = 0;
      read_error_pair(110, 111);
      host_qp_reset(0, 110);
      wait_qp_state(0, 110, QP_STATE_RESET);
      open_pair(110, 111, 12, 24'h000500, 24'h000600);
      exchange(110, 111, 2, 9000);
      wait_idle("axi_read_error");
    endtask

    // Error responses to the work-entry fetches of an SQ and an RQ
    task test_axi_fetch_error();
      int qa = 120;
      int qb = 121;
      host_cq_setup(0, 0, 8);
      host_cq_setup(1, 0, 8);
      check_packet_count = 0;
      open_pair(qa, qb, 12, 24'h000000, 24'h000000);
      exchange(qa, qb, 1, 5000);
      wait_idle("axi_fetch_error first exchange");
      repeat (2000) @(tick);

      model.expect_drain(0, qa, ST_DMA_ERROR);
      axi_error_expected[0] = 1;
      get_store(0).set_error_nth(1, 0);
      send(0, qa, 5000);
      wait_qp_idle(0, qa);
      wait_qp_state(0, qa, QP_STATE_ERROR);
      expect_qp_state(0, qa, QP_STATE_ERROR, ST_DMA_ERROR);

      model.expect_drain(1, qb, ST_DMA_ERROR);
      axi_error_expected[1] = 1;
      get_store(1).set_error_nth(1, 0);
      recv(1, qb, 5000);
      wait_qp_idle(1, qb);
      wait_qp_state(1, qb, QP_STATE_ERROR);
      expect_qp_state(1, qb, QP_STATE_ERROR, ST_DMA_ERROR);

      host_qp_reset(0, qa);
      host_qp_reset(1, qb);
      wait_qp_state(0, qa, QP_STATE_RESET);
      wait_qp_state(1, qb, QP_STATE_RESET);
      open_pair(qa, qb, 12, 24'h000100, 24'h000200);
      exchange(qa, qb, 2, 5000);
      wait_idle("axi_fetch_error");
    endtask

    // RESETS
    // One engine is reset in mid-traffic. Its peer's QPs fail on retries,
    // refuse doorbells and opens in error, and connect again after a reset.
    task test_engine_reset(input int victim);
      int peer = 1 - victim;
      int qpn_a[4] = '{10, 11, 12, 13};
      int qpn_b[4] = '{20, 21, 22, 23};
      int reset_cycles = 4 + $urandom % 60;
      longint unsigned start;
      longint unsigned sent;
      counters_t earlier;
      counters_t later;
      check_packet_count = 0;
      check_doorbells = 1;
      host_cq_setup(0, 0, 10);
      host_cq_setup(1, 0, 10);
      foreach (qpn_a[i]) open_pair(qpn_a[i], qpn_b[i], 12, $urandom, $urandom);
      for (int m = 0; m < 4; m++)
        foreach (qpn_a[i]) begin
          recv(1, qpn_b[i], 65536);
          recv(0, qpn_a[i], 65536);
        end
      settle();
      for (int m = 0; m < 4; m++)
        foreach (qpn_a[i]) begin
          send(0, qpn_a[i], 65536);
          send(1, qpn_b[i], 65536);
        end
      start = links[victim].data_frames;
      while (links[victim].data_frames < start + 60) @(tick);
      foreach (qpn_a[i]) model.expect_drain(peer, peer == 0 ? qpn_a[i] : qpn_b[i], ST_RETRY_EXCEEDED);
      $display("[%0t] engine_reset: engine %s in reset for %0d cycles", $time, victim == 0 ? "A" : "B", reset_cycles);
      hold_engine(victim);
      repeat (reset_cycles) @(tick);
      release_engine(victim);
      bring_up(victim);
      host_cq_setup(victim, 0, 10);

      // Something unconfirmed on every peer QP, so each one times out
      foreach (qpn_a[i]) send(peer, peer == 0 ? qpn_a[i] : qpn_b[i], 1000);
      wait_idle("engine_reset drain");
      foreach (qpn_a[i]) begin
        int q = peer == 0 ? qpn_a[i] : qpn_b[i];
        int v = victim == 0 ? qpn_a[i] : qpn_b[i];
        wait_qp_state(peer, q, QP_STATE_ERROR);
        expect_qp_state(peer, q, QP_STATE_ERROR, ST_RETRY_EXCEEDED);
        expect_qp_state(victim, v, QP_STATE_RESET);
      end

      // A QP in error or reset ignores doorbells, and one in error refuses an open
      wait_link_empty(victim);
      repeat (200) @(tick);
      sent = links[peer].frames;
      read_all(earlier);
      doorbell(peer, REG_SQ_DOORBELL, peer == 0 ? qpn_a[0] : qpn_b[0], hosts[peer].rings[peer == 0 ? qpn_a[0] : qpn_b[0]].sq_producer + 1);
      doorbell(peer, REG_RQ_DOORBELL, peer == 0 ? qpn_a[1] : qpn_b[1], hosts[peer].rings[peer == 0 ? qpn_a[1] : qpn_b[1]].rq_producer + 1);
      doorbell(victim, REG_SQ_DOORBELL, victim == 0 ? qpn_a[0] : qpn_b[0], 1);
      host_qp_open(peer, peer == 0 ? qpn_a[0] : qpn_b[0], peer == 0 ? qpn_b[0] : qpn_a[0], 12, 6, 6, 0, 0, 0, 0, 0);
      host_qp_reset(victim, victim == 0 ? qpn_a[1] : qpn_b[1], 0);
      repeat (200) @(tick);
      read_all(later);
      check_moves("engine_reset commands in error", peer, earlier, later, "HI_DB_IGNORED HI_DB_IGNORED HI_CMD_REFUSED",
                  "HI_DB_IGNORED HI_CMD_REFUSED");
      if (links[peer].frames != sent)
        tb_error($sformatf("engine_reset: engine %s sent %0d frames with every QP in error", peer == 0 ? "A" : "B",
                           links[peer].frames - sent));

      foreach (qpn_a[i]) host_qp_reset(peer, peer == 0 ? qpn_a[i] : qpn_b[i]);
      foreach (qpn_a[i]) wait_qp_state(peer, peer == 0 ? qpn_a[i] : qpn_b[i], QP_STATE_RESET);
      foreach (qpn_a[i]) open_pair(qpn_a[i], qpn_b[i], 12, $urandom, $urandom);
      foreach (qpn_a[i]) exchange(qpn_a[i], qpn_b[i], 1, 30000);
      wait_idle("engine_reset reconnected");
    endtask

    // An access, a doorbell, a command and a frame waiting as reset ends
    task test_reset_first_cycle();
      nv_tb_axil_req status_read;
      nv_tb_axil_req bell;
      nv_tb_axil_req command;
      nv_tb_axil_req command_status;
      byte unsigned f[$];
      int unsigned values[NUM_COUNTERS];
      host_cq_setup(0, 0, 8);
      host_cq_setup(1, 0, 8);
      open_pair(5, 6, 12, 24'h000100, 24'h000200);
      exchange(5, 6, 1, 5000);
      wait_idle("reset_first_cycle traffic");
      hold_engine(1);
      repeat (20) @(tick);
      status_read = queue_access(1, 0, REG_STATUS);
      bell = queue_access(1, 1, REG_SQ_DOORBELL, {4'd0, 12'd6, 16'd1});
      command = queue_access(1, 1, REG_QP_CMD, {QP_CMD_OPEN, 12'd0, 16'd6});
      command_status = queue_access(1, 0, REG_QP_CMD_STATUS);
      release_engine(1);
      repeat (2) @(tick);
      build_frame(f, OP_ONLY, 6, 24'h000100, 0, 0, 64);
      inject(1, f);
      while (!command_status.done) @(tick);
      if (status_read.resp != RESP_OKAY || status_read.data != 0)
        tb_error($sformatf("reset_first_cycle: STATUS answered %0d with 0x%08h", status_read.resp, status_read.data));
      if (bell.resp != RESP_OKAY || command.resp != RESP_OKAY)
        tb_error($sformatf("reset_first_cycle: doorbell answered %0d, QP_CMD %0d", bell.resp, command.resp));
      if (command_status.resp != RESP_OKAY || command_status.data[1:0] != 2'b10)
        tb_error($sformatf("reset_first_cycle: QP_CMD_STATUS 0x%08h after an open before init_done",
                           command_status.data));
      bring_up(1);
      wait_link_empty(1);
      repeat (200) @(tick);
      hosts[1].read_counters(values);
      for (int i = 0; i < NUM_COUNTERS; i++) begin
        int expected = count_named("HI_DB_IGNORED HI_CMD_REFUSED RX_UNKNOWN_QP", counter_name(i));
        if (values[i] != expected)
          tb_error($sformatf("reset_first_cycle: %s is %0d after reset, expected %0d", counter_name(i), values[i],
                             expected));
      end
      cmd_refused_expected[1] = 1;
      doorbells_ignored[1] = 1;
      check_doorbells = 1;

      host_qp_reset(0, 5);
      wait_qp_state(0, 5, QP_STATE_RESET);
      host_cq_setup(1, 0, 8);
      open_pair(5, 6, 12, 24'h000300, 24'h000400);
      exchange(5, 6, 2, 5000);
      wait_idle("reset_first_cycle");
    endtask

    // After a start from random state: reset values and a short exchange
    task test_random_start();
      check_reset_values(0, "random_start", 1);
      check_reset_values(1, "random_start", 1);
      host_cq_setup(0, 0, 8);
      host_cq_setup(1, 0, 8);
      for (int i = 0; i < 4; i++)
        open_pair(qp_number(i * 1000 + 7), qp_number(4095 - i * 999), rand_range(8, 12), $urandom, $urandom);
      for (int i = 0; i < 4; i++) exchange(qp_number(i * 1000 + 7), qp_number(4095 - i * 999), 2, rand_range(0, 20000));
      wait_idle("random_start");
    endtask

    // RANDOM TRAFFIC WITH ERRORS
    // Malformed, flagged and unknown-QP frames into both engines, unmapped
    // register accesses, a payload read error on one connection, link faults
    // and backpressure from the plusargs.
    task background_frames();
      byte unsigned f[$];
      while (!stop_background) begin
        int e = $urandom % 2;
        int kind = $urandom % 4;
        int target = e == 1 ? 200 + $urandom % 8 : 100 + $urandom % 8;
        repeat (rand_range(50, 800)) @(tick);
        build_frame(f, $urandom % 2 ? OP_ACK : OP_MIDDLE, target, $urandom, $urandom, 0, $urandom % 600,
                    $urandom % 3, 5 + $urandom % 11);
        case (kind)
          0: begin
            f[ip_start(f) + 9] = 6;
            fix_checksum(f, ip_start(f));
            injected[e][counter_index("RX_MALFORMED")]++;
            inject(e, f);
          end
          1: begin
            set_be(f, ip_start(f) + 2, get_be(f, ip_start(f) + 2, 2) + 2, 2);
            fix_checksum(f, ip_start(f));
            injected[e][counter_index("RX_MALFORMED")]++;
            inject(e, f);
          end
          2: begin
            inject(e, f, 1);
          end
          default: begin
            build_frame(f, OP_ONLY, 4096 + $urandom % 100000, $urandom, 0, 0, $urandom % 300);
            injected[e][counter_index("RX_UNKNOWN_QP")]++;
            inject(e, f);
          end
        endcase
        background_injected++;
      end
    endtask

    task background_accesses();
      logic [31:0] value;
      while (!stop_background) begin
        int e = $urandom % 2;
        repeat (rand_range(200, 2000)) @(tick);
        hosts[e].lock();
        if ($urandom % 2) hosts[e].reg_read(16'h0300 + 4 * ($urandom % 64), value, RESP_SLVERR);
        else hosts[e].reg_write(REG_COUNTER_BASE + 4 * ($urandom % NUM_COUNTERS), $urandom, RESP_SLVERR);
        hosts[e].unlock();
        unmapped_accesses++;
      end
    endtask

    task test_random_errors();
      check_packet_count = 0;
      host_cq_setup(0, 0, 10);
      host_cq_setup(1, 0, 10);
      for (int i = 0; i < 8; i++) open_pair(100 + i, 200 + i, rand_range(8, 12), $urandom, $urandom);
      fork
        background_frames();
        background_accesses();
      join_none
      fork
        read_error_pair(150, 250);
        exchange_pairs(6);
      join
      wait_idle("random_errors");
      stop_background = 1;
      repeat (5000) @(tick);
      $display("figure: random_errors %0d frames injected (%0d + %0d malformed, %0d + %0d unknown QP), %0d unmapped register accesses",
               background_injected, injected[0][counter_index("RX_MALFORMED")],
               injected[1][counter_index("RX_MALFORMED")], injected[0][counter_index("RX_UNKNOWN_QP")],
               injected[1][counter_index("RX_UNKNOWN_QP")], unmapped_accesses);
      if (background_injected == 0 || unmapped_accesses == 0) tb_error("random_errors: nothing was injected");
    endtask

    virtual task run_test();
      case (test_name)
        "rx_headers":        test_rx_headers();
        "rx_drops":          test_rx_drops();
        "rx_no_credit":      test_rx_no_credit();
        "rx_fifo_full":      test_rx_fifo_full();
        "no_recv_buffer":    test_no_recv_buffer();
        "registers":         test_registers();
        "doorbells":         test_doorbells();
        "cq_overrun":        test_cq_overrun();
        "axi_read_error":    test_axi_read_error();
        "axi_fetch_error":   test_axi_fetch_error();
        "engine_reset_a":    test_engine_reset(0);
        "engine_reset_b":    test_engine_reset(1);
        "reset_first_cycle": test_reset_first_cycle();
        "random_start":      test_random_start();
        "random_errors":     test_random_errors();
        default:             super.run_test();
      endcase
    endtask

    // Counts the test caused on purpose. A frame dropped for FIFO room is not
    // judged further, so it may take the place of an injected one.
    virtual task check_engine(input int e, input int unsigned counters[NUM_COUNTERS]);
      int unsigned adjusted[NUM_COUNTERS] = counters;
      int unsigned full = counters[counter_index("RX_FIFO_FULL")];
      int malformed = counter_index("RX_MALFORMED");
      int unknown = counter_index("RX_UNKNOWN_QP");
      int overrun = counter_index("HI_CQ_OVERRUN");
      int ignored = counter_index("HI_DB_IGNORED");
      if (injected[e][malformed] + injected[e][unknown] + injected[e][overrun] != 0)
        $display("engine %s RX_MALFORMED=%0d RX_UNKNOWN_QP=%0d HI_CQ_OVERRUN=%0d (injected %0d, %0d, %0d)",
                 e == 0 ? "A" : "B", counters[malformed], counters[unknown], counters[overrun], injected[e][malformed],
                 injected[e][unknown], injected[e][overrun]);
      if (counters[malformed] > injected[e][malformed] || counters[malformed] + full < injected[e][malformed])
        tb_error($sformatf("engine %0d RX_MALFORMED is %0d, %0d malformed frames injected (RX_FIFO_FULL %0d)", e,
                           counters[malformed], injected[e][malformed], full));
      else adjusted[malformed] = 0;
      if (counters[unknown] + full < injected[e][unknown])
        tb_error($sformatf("engine %0d RX_UNKNOWN_QP is %0d, %0d frames for unknown QPs injected", e,
                           counters[unknown], injected[e][unknown]));
      adjusted[overrun] = counters[overrun] - injected[e][overrun];
      if (check_doorbells && counters[ignored] != doorbells_ignored[e])
        tb_error($sformatf("engine %0d HI_DB_IGNORED is %0d, the test rang %0d doorbells to be ignored", e,
                           counters[ignored], doorbells_ignored[e]));
      super.check_engine(e, adjusted);
    endtask
  endclass

endpackage
