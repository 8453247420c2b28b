// Fault log storage, 16 entries of fault vector, time and sequence number
module wtb_fault_log
  import wtb_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       we,
    input  logic       [LOG_IDX_W-1:0] waddr,
    input  fault_vec_t                 wvec,
    input  logic       [     NS_W-1:0] wtime,
    input  logic       [LOG_SEQ_W-1:0] wseq,
    input  logic       [LOG_IDX_W-1:0] raddr,
    input  logic                       rvalid,
    output fault_vec_t                 rvec,
    output logic       [     NS_W-1:0] rtime,
    output logic       [LOG_SEQ_W-1:0] rseq
);

  typedef struct packed {
    fault_vec_t vec;
    logic [NS_W-1:0] time_ns;
    logic [LOG_SEQ_W-1:0] seq;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  entry_t wentry;
  entry_t rentry;
  entry_t rentry_masked;

  assign wentry.vec = wvec;
  assign wentry.time_ns = wtime;
  assign wentry.seq = wseq;

  // Entries hold data only and have no reset. A slot that was never written is masked
  // by rvalid, so its contents never reach a register.
  wtb_regfile #(
      .DEPTH(LOG_DEPTH),
      .WIDTH(ENTRY_W),
      .READ_PORTS(1),
      .READ_REG(1'b0),
      .RESET(1'b0),
      .ADDR_W(LOG_IDX_W)
  ) u_entries (
      .clk(clk),
      .rst_n(rst_n),
      .we(we),
      .waddr(waddr),
      .wdata(wentry),
      .raddr(raddr),
      .rdata(rentry)
  );

  assign rentry_masked = rvalid ? rentry : '0;
  assign rvec = rentry_masked.vec;
  assign rtime = rentry_masked.time_ns;
  assign rseq = rentry_masked.seq;

endmodule
