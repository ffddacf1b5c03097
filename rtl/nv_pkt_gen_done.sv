// Confirmations answered by tag once the payload reads of their QP below una have returned
module nv_pkt_gen_done
  import nv_pkg::*;
  import nv_pkt_gen_pkg::*;
#(
    parameter nv_cfg_t CFG = NV_CFG_DEFAULT,
    parameter int unsigned DEPTH = CQ_REQ_DEPTH,
    localparam int unsigned NID = CFG.max_reads + CFG.retx_slots
) (
    input logic clk,
    input logic rst_n,

    // Committed chunks
    input logic         commit_valid,
    // Only the ID and PSN of a chunk are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input nv_pg_chunk_t commit,
    /* verilator lint_on UNUSEDSIGNAL */

    // Read state of the read stage, by read ID
    input logic [NID-1:0] id_busy,
    input qpn_t           id_qpn    [NID],
    input logic [NID-1:0] chunk_done,

    // Confirmation leaving the table pipeline
    input logic    confirm_mark_valid,
    input qpn_t    confirm_mark_qpn,
    input psn_t    confirm_mark_una,
    input cq_tag_t confirm_mark_tag,

    output logic        confirm_done_valid,
    output nv_confirm_t confirm_done
);

  localparam int unsigned ID_IDX_W = $clog2(NID);

  typedef logic [ID_IDX_W-1:0] idx_t;

  // READS OUTSTANDING
  // A committed chunk with lines is read from its commit until chunk_done, new data and resends
  // alike. A resend or probe may overtake the first read of its PSN, so a confirmed message
  // may still have its new-data read out. A chunk without lines has chunk_done from the cycle
  // after its commit.
  psn_t           read_psn[NID];
  logic [NID-1:0] reading;

  assign reading = id_busy & ~chunk_done;

  always_ff @(posedge clk) begin
    if (commit_valid) begin
      read_psn[idx_t'(commit.id)] <= commit.psn;
    end
  end

  // MARK
  // The mark is registered before the snapshot, so that no compare sits behind T7. A chunk
  // committing in the mark's cycle is then already in id_busy, and one committing in the next
  // cycle belongs to an op behind the confirmation.
  logic              mark_valid;
  qpn_t              mark_qpn;
  psn_t              mark_una;
  cq_tag_t           mark_tag;
  logic    [NID-1:0] snapshot;
  logic              snapshot_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_valid <= 1'b0;
    end else begin
      mark_valid <= confirm_mark_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (confirm_mark_valid) begin
      mark_qpn <= confirm_mark_qpn;
      mark_una <= confirm_mark_una;
      mark_tag <= confirm_mark_tag;
    end
  end

  always_comb begin
    for (int idx = 0; idx < NID; idx++) begin
      snapshot[idx] = reading[idx] && (id_qpn[idx] == mark_qpn) && psn_lt(read_psn[idx], mark_una);
    end
  end

  assign snapshot_empty = (snapshot == '0);

  // ENTRIES BY TAG
  logic         [DEPTH-1:0]          entry_valid;
  logic         [DEPTH-1:0]          entry_empty;  // wait set empty, written with it
  logic         [DEPTH-1:0][NID-1:0] entry_wait;
  confirm_cnt_t                      entry_count                                     [DEPTH];
  logic         [DEPTH-1:0]          mark_hit;
  logic         [DEPTH-1:0]          mark_join;
  logic         [DEPTH-1:0][NID-1:0] kept_wait;
  logic         [DEPTH-1:0]          kept_empty;

  // ANSWER PICK
  // Rotating priority: entries above the last answered one go first.
  logic         [DEPTH-1:0]          ready;
  logic         [DEPTH-1:0]          ready_above;
  logic         [DEPTH-1:0]          above;
  logic         [DEPTH-1:0]          grant;
  logic                              grant_any;
  cq_tag_t                           grant_tag;
  confirm_cnt_t                      grant_count;

  assign ready = entry_valid & entry_empty;
  assign ready_above = ready & above;
  assign grant_any = (ready != '0);
  assign grant       = (ready_above != '0) ? (ready_above & (~ready_above + 1'b1)) :
                                             (ready & (~ready + 1'b1));

  always_comb begin
    grant_tag   = '0;
    grant_count = '0;
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (grant[entry]) begin
        grant_tag   = grant_tag | cq_tag_t'(entry);
        grant_count = grant_count | entry_count[entry];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above              <= '0;
      confirm_done_valid <= 1'b0;
    end else begin
      confirm_done_valid <= grant_any;
      if (grant_any) begin
        above <= ~((grant << 1) - 1'b1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (grant_any) begin
      confirm_done.tag   <= grant_tag;
      confirm_done.count <= grant_count;
    end
  end

  // ENTRY UPDATE
  // A mark joins a waiting entry of its tag. A mark for the entry answered in the same cycle
  // opens it afresh, because the answer carries the old count. The wait set of a closed entry
  // is stale and is dropped when a mark opens it.
  always_comb begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      mark_hit[entry]   = mark_valid && (mark_tag == cq_tag_t'(entry));
      mark_join[entry]  = mark_hit[entry] && entry_valid[entry] && !grant[entry];
      kept_wait[entry]  = entry_wait[entry] & ~chunk_done;
      kept_empty[entry] = (kept_wait[entry] == '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= '0;
    end else begin
      entry_valid <= (entry_valid & ~grant) | mark_hit;
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      if (mark_hit[entry]) begin
        entry_wait[entry]  <= (entry_valid[entry] ? kept_wait[entry] : '0) | snapshot;
        entry_empty[entry] <= (!entry_valid[entry] || kept_empty[entry]) && snapshot_empty;
        entry_count[entry] <= mark_join[entry] ? entry_count[entry] + 1'b1 : confirm_cnt_t'(1);
      end else begin
        entry_wait[entry]  <= kept_wait[entry];
        entry_empty[entry] <= kept_empty[entry];
      end
    end
  end

`ifndef SYNTHESIS
  // Marks not yet answered, by tag, counted at the ports
  int unsigned marks_open[DEPTH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        marks_open[entry] <= 0;
      end
    end else begin
      for (int entry = 0; entry < DEPTH; entry++) begin
        marks_open[entry] <= marks_open[entry] +
            ((confirm_mark_valid && (confirm_mark_tag == cq_tag_t'(entry))) ? 1 : 0) -
            ((confirm_done_valid && (confirm_done.tag == cq_tag_t'(entry))) ?
             int'(confirm_done.count) : 0);
      end
    end
  end

  // Between marks a waiting entry only loses IDs, and a mark adds only its snapshot.
  logic [DEPTH-1:0][NID-1:0] wait_bound;
  logic [DEPTH-1:0]          wait_checked;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_checked <= '0;
    end else begin
      wait_checked <= entry_valid & ~grant;
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < DEPTH; entry++) begin
      wait_bound[entry] <= entry_wait[entry] | (mark_hit[entry] ? snapshot : '0);
    end
  end

  a_mark_tag_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    confirm_mark_valid |-> (int'(confirm_mark_tag) < DEPTH));
  a_answer_open_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    confirm_done_valid |-> (confirm_done.count != '0) &&
                           (marks_open[confirm_done.tag] >= int'(confirm_done.count)));
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant) && ((grant & ~ready) == '0));

  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry_check
    a_answer_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
      grant[entry] |-> entry_valid[entry] && (entry_wait[entry] == '0));
    a_empty_flag :
    assert property (@(posedge clk) disable iff (!rst_n)
      entry_valid[entry] |-> (entry_empty[entry] == (entry_wait[entry] == '0)));
    a_wait_only_clears :
    assert property (@(posedge clk) disable iff (!rst_n)
      wait_checked[entry] |-> ((entry_wait[entry] & ~wait_bound[entry]) == '0));
    a_count_room :
    assert property (@(posedge clk) disable iff (!rst_n)
      mark_join[entry] |-> (entry_count[entry] != '1));
    a_count_marks :
    assert property (@(posedge clk) disable iff (!rst_n)
      entry_valid[entry] |-> (entry_count[entry] != '0));
  end
`endif

endmodule
