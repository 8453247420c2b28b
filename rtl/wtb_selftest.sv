// Latent-fault self-test of the detector and cross-check comparators, on clk_ref
// Every SELFTEST_CTRL period slots, at slot position 512, we run a round: six tagged
// injections into the detector checks (above and below, fast, slow, phase) and two into the
// cross-check band compare. The targets form the values from their own thresholds and answer one
// cycle after taking an injection. A wrong or untimely answer, or a round still open at position
// 527, sets the unit's fault level until a round passes. With EN_NET every detector injection
// goes to the network checks in the same cycle, and both answers count for the detector's fault.
module wtb_selftest
  import wtb_pkg::*;
#(
    parameter bit EN_NET = 1'b0
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
           wtb_cfg_if.dst                                 cfg,
    input  logic                    [SLOT_TICKS_LOG2-1:0] slot_position,
    output logic                                          det_valid,
    input  logic                                          det_ready,
    output logic                    [                1:0] det_check,
    output logic                                          det_above,
    output logic                                          det_negative,
    input  logic                                          det_done,
    input  logic                                          det_over,
    input  logic                                          det_under,
    input  logic                                          det_off_zero,
    output logic                                          net_valid,
    input  logic                                          net_ready,
    output logic                    [                1:0] net_check,
    output logic                                          net_above,
    output logic                                          net_negative,
    input  logic                                          net_done,
    input  logic                                          net_over,
    input  logic                                          net_under,
    input  logic                                          net_off_zero,
    output logic                                          xc_valid,
    input  logic                                          xc_ready,
    output logic                                          xc_above,
    output logic                                          xc_negative,
    input  logic                                          xc_done,
    input  logic                                          xc_over,
    output logic                                          fault_det,
    output logic                                          fault_xc,
           wtb_ref_stat_if.selftest                       stat
);

  localparam logic [SLOT_TICKS_LOG2-1:0] ROUND_POSITION = SLOT_TICKS_LOG2'(512);
  localparam logic [SLOT_TICKS_LOG2-1:0] DEADLINE_POSITION = SLOT_TICKS_LOG2'(527);
  localparam int unsigned PERIOD_W = 16;
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned DET_STEP_W = 3;
  localparam logic [DET_STEP_W-1:0] DET_STEP_LAST = DET_STEP_W'(5);

  // Round decision
  logic                round_due;
  logic                decide;
  logic                round_start;
  logic                deadline;
  logic [PERIOD_W-1:0] slot_count_q;
  logic                negative_q;
  logic                parity_q;

  assign decide = slot_position == ROUND_POSITION;
  assign deadline = slot_position == DEADLINE_POSITION;
  assign round_due = (PERIOD_W + 1)'(slot_count_q) + (PERIOD_W + 1)'(1) >=
      (PERIOD_W + 1)'(cfg.active.selftest_period);
  assign round_start = decide && cfg.active.selftest_en && round_due;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_count_q <= '0;
      negative_q   <= 1'b0;
      parity_q     <= 1'b0;
    end else if (decide) begin
      if (!cfg.active.selftest_en || round_due) begin
        slot_count_q <= '0;
      end else begin
        slot_count_q <= slot_count_q + PERIOD_W'(1);
      end
      if (round_start) begin
        negative_q <= parity_q;
        parity_q   <= !parity_q;
      end
    end
  end

  // Detector injections, one per cycle the detector and the network checks are both ready
  logic                  det_busy_q;
  logic [DET_STEP_W-1:0] det_step_q;
  logic                  det_take;
  logic                  net_free;

  assign net_free = !EN_NET || net_ready;
  assign det_take = det_busy_q && det_ready && net_free;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      det_busy_q <= 1'b0;
      det_step_q <= '0;
    end else if (round_start) begin
      det_busy_q <= 1'b1;
      det_step_q <= '0;
    end else if (deadline) begin
      det_busy_q <= 1'b0;
    end else if (det_take) begin
      det_busy_q <= det_step_q != DET_STEP_LAST;
      det_step_q <= det_step_q + DET_STEP_W'(1);
    end
  end

  assign det_valid    = det_busy_q && net_free;
  assign det_check    = det_step_q[DET_STEP_W-1:1];
  assign det_above    = !det_step_q[0];
  assign det_negative = negative_q;
  assign net_valid    = EN_NET && det_busy_q && det_ready;
  assign net_check    = det_check;
  assign net_above    = det_above;
  assign net_negative = det_negative;

  // Cross-check injections, above then below
  logic xc_busy_q;
  logic xc_below_q;
  logic xc_take;

  assign xc_take = xc_busy_q && xc_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      xc_busy_q  <= 1'b0;
      xc_below_q <= 1'b0;
    end else if (round_start) begin
      xc_busy_q  <= 1'b1;
      xc_below_q <= 1'b0;
    end else if (deadline) begin
      xc_busy_q <= 1'b0;
    end else if (xc_take) begin
      xc_busy_q  <= !xc_below_q;
      xc_below_q <= 1'b1;
    end
  end

  assign xc_valid    = xc_busy_q;
  assign xc_above    = !xc_below_q;
  assign xc_negative = negative_q;

  // Answers come back one cycle after the take, and an answer in any other cycle is wrong
  logic det_pending_q;
  logic det_sent_above_q;
  logic det_sent_last_q;
  logic xc_pending_q;
  logic xc_sent_above_q;
  logic xc_sent_last_q;
  logic det_answer;
  logic xc_answer;
  logic det_wrong;
  logic xc_wrong;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      det_pending_q    <= 1'b0;
      det_sent_above_q <= 1'b0;
      det_sent_last_q  <= 1'b0;
      xc_pending_q     <= 1'b0;
      xc_sent_above_q  <= 1'b0;
      xc_sent_last_q   <= 1'b0;
    end else begin
      det_pending_q <= det_take;
      xc_pending_q  <= xc_take;
      if (det_take) begin
        det_sent_above_q <= det_above;
        det_sent_last_q  <= det_step_q == DET_STEP_LAST;
      end
      if (xc_take) begin
        xc_sent_above_q <= xc_above;
        xc_sent_last_q  <= xc_below_q;
      end
    end
  end

  // Without EN_NET the network answers are not awaited
  logic net_answered;
  logic net_early;
  logic net_wrong;

  assign net_answered = !EN_NET || net_done;
  assign net_early = EN_NET && net_done;
  assign det_answer = det_pending_q && det_done && net_answered;
  assign xc_answer = xc_pending_q && xc_done;

  // A below injection is calm unless its OFF is zero, where no value is
  function automatic logic answer_wrong(logic above, logic over, logic under, logic off_zero);
    return above ? !(over && !under) : over || (under == off_zero);
  endfunction

  assign net_wrong = EN_NET && answer_wrong(det_sent_above_q, net_over, net_under, net_off_zero);
  assign det_wrong = answer_wrong(det_sent_above_q, det_over, det_under, det_off_zero) || net_wrong;
  assign xc_wrong = xc_sent_above_q ? !xc_over : xc_over;

  // Round results: the last answer closes a round, the deadline closes one still open as failed
  logic               det_open_q;
  logic               xc_open_q;
  logic               det_expired;
  logic               xc_expired;
  logic               det_failed_q;
  logic               xc_failed_q;
  logic               fault_det_q;
  logic               fault_xc_q;
  logic [COUNT_W-1:0] det_rounds_q;
  logic [COUNT_W-1:0] xc_rounds_q;

  assign det_expired = det_open_q && deadline && !(det_answer && det_sent_last_q);
  assign xc_expired  = xc_open_q && deadline && !(xc_answer && xc_sent_last_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      det_open_q   <= 1'b0;
      det_failed_q <= 1'b0;
      fault_det_q  <= 1'b0;
      det_rounds_q <= '0;
    end else if (round_start) begin
      det_open_q   <= 1'b1;
      det_failed_q <= 1'b0;
    end else if (decide && !cfg.active.selftest_en) begin
      fault_det_q <= 1'b0;
    end else if (det_expired) begin
      det_open_q  <= 1'b0;
      fault_det_q <= 1'b1;
    end else if (det_open_q && det_answer) begin
      det_failed_q <= det_failed_q || det_wrong;
      if (det_sent_last_q) begin
        det_open_q   <= 1'b0;
        fault_det_q  <= det_failed_q || det_wrong;
        det_rounds_q <= det_rounds_q + COUNT_W'(1);
      end
    end else if (det_open_q && (det_pending_q || det_done || net_early)) begin
      det_failed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      xc_open_q   <= 1'b0;
      xc_failed_q <= 1'b0;
      fault_xc_q  <= 1'b0;
      xc_rounds_q <= '0;
    end else if (round_start) begin
      xc_open_q   <= 1'b1;
      xc_failed_q <= 1'b0;
    end else if (decide && !cfg.active.selftest_en) begin
      fault_xc_q <= 1'b0;
    end else if (xc_expired) begin
      xc_open_q  <= 1'b0;
      fault_xc_q <= 1'b1;
    end else if (xc_open_q && xc_answer) begin
      xc_failed_q <= xc_failed_q || xc_wrong;
      if (xc_sent_last_q) begin
        xc_open_q   <= 1'b0;
        fault_xc_q  <= xc_failed_q || xc_wrong;
        xc_rounds_q <= xc_rounds_q + COUNT_W'(1);
      end
    end else if (xc_open_q && (xc_pending_q || xc_done)) begin
      xc_failed_q <= 1'b1;
    end
  end

  assign fault_det = fault_det_q;
  assign fault_xc = fault_xc_q;

  assign stat.selftest_status = 32'({fault_xc_q, fault_det_q, xc_rounds_q, det_rounds_q});

endmodule
