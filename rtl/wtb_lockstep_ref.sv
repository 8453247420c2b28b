// Lockstep copy of the fault core. The copy gets every input and its reset two cycles
// late and keeps its state inverted. We compare each of its outputs and its whole state
// with the main core's two cycles earlier. The mismatch is sticky until the clk_ref
// reset, and the fault unit uses it to freeze error_out and set safe_state on its own.
module wtb_lockstep_ref
  import wtb_pkg::*;
#(
    localparam int unsigned ERR_PERIOD_W = $bits(cfg_reset().err_period)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  fault_vec_t                     fault_levels,
    input  fault_cfg_t [      FAULT_N-1:0] fault_cfg,
    input  logic       [ ERR_PERIOD_W-1:0] err_period,
    input  logic       [        SEV_W-1:0] err_sev,
    input  logic       [         NS_W-1:0] time_ns,
    input  fault_vec_t                     fault_clear,
    input  logic                           log_retire,
    input  logic       [    LOG_IDX_W-1:0] log_index,
    input  fault_vec_t                     main_status,
    input  fault_vec_t                     main_live,
    input  fault_vec_t                     main_confirm,
    input  logic                           main_confirm_sensitive,
    input  react_t                         main_react_level,
    input  logic                           main_failover_req_other,
    input  logic                           main_error_out,
    input  logic                           main_log_we,
    input  logic       [    LOG_IDX_W-1:0] main_log_waddr,
    input  fault_vec_t                     main_log_wvec,
    input  logic       [         NS_W-1:0] main_log_wtime,
    input  logic       [    LOG_SEQ_W-1:0] main_log_wseq,
    input  logic       [    LOG_IDX_W-1:0] main_log_raddr,
    input  logic                           main_log_rvalid,
    input  logic       [      LOG_IDX_W:0] main_log_count,
    input  logic       [    LOG_OVF_W-1:0] main_log_overflow,
    input  logic       [    LOG_SEQ_W-1:0] main_log_next_seq,
    input  logic       [FAULT_STATE_W-1:0] main_state,
    output logic                           mismatch
);

  typedef struct packed {
    fault_vec_t fault_levels;
    fault_cfg_t [FAULT_N-1:0] fault_cfg;
    logic [ERR_PERIOD_W-1:0] err_period;
    logic [SEV_W-1:0] err_sev;
    logic [NS_W-1:0] time_ns;
    fault_vec_t fault_clear;
    logic log_retire;
    logic [LOG_IDX_W-1:0] log_index;
  } inputs_t;

  typedef struct packed {
    fault_vec_t status;
    fault_vec_t live;
    fault_vec_t confirm;
    logic confirm_sensitive;
    react_t react_level;
    logic failover_req_other;
    logic error_out;
    logic log_we;
    logic [LOG_IDX_W-1:0] log_waddr;
    fault_vec_t log_wvec;
    logic [NS_W-1:0] log_wtime;
    logic [LOG_SEQ_W-1:0] log_wseq;
    logic [LOG_IDX_W-1:0] log_raddr;
    logic log_rvalid;
    logic [LOG_IDX_W:0] log_count;
    logic [LOG_OVF_W-1:0] log_overflow;
    logic [LOG_SEQ_W-1:0] log_next_seq;
    logic [FAULT_STATE_W-1:0] state;
  } outputs_t;

  // Delay lines, delayed reset and comparator
  inputs_t  inputs;
  inputs_t  late;
  outputs_t main;
  outputs_t copy;
  logic     copy_rst_n;

  wtb_lockstep_cmp #(
      .INPUT_W ($bits(inputs_t)),
      .OUTPUT_W($bits(outputs_t))
  ) u_cmp (
      .clk         (clk),
      .rst_n       (rst_n),
      .inputs      (inputs),
      .copy_inputs (late),
      .copy_rst_n  (copy_rst_n),
      .main_outputs(main),
      .copy_outputs(copy),
      .mismatch    (mismatch)
  );

  // Inputs
  always_comb begin
    inputs.fault_levels = fault_levels;
    inputs.fault_cfg    = fault_cfg;
    inputs.err_period   = err_period;
    inputs.err_sev      = err_sev;
    inputs.time_ns      = time_ns;
    inputs.fault_clear  = fault_clear;
    inputs.log_retire   = log_retire;
    inputs.log_index    = log_index;
  end

  // Delayed copy
  wtb_fault_core #(
      .INVERT_STATE(1'b1)
  ) u_copy (
      .clk               (clk),
      .rst_n             (copy_rst_n),
      .fault_levels      (late.fault_levels),
      .fault_cfg         (late.fault_cfg),
      .err_period        (late.err_period),
      .err_sev           (late.err_sev),
      .time_ns           (late.time_ns),
      .fault_clear       (late.fault_clear),
      .log_retire        (late.log_retire),
      .log_index         (late.log_index),
      .status            (copy.status),
      .live              (copy.live),
      .confirm           (copy.confirm),
      .confirm_sensitive (copy.confirm_sensitive),
      .react_level       (copy.react_level),
      .failover_req_other(copy.failover_req_other),
      .error_out         (copy.error_out),
      .log_we            (copy.log_we),
      .log_waddr         (copy.log_waddr),
      .log_wvec          (copy.log_wvec),
      .log_wtime         (copy.log_wtime),
      .log_wseq          (copy.log_wseq),
      .log_raddr         (copy.log_raddr),
      .log_rvalid        (copy.log_rvalid),
      .log_count         (copy.log_count),
      .log_overflow      (copy.log_overflow),
      .log_next_seq      (copy.log_next_seq),
      .state_out         (copy.state)
  );

  // Main outputs
  always_comb begin
    main.status             = main_status;
    main.live               = main_live;
    main.confirm            = main_confirm;
    main.confirm_sensitive  = main_confirm_sensitive;
    main.react_level        = main_react_level;
    main.failover_req_other = main_failover_req_other;
    main.error_out          = main_error_out;
    main.log_we             = main_log_we;
    main.log_waddr          = main_log_waddr;
    main.log_wvec           = main_log_wvec;
    main.log_wtime          = main_log_wtime;
    main.log_wseq           = main_log_wseq;
    main.log_raddr          = main_log_raddr;
    main.log_rvalid         = main_log_rvalid;
    main.log_count          = main_log_count;
    main.log_overflow       = main_log_overflow;
    main.log_next_seq       = main_log_next_seq;
    main.state              = main_state;
  end

endmodule
