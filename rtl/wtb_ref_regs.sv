// clk_ref side of the ref register window
module wtb_ref_regs
  import wtb_pkg::*;
#(
    parameter bit EN_NET = 1'b1
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // request from clk_sys, fields held while the toggle is unanswered
    input  logic                       req_tgl,
    input  logic                       req_live,
    input  reg_addr_t                  req_addr,
    input  logic                       req_write,
    input  logic                [31:0] req_wdata,
    input  logic                [ 3:0] req_strb,
    output logic                       ack_tgl,
    output logic                       ack_live,
    output logic                [31:0] ack_rdata,
    output logic                       ack_err,
    // ref units
           wtb_ref_stat_if.regs        stat,
    output logic                       integrity_error
);

  // LOG_STATUS fields
  localparam int unsigned LOG_COUNT_LSB = 0;
  localparam int unsigned LOG_OVERFLOW_LSB = 8;
  localparam int unsigned LOG_NEXT_SEQ_LSB = 16;

  // The request code (toggle and live bit) is followed once it has been sampled twice, because a
  // sys reset changes both bits at once. A live code that follows a live one is served, other
  // codes are only taken, and the acknowledge is the code last taken. clk_sys raises the live
  // bit without an access after its own reset, so a live code that follows one with the live bit
  // low is answered with an error and not served.
  // We keep taking codes through our own reset, so the acknowledge is never reset, and every
  // live code taken in reset is answered with an error too. A request of before the reset has
  // been sampled twice within the 5 edges that the shortest reset lasts, so it is never served,
  // even when a stalled clk_sys could not learn of the reset. The request that clk_sys held
  // before the reset is usually taken before it, so its next access is served at once
  // afterwards. The answer data are not reset, so an answer seen in clk_sys always carries the
  // data of its own request.
  typedef struct packed {
    logic toggle;
    logic live;
  } code_t;

  code_t                      req_code;
  code_t                      req_sync;
  logic                       req_stable;
  code_t                      seen_q;
  logic                       take;
  logic                       due;
  logic                       refuse;
  logic       [         31:0] read_data;
  logic                       read_err;
  logic                       write_err;
  logic                       write_ok;
  logic       [         31:0] ack_rdata_q;
  logic                       ack_err_q;
  logic       [LOG_IDX_W-1:0] log_index_q;
  fault_vec_t                 fault_clear_q;
  logic                       log_retire_q;
  logic       [         31:0] manual_trim;
  logic       [         31:0] scratch;
  logic                       trim_mismatch;
  logic                       scratch_mismatch;
  logic                       integrity_q;
  logic       [OFFSET_W-33:0] offset_high_q;

  assign req_code = '{toggle: req_tgl, live: req_live};

  // Network check and vote status, zero without the network input
  logic [NET_KINDS-1:0][NET_DEV_W-1:0] net_nr_val;
  logic [NET_KINDS-1:0][NET_DEV_W-1:0] net_pn_val;
  logic [         31:0]                net_status;
  logic [         31:0]                vote_blames;
  logic [         31:0]                vote_net;

  assign net_nr_val  = EN_NET ? stat.net_nr_val : '0;
  assign net_pn_val  = EN_NET ? stat.net_pn_val : '0;
  assign net_status  = EN_NET ? stat.net_status : '0;
  assign vote_blames = EN_NET ? stat.vote_blames : '0;
  assign vote_net    = EN_NET ? stat.vote_net : '0;

  // The synchronizer runs through our reset, so we can take the request in reset
  wtb_code_sync #(
      .WIDTH($bits(code_t))
  ) u_req_sync (
      .clk   (clk),
      .rst_n (1'b1),
      .d     (req_code),
      .q     (req_sync),
      .stable(req_stable)
  );

  assign take   = req_stable && req_sync != seen_q;
  assign due    = rst_n && take && req_sync.live && seen_q.live;
  assign refuse = take && req_sync.live && !(rst_n && seen_q.live);

  // Read mux, no side effects
  always_comb begin
    read_data = '0;
    read_err  = 1'b0;
    case (req_addr)
      R_FAULT_STATUS_LO: read_data = stat.fault_status[31:0];
      R_FAULT_STATUS_HI: read_data = stat.fault_status[63:32];
      R_FAULT_LIVE_LO: read_data = stat.fault_live[31:0];
      R_FAULT_LIVE_HI: read_data = stat.fault_live[63:32];
      R_FAULT_REACT: read_data[REACT_W-1:0] = stat.react_level;
      R_LOG_STATUS: begin
        read_data[LOG_COUNT_LSB+:LOG_IDX_W+1]  = stat.log_count;
        read_data[LOG_OVERFLOW_LSB+:LOG_OVF_W] = stat.log_overflow;
        read_data[LOG_NEXT_SEQ_LSB+:LOG_SEQ_W] = stat.log_next_seq;
      end
      R_LOG_INDEX: read_data[LOG_IDX_W-1:0] = log_index_q;
      R_LOG_RETIRE: read_data = '0;
      R_LOG_VEC_LO: read_data = stat.log_vec[31:0];
      R_LOG_VEC_HI: read_data = stat.log_vec[63:32];
      R_LOG_TIME_LO: read_data = stat.log_time[31:0];
      R_LOG_TIME_HI: read_data = stat.log_time[63:32];
      R_LOG_SEQ: read_data[LOG_SEQ_W-1:0] = stat.log_seq;
      R_DET_STATUS: read_data[7:0] = stat.det_status;
      R_DET_FAST_VAL: read_data = stat.det_fast_val;
      R_DET_SLOW_VAL: read_data = stat.det_slow_val;
      R_DET_PHASE_VAL: read_data = stat.det_phase_val;
      R_DET_SLOT_DEV: read_data = stat.det_slot_dev;
      R_XC_OFFSET_LO: read_data = stat.xc_offset[31:0];
      R_XC_OFFSET_HI: read_data = 32'(signed'(offset_high_q));
      R_XC_STATUS: read_data[7:0] = stat.xc_status;
      R_SERVO_TRIM: read_data = manual_trim;
      R_SERVO_STATUS: read_data[7:0] = stat.servo_status;
      R_SERVO_TRIM_ACT: read_data = stat.servo_trim;
      R_SELFTEST_STATUS: read_data = stat.selftest_status;
      R_SEC_TIME_LO: read_data = stat.sec_time[31:0];
      R_SEC_TIME_MID: read_data = stat.sec_time[63:32];
      R_SEC_TIME_HI: read_data = stat.sec_time[95:64];
      R_REF_SCRATCH: read_data = scratch;
      R_NET_STATUS: read_data = net_status;
      R_NET_NR_FAST: read_data = net_nr_val[KIND_FAST];
      R_NET_NR_SLOW: read_data = net_nr_val[KIND_SLOW];
      R_NET_NR_PHASE: read_data = net_nr_val[KIND_PHASE];
      R_NET_PN_FAST: read_data = net_pn_val[KIND_FAST];
      R_NET_PN_SLOW: read_data = net_pn_val[KIND_SLOW];
      R_NET_PN_PHASE: read_data = net_pn_val[KIND_PHASE];
      R_VOTE_BLAMES: read_data = vote_blames;
      R_VOTE_NET: read_data = vote_net;
      default: read_err = 1'b1;
    endcase
  end

  // Writable registers
  always_comb begin
    case (req_addr)
      R_FAULT_STATUS_LO, R_FAULT_STATUS_HI, R_LOG_INDEX, R_LOG_RETIRE, R_SERVO_TRIM, R_REF_SCRATCH:
      write_err = req_strb != 4'hF;
      default: write_err = 1'b1;
    endcase
  end

  assign write_ok = due && req_write && !write_err;

  // In reset a stable code is also taken when it equals ours. That changes nothing, but it gives
  // the register a known value after power-up in a simulation that starts it unknown.
  always_ff @(posedge clk) begin
    if (take || (!rst_n && req_stable)) begin
      seen_q <= req_sync;
    end
  end

  // Answer data, left alone by the reset. A refused request changes only the error flag, so a
  // clk_sys that samples the answer at this edge reads either the earlier answer or an error,
  // never a mix of the two.
  always_ff @(posedge clk) begin
    if (due) begin
      ack_rdata_q <= req_write ? '0 : read_data;
      ack_err_q   <= req_write ? write_err : read_err;
    end else if (refuse) begin
      ack_err_q <= 1'b1;
    end
  end

  // A read of XC_OFFSET_LO keeps the upper bits of the same offset for XC_OFFSET_HI, because the
  // offset moves with every pair and the two words are read apart
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offset_high_q <= '0;
    end else if (due && !req_write && req_addr == R_XC_OFFSET_LO) begin
      offset_high_q <= stat.xc_offset[OFFSET_W-1:32];
    end
  end

  // Write effects
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_index_q   <= '0;
      fault_clear_q <= '0;
      log_retire_q  <= 1'b0;
    end else begin
      fault_clear_q <= '0;
      log_retire_q  <= 1'b0;
      if (write_ok) begin
        case (req_addr)
          R_FAULT_STATUS_LO: fault_clear_q[31:0] <= req_wdata;
          R_FAULT_STATUS_HI: fault_clear_q[63:32] <= req_wdata;
          R_LOG_INDEX: log_index_q <= req_wdata[LOG_IDX_W-1:0];
          R_LOG_RETIRE: log_retire_q <= req_wdata[0];
          default: ;
        endcase
      end
    end
  end

  wtb_cpl_reg #(
      .WIDTH      (TRIM_W),
      .RESET_VALUE('0)
  ) u_manual_trim (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (write_ok && req_addr == R_SERVO_TRIM),
      .d       (req_wdata),
      .q       (manual_trim),
      .mismatch(trim_mismatch)
  );

  wtb_cpl_reg #(
      .WIDTH      (32),
      .RESET_VALUE('0)
  ) u_scratch (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (write_ok && req_addr == R_REF_SCRATCH),
      .d       (req_wdata),
      .q       (scratch),
      .mismatch(scratch_mismatch)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      integrity_q <= 1'b0;
    end else begin
      integrity_q <= trim_mismatch || scratch_mismatch;
    end
  end

  assign ack_tgl = seen_q.toggle;
  assign ack_live = seen_q.live;
  assign ack_rdata = ack_rdata_q;
  assign ack_err = ack_err_q;
  assign stat.log_index = log_index_q;
  assign stat.fault_clear = fault_clear_q;
  assign stat.log_retire = log_retire_q;
  assign stat.manual_trim = manual_trim;
  assign integrity_error = integrity_q;

endmodule
