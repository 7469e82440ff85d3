// ============================================================================
// mnd_apb_master_bfm.sv : APB4 requester model with protection attributes
// ============================================================================

module mnd_apb_master_bfm
  import mnd_pkg::*;
  import mnd_tb_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    output logic [APB_ADDR_W-1:0] paddr,
    output logic                  psel,
    output logic                  penable,
    output logic                  pwrite,
    output logic [APB_DATA_W-1:0] pwdata,
    output logic [           3:0] pstrb,
    output logic [           2:0] pprot,
    input  logic [APB_DATA_W-1:0] prdata,
    input  logic                  pready,
    input  logic                  pslverr
);

  localparam logic [2:0] PROT_SECURE = 3'b000;
  localparam logic [2:0] PROT_NON_SECURE = 3'b010;
  localparam int unsigned READY_LIMIT = 64;

`ifdef VERILATOR
  typedef struct {
    logic                  write;
    logic [APB_ADDR_W-1:0] address;
    logic [APB_DATA_W-1:0] data;
    logic [3:0]            strobes;
    logic [2:0]            protection;
  } request_t;

  typedef struct {
    logic [APB_DATA_W-1:0] read_data;
    logic                  error;
  } answer_t;

  request_t requests [$];
  answer_t  answers  [longint];
  longint   posted = 0;
  longint   transfers = 0;

  // Under Verilator transfers are run by the one process below, and a caller
  // only posts its request and waits for the answer, because Verilator copies
  // a task that waits into every caller. A request posted at a clock edge
  // starts at the next edge, as a direct call would, but the caller resumes
  // later within the edge. The simulator keeps the direct call, so every run of
  // make test keeps its order of events within a cycle.
  task automatic transfer(input logic write, input logic [APB_ADDR_W-1:0] address,
                          input logic [APB_DATA_W-1:0] data, input logic [3:0] strobes,
                          input logic [2:0] protection, output logic [APB_DATA_W-1:0] read_data,
                          output logic error);
    longint ticket = posted;
    requests.push_back('{write, address, data, strobes, protection});
    posted++;
    wait (transfers > ticket);
    read_data = answers[ticket].read_data;
    error     = answers[ticket].error;
    answers.delete(ticket);
  endtask

  // One transfer: setup phase, then access phase until PREADY
  initial begin
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = PROT_SECURE;
    forever begin
      request_t    request;
      int unsigned waited;
      wait (posted > transfers);
      request = requests.pop_front();
      waited  = 0;
      @(posedge clk);
      psel    <= 1'b1;
      penable <= 1'b0;
      pwrite  <= request.write;
      paddr   <= request.address;
      pwdata  <= request.write ? request.data : '0;
      pstrb   <= request.write ? request.strobes : 4'b0000;
      pprot   <= request.protection;
      @(posedge clk);
      penable <= 1'b1;
      do begin
        @(posedge clk);
        waited++;
        if (waited > READY_LIMIT) begin
          tb_error($sformatf("APB: no PREADY within %0d cycles at %04h", READY_LIMIT,
                             request.address));
          break;
        end
      end while (!pready);
      // Every transfer completes with zero wait states
      if (waited > 1) begin
        tb_error($sformatf("APB: %0d wait states at %04h", waited - 1, request.address));
      end
      answers[transfers] = '{prdata, pslverr};
      psel    <= 1'b0;
      penable <= 1'b0;
      transfers++;
    end
  end

`else
  longint transfers = 0;

  initial begin
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = PROT_SECURE;
  end

  // One transfer: setup phase, then access phase until PREADY
  task automatic transfer(input logic write, input logic [APB_ADDR_W-1:0] address,
                          input logic [APB_DATA_W-1:0] data, input logic [3:0] strobes,
                          input logic [2:0] protection, output logic [APB_DATA_W-1:0] read_data,
                          output logic error);
    int unsigned waited = 0;
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= address;
    pwdata  <= write ? data : '0;
    pstrb   <= write ? strobes : 4'b0000;
    pprot   <= protection;
    @(posedge clk);
    penable <= 1'b1;
    do begin
      @(posedge clk);
      waited++;
      if (waited > READY_LIMIT) begin
        tb_error($sformatf("APB: no PREADY within %0d cycles at %04h", READY_LIMIT, address));
        break;
      end
    end while (!pready);
    // Every transfer completes with zero wait states
    if (waited > 1) begin
      tb_error($sformatf("APB: %0d wait states at %04h", waited - 1, address));
    end
    read_data = prdata;
    error     = pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
    transfers++;
  endtask

`endif

  task automatic write(input logic [APB_ADDR_W-1:0] address, input logic [APB_DATA_W-1:0] data,
                       input bit secure, output logic error);
    logic [APB_DATA_W-1:0] unused;
    transfer(1'b1, address, data, 4'hF, secure ? PROT_SECURE : PROT_NON_SECURE, unused, error);
  endtask

  task automatic write_strobes(input logic [APB_ADDR_W-1:0] address,
                               input logic [APB_DATA_W-1:0] data, input logic [3:0] strobes,
                               input bit secure, output logic error);
    logic [APB_DATA_W-1:0] unused;
    transfer(1'b1, address, data, strobes, secure ? PROT_SECURE : PROT_NON_SECURE, unused, error);
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] address, input bit secure,
                      output logic [APB_DATA_W-1:0] data, output logic error);
    transfer(1'b0, address, '0, 4'h0, secure ? PROT_SECURE : PROT_NON_SECURE, data, error);
  endtask

  // Secure accesses that must succeed
  task automatic write_ok(input logic [APB_ADDR_W-1:0] address, input logic [APB_DATA_W-1:0] data);
    logic error;
    write(address, data, 1'b1, error);
    if (error) tb_error($sformatf("APB: secure write of %08h to %04h got PSLVERR", data, address));
  endtask

  task automatic read_ok(input logic [APB_ADDR_W-1:0] address, output logic [APB_DATA_W-1:0] data);
    logic error;
    read(address, 1'b1, data, error);
    if (error) tb_error($sformatf("APB: secure read of %04h got PSLVERR", address));
  endtask

endmodule
