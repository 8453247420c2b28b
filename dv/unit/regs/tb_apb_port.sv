// APB requester pins of the register testbench
interface tb_apb_port (
    input logic clk
);
  import wtb_pkg::*;

  reg_addr_t        paddr;
  logic             psel;
  logic             penable;
  logic             pwrite;
  logic      [31:0] pwdata;
  logic      [ 3:0] pstrb;
  logic      [ 2:0] pprot;
  logic      [31:0] prdata;
  logic             pready;
  logic             pslverr;
endinterface
