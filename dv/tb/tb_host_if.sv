// Host-side signals of the top testbench

interface tb_host_if (
  input logic clk
);
  import mw_pkg::*;

  logic      rst_n;
  axil_req_t axil_req;
  axil_rsp_t axil_rsp;
  logic      irq;
  logic      pwr_fail;
endinterface
