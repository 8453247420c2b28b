// APB4 completer port
interface wtb_apb_if;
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

  modport requester(
      output paddr,
      output psel,
      output penable,
      output pwrite,
      output pwdata,
      output pstrb,
      output pprot,
      input prdata,
      input pready,
      input pslverr
  );

  modport completer(
      input paddr,
      input psel,
      input penable,
      input pwrite,
      input pwdata,
      input pstrb,
      input pprot,
      output prdata,
      output pready,
      output pslverr
  );
endinterface
