// Held configuration buses and toggles from clk_sys to clk_ref
interface wtb_xfer_if;
  import wtb_pkg::*;

  // commit and rollback sources, stable while their toggle is unacknowledged
  cfg_t             shadow;
  cfg_t             active;
  cfg_t             lkg;
  logic             commit_tgl;
  logic             load_ack;

  // timebase operation
  op_t              op;
  logic             op_tgl;

  // ref register access
  logic             reg_req_tgl;
  logic             reg_req_live;
  reg_addr_t        reg_addr;
  logic             reg_write;
  logic      [31:0] reg_wdata;
  logic      [ 3:0] reg_strb;
  logic             reg_ack_tgl;
  logic             reg_ack_live;
  logic      [31:0] reg_rdata;
  logic             reg_err;

  modport sys(
      output shadow,
      output active,
      output lkg,
      output commit_tgl,
      output load_ack,
      output op,
      output op_tgl,
      output reg_req_tgl,
      output reg_req_live,
      output reg_addr,
      output reg_write,
      output reg_wdata,
      output reg_strb,
      input reg_ack_tgl,
      input reg_ack_live,
      input reg_rdata,
      input reg_err
  );

  modport ref_side(
      input shadow,
      input active,
      input lkg,
      input commit_tgl,
      input load_ack,
      input op,
      input op_tgl,
      input reg_req_tgl,
      input reg_req_live,
      input reg_addr,
      input reg_write,
      input reg_wdata,
      input reg_strb,
      output reg_ack_tgl,
      output reg_ack_live,
      output reg_rdata,
      output reg_err
  );
endinterface
