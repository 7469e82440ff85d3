// ============================================================================
// mnd_rsp_credit_if.sv : response queue space reserved at issue
// ============================================================================

interface mnd_rsp_credit_if;
  import mnd_pkg::*;

  // Reserved when the scheduler issues a request into S1
  logic                 take_valid;
  logic [PORT_W-1:0]    take_port;
  logic                 take_read;

  // Returned when the request leaves without using it (replay, park, miss)
  logic                 give_valid;
  logic [PORT_W-1:0]    give_port;
  logic                 give_read;

  // One more reservation of each kind fits
  logic [MAX_PORTS-1:0] rd_space;
  logic [MAX_PORTS-1:0] wr_space;

  modport sched(output take_valid, output take_port, output take_read,
                input rd_space, input wr_space);
  modport pipe(output give_valid, output give_port, output give_read);
  modport rsp(input take_valid, input take_port, input take_read,
              input give_valid, input give_port, input give_read,
              output rd_space, output wr_space);
endinterface
