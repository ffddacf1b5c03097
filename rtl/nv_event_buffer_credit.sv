// Event credit check: per-QP grant counts against the cap and the shared room
module nv_event_buffer_credit #(
    parameter  int unsigned NUM_QP  = 4096,
    parameter  int unsigned COUNT_W = 16,
    localparam int unsigned QP_AW   = $clog2(NUM_QP)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               init_done,
    input  logic [  QP_AW-1:0] sweep_idx,
    input  logic [       15:0] qp_cap,
    // request and response
    input  logic               req_valid,
    input  logic [  QP_AW-1:0] req_idx,
    output logic               rsp_valid,
    output logic               rsp_ok,
    // queued counts of the QP, one cycle after the read
    output logic               count_rd_valid,
    output logic [  QP_AW-1:0] count_rd_idx,
    input  logic [COUNT_W-1:0] count_unc,
    input  logic [COUNT_W-1:0] count_deq,
    // shared room, decided in the check cycle
    input  logic               room
);

  typedef logic [COUNT_W-1:0] count_t;

  // READ
  logic               check_valid;
  logic               check_swept;  // requested after the sweep, so the counts are read
  logic   [QP_AW-1:0] check_idx;
  count_t             granted_rdata;

  assign count_rd_valid = req_valid;
  assign count_rd_idx   = req_idx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid <= 1'b0;
      check_swept <= 1'b0;
      check_idx   <= '0;
    end else begin
      check_valid <= req_valid;
      check_swept <= init_done;
      check_idx   <= req_idx;
    end
  end

  // CHECK
  // Grants of the previous check are forwarded, so the QP's own grant count
  // is exact. The queued counts from the lists may lag by a cycle or two.
  logic               last_grant;
  logic   [QP_AW-1:0] last_idx;
  count_t             last_granted;
  count_t             granted;
  count_t             held;
  logic               under_cap;
  logic               grant;

  assign granted   = (last_grant && (last_idx == check_idx)) ? last_granted : granted_rdata;
  assign held      = granted + count_unc - count_deq;
  assign under_cap = 32'(held) < 32'(qp_cap);
  // A request in the sweep's last cycle reads a count not yet cleared.
  assign grant     = check_valid && check_swept && under_cap && room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_grant   <= 1'b0;
      last_idx     <= '0;
      last_granted <= '0;
      rsp_valid    <= 1'b0;
      rsp_ok       <= 1'b0;
    end else begin
      last_grant   <= grant;
      last_idx     <= check_idx;
      last_granted <= granted + 1'b1;
      rsp_valid    <= check_valid;
      rsp_ok       <= grant;
    end
  end

  // GRANT COUNTS
  logic               granted_we;
  logic   [QP_AW-1:0] granted_waddr;
  count_t             granted_wdata;

  assign granted_we    = !init_done || grant;
  assign granted_waddr = init_done ? check_idx : sweep_idx;
  assign granted_wdata = init_done ? granted + 1'b1 : '0;

  nv_ram_1r1w #(
      .DEPTH(NUM_QP),
      .WIDTH(COUNT_W)
  ) u_granted_ram (
      .clk  (clk),
      .we   (granted_we),
      .waddr(granted_waddr),
      .wdata(granted_wdata),
      .re   (req_valid),
      .raddr(req_idx),
      .rdata(granted_rdata)
  );

`ifndef SYNTHESIS
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_rsp_two_cycles :
  assert property (req_valid |-> ##2 rsp_valid);
`endif

endmodule
