package nv_tb_axil_pkg;
  import nv_tb_pkg::*;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Register accesses of one engine, carried out by the nv_tb_axil module
  class nv_tb_axil_master;
    int engine;
    realtime last_read_time;    // response of the latest read

    function new(int engine);
      this.engine = engine;
    endfunction

    task access(nv_tb_axil_req request);
      axil_queue[engine].push_back(request);
      while (!request.done) @(tick);
    endtask

    task reg_write(input logic [15:0] addr, input logic [31:0] data, input logic [1:0] expect_resp = RESP_OKAY);
      nv_tb_axil_req request = new;
      request.write = 1;
      request.addr = addr;
      request.data = data;
      access(request);
      if (request.resp !== expect_resp)
        tb_error($sformatf("axil%0d: write 0x%08h to 0x%03h answered %0d, expected %0d", engine, data, addr,
                           request.resp, expect_resp));
    endtask

    task reg_read(input logic [15:0] addr, output logic [31:0] data, input logic [1:0] expect_resp = RESP_OKAY);
      nv_tb_axil_req request = new;
      request.write = 0;
      request.addr = addr;
      access(request);
      data = request.data;
      last_read_time = request.done_time;
      if (request.resp !== expect_resp)
        tb_error($sformatf("axil%0d: read of 0x%03h answered %0d, expected %0d", engine, addr, request.resp,
                           expect_resp));
      if (request.resp == RESP_OKAY && $isunknown(data))
        tb_error($sformatf("axil%0d: read of 0x%03h returned unknown bits %h", engine, addr, data));
    endtask

    // Two writes, the second valid in the cycle after the first's response
    task reg_write_pair(input logic [15:0] addr0, input logic [31:0] data0, input logic [15:0] addr1,
                        input logic [31:0] data1);
      nv_tb_axil_req first = new;
      nv_tb_axil_req second = new;
      first.write = 1;
      first.addr = addr0;
      first.data = data0;
      first.no_delay = 1;
      second.write = 1;
      second.addr = addr1;
      second.data = data1;
      second.no_delay = 1;
      axil_queue[engine].push_back(first);
      axil_queue[engine].push_back(second);
      while (!second.done) @(tick);
      if (first.resp !== RESP_OKAY || second.resp !== RESP_OKAY)
        tb_error($sformatf("axil%0d: back-to-back writes to 0x%03h and 0x%03h answered %0d and %0d", engine,
                           addr0, addr1, first.resp, second.resp));
    endtask
  endclass

endpackage

// AXI4-Lite register master serving the requests of one engine's host
module nv_tb_axil
  import nv_tb_pkg::*;
#(
  parameter int ENGINE = 0
) (
  input  logic        clk,
  input  logic        rst_n,

  output logic        awvalid,
  input  logic        awready,
  output logic [15:0] awaddr,
  output logic        wvalid,
  input  logic        wready,
  output logic [31:0] wdata,
  output logic [3:0]  wstrb,
  input  logic        bvalid,
  output logic        bready,
  input  logic [1:0]  bresp,
  output logic        arvalid,
  input  logic        arready,
  output logic [15:0] araddr,
  input  logic        rvalid,
  output logic        rready,
  input  logic [31:0] rdata,
  input  logic [1:0]  rresp
);

  localparam int TIMEOUT_CYCLES = 100000;

  typedef enum int {
    IDLE,
    WRITE_ADDRESS,
    WRITE_RESPONSE,
    READ_ADDRESS,
    READ_DATA
  } state_t;

  int delay_pct = 0;   // chance of an idle cycle before a valid or ready
  state_t state;
  nv_tb_axil_req current;
  bit aw_done;
  bit w_done;
  int waited;

  initial void'($value$plusargs("AXIL_DELAY_PCT=%d", delay_pct));

  function automatic bit stall();
    return current != null && !current.no_delay && delay_pct > 0 && int'($urandom % 100) < delay_pct;
  endfunction

  // A request can start in the cycle its predecessor's response is taken,
  // so two queued writes go out back to back.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awvalid <= 1'b0;
      wvalid <= 1'b0;
      bready <= 1'b0;
      arvalid <= 1'b0;
      rready <= 1'b0;
      awaddr <= '0;
      wdata <= '0;
      wstrb <= '0;
      araddr <= '0;
      state = IDLE;
      current = null;
    end else begin
      waited++;
      case (state)
        WRITE_ADDRESS: begin
          if (awvalid && awready) begin
            aw_done = 1;
            awvalid <= 1'b0;
          end
          if (wvalid && wready) begin
            w_done = 1;
            wvalid <= 1'b0;
          end
          if (!aw_done && !awvalid && !stall()) awvalid <= 1'b1;
          if (!w_done && !wvalid && !stall()) wvalid <= 1'b1;
          if (aw_done && w_done) begin
            state = WRITE_RESPONSE;
            bready <= !stall();
          end
        end
        WRITE_RESPONSE: begin
          if (bvalid && bready) begin
            current.resp = bresp;
            current.done = 1;
            current.done_time = $realtime;
            bready <= 1'b0;
            state = IDLE;
          end else begin
            bready <= !stall();
          end
        end
        READ_ADDRESS: begin
          if (arvalid && arready) begin
            arvalid <= 1'b0;
            state = READ_DATA;
            rready <= !stall();
          end else if (!arvalid && !stall()) begin
            arvalid <= 1'b1;
          end
        end
        READ_DATA: begin
          if (rvalid && rready) begin
            current.data = rdata;
            current.resp = rresp;
            current.done = 1;
            current.done_time = $realtime;
            rready <= 1'b0;
            state = IDLE;
          end else begin
            rready <= !stall();
          end
        end
        default: ;
      endcase
      if (state != IDLE && waited > TIMEOUT_CYCLES) begin
        tb_error($sformatf("axil%0d: access to 0x%03h stuck in state %s", ENGINE, current.addr, state.name()));
        current.resp = 2'bxx;
        current.done = 1;
        awvalid <= 1'b0;
        wvalid <= 1'b0;
        arvalid <= 1'b0;
        state = IDLE;
      end
      if (state == IDLE && axil_queue[ENGINE].size() != 0) begin
        current = axil_queue[ENGINE].pop_front();
        waited = 0;
        if (current.write) begin
          state = WRITE_ADDRESS;
          aw_done = 0;
          w_done = 0;
          awaddr <= current.addr;
          wdata <= current.data;
          wstrb <= 4'hF;
          awvalid <= !stall();
          wvalid <= !stall();
        end else begin
          state = READ_ADDRESS;
          araddr <= current.addr;
          arvalid <= !stall();
        end
      end
    end
  end

endmodule
