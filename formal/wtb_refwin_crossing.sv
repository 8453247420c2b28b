// Ref-window crossing with both reset synchronizers, the clk_ref reset level seen in clk_sys,
// and the internal signals the proof harness reads
module wtb_refwin_crossing
  import wtb_pkg::*;
#(
    parameter int unsigned TIMEOUT_W = 3
) (
    input  logic                 clk_sys,
    input  logic                 clk_ref,
    input  logic                 rst_sys_pin_n,
    input  logic                 rst_ref_pin_n,
    input  logic                 start,
    input  reg_addr_t            addr,
    input  logic                 write,
    input  logic [         31:0] wdata,
    input  logic [          3:0] strb,
    input  logic [TIMEOUT_W-1:0] timeout_limit,
    input  logic                 lost_ref,
    input  logic [         31:0] stat_word,
    output logic                 rst_sys_n,
    output logic                 rst_ref_n,
    output logic                 busy,
    output logic                 done,
    output logic [         31:0] rdata,
    output logic                 err,
    output logic                 issue,
    output logic                 waiting,
    output logic                 serve,
    output logic                 write_ok,
    output logic [         31:0] read_data,
    output logic                 read_err,
    output logic                 write_err,
    output reg_addr_t            req_addr,
    output logic                 req_write,
    output logic [         31:0] req_wdata,
    output logic [          3:0] req_strb
);

  logic ref_in_reset;
  logic req_tgl;
  logic req_live;
  logic ack_tgl;
  logic ack_live;
  logic [31:0] ack_rdata;
  logic ack_err;

  wtb_ref_stat_if stat ();

  // Every status input takes the same free word
  assign stat.fault_status    = {2{stat_word}};
  assign stat.fault_live      = {2{stat_word}};
  assign stat.react_level     = stat_word[$bits(react_t)-1:0];
  assign stat.log_count       = stat_word[LOG_IDX_W:0];
  assign stat.log_overflow    = stat_word[LOG_OVF_W-1:0];
  assign stat.log_next_seq    = stat_word[LOG_SEQ_W-1:0];
  assign stat.log_vec         = {2{stat_word}};
  assign stat.log_time        = {2{stat_word}};
  assign stat.log_seq         = stat_word[LOG_SEQ_W-1:0];
  assign stat.det_status      = stat_word[7:0];
  assign stat.det_fast_val    = stat_word;
  assign stat.det_slow_val    = stat_word;
  assign stat.det_phase_val   = stat_word;
  assign stat.det_slot_dev    = stat_word;
  assign stat.xc_offset       = {stat_word[15:0], stat_word};
  assign stat.xc_status       = stat_word[7:0];
  assign stat.servo_trim      = stat_word;
  assign stat.servo_status    = stat_word[7:0];
  assign stat.sec_time        = {3{stat_word}};
  assign stat.selftest_status = stat_word;

  wtb_reset_sync u_sys_reset (
      .clk      (clk_sys),
      .rst_pin_n(rst_sys_pin_n),
      .rst_n    (rst_sys_n)
  );

  wtb_reset_sync u_ref_reset (
      .clk      (clk_ref),
      .rst_pin_n(rst_ref_pin_n),
      .rst_n    (rst_ref_n)
  );

  wtb_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_ref_reset_sync (
      .clk  (clk_sys),
      .rst_n(rst_sys_n),
      .d    (!rst_ref_pin_n),
      .q    (ref_in_reset)
  );

  wtb_ref_access #(
      .TIMEOUT_W(TIMEOUT_W)
  ) u_access (
      .clk          (clk_sys),
      .rst_n        (rst_sys_n),
      .start        (start),
      .addr         (addr),
      .write        (write),
      .wdata        (wdata),
      .strb         (strb),
      .timeout_limit(timeout_limit),
      .ref_in_reset (ref_in_reset),
      .lost_ref     (lost_ref),
      .busy         (busy),
      .done         (done),
      .rdata        (rdata),
      .err          (err),
      .timed_out    (),
      .req_tgl      (req_tgl),
      .req_live     (req_live),
      .req_addr     (req_addr),
      .req_write    (req_write),
      .req_wdata    (req_wdata),
      .req_strb     (req_strb),
      .ack_tgl      (ack_tgl),
      .ack_live     (ack_live),
      .ack_rdata    (ack_rdata),
      .ack_err      (ack_err)
  );

  wtb_ref_regs u_window (
      .clk            (clk_ref),
      .rst_n          (rst_ref_n),
      .req_tgl        (req_tgl),
      .req_live       (req_live),
      .req_addr       (req_addr),
      .req_write      (req_write),
      .req_wdata      (req_wdata),
      .req_strb       (req_strb),
      .ack_tgl        (ack_tgl),
      .ack_live       (ack_live),
      .ack_rdata      (ack_rdata),
      .ack_err        (ack_err),
      .stat           (stat),
      .integrity_error()
  );

  assign issue     = u_access.issue;
  assign waiting   = busy && !done;
  assign serve     = u_window.due;
  assign write_ok  = u_window.write_ok;
  assign read_data = u_window.read_data;
  assign read_err  = u_window.read_err;
  assign write_err = u_window.write_err;

endmodule
