// Confirmations answered once the resend reads issued before them have returned
module nv_pkt_gen_done
  import nv_pkg::*;
  import nv_pkt_gen_pkg::*;
#(
    parameter nv_cfg_t CFG = NV_CFG_DEFAULT,
    parameter int unsigned DEPTH = 16,
    localparam int unsigned NID = CFG.max_reads + CFG.retx_slots
) (
    input logic clk,
    input logic rst_n,

    // Committed chunks
    input logic         commit_valid,
    // Only the ID, QP, PSN, kind and line count of a chunk are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input nv_pg_chunk_t commit,
    /* verilator lint_on UNUSEDSIGNAL */

    // Read data fully returned, by read ID
    input logic [NID-1:0] chunk_done,

    // Confirmation leaving the table pipeline
    input logic confirm_mark_valid,
    input qpn_t confirm_mark_qpn,
    input psn_t confirm_mark_una,

    output logic confirm_done
);

  localparam int unsigned ID_IDX_W = $clog2(NID);

  typedef logic [ID_IDX_W-1:0] idx_t;

  // RESEND READS OUTSTANDING
  // New-data reads are left out. Their packets have not been sent when they are issued, so
  // the peer cannot have confirmed their message. A resend at or above the confirmation's una
  // is left out too, because a confirmed message lies wholly below the cumulative PSN.
  logic [NID-1:0] reading;
  logic [NID-1:0] issued;
  qpn_t           read_qpn   [NID];
  psn_t           read_psn   [NID];
  logic [NID-1:0] qpn_match;
  logic [NID-1:0] snapshot;
  idx_t           commit_idx;

  assign commit_idx = idx_t'(commit.id);

  always_comb begin
    issued = '0;
    if (commit_valid && commit.retx && (commit.lines != '0)) begin
      issued[commit_idx] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading <= '0;
    end else begin
      reading <= (reading & ~chunk_done) | issued;
    end
  end

  always_ff @(posedge clk) begin
    if (commit_valid) begin
      read_qpn[commit_idx] <= commit.qpn;
      read_psn[commit_idx] <= commit.psn;
    end
  end

  always_comb begin
    for (int idx = 0; idx < NID; idx++) begin
      qpn_match[idx] = (read_qpn[idx] == confirm_mark_qpn) &&
          psn_lt(read_psn[idx], confirm_mark_una);
    end
  end

  // A chunk committing in the mark's cycle is the mark's own resend and counts as well.
  assign snapshot = ((reading & ~chunk_done & qpn_match) |
                     ((commit.qpn == confirm_mark_qpn) && psn_lt(
      commit.psn, confirm_mark_una
  ) ? issued : '0));

  // CONFIRMATIONS IN ORDER
  /* verilator lint_off PINCONNECTEMPTY */
  nv_pkt_gen_waitq #(
      .DEPTH (DEPTH),
      .NID   (NID),
      .data_t(logic)
  ) u_confirm_wait (
      .clk       (clk),
      .rst_n     (rst_n),
      .mark_valid(confirm_mark_valid),
      .mark_data (1'b0),
      .mark_wait (snapshot),
      .clear     (chunk_done),
      .head_data (),
      .head_hold (1'b0),
      .done_valid(confirm_done),
      .done_data ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

`ifndef SYNTHESIS
  a_issue_free :
  assert property (@(posedge clk) disable iff (!rst_n) (issued & reading) == '0);
  // The head waits only for resend reads still outstanding.
  a_wait_reading :
  assert property (@(posedge clk) disable iff (!rst_n)
    u_confirm_wait.entry_valid[u_confirm_wait.head] |->
        (u_confirm_wait.entry_wait[u_confirm_wait.head] & ~reading) == '0);
`endif

endmodule
