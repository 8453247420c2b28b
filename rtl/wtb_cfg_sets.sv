// Shadow, active and last-known-good configuration sets of clk_sys
module wtb_cfg_sets
  import wtb_pkg::*;
#(
    parameter bit          EN_FRESH    = 1'b1,
    parameter bit          EN_SELFTEST = 1'b1,
    parameter bit          EN_NET      = 1'b1,
    parameter int unsigned WORDS       = 128,
    parameter int unsigned INDEX_W     = 7
) (
    input  logic                         clk,
    input  logic                         rst_n,
    // shadow write port
    input  logic                         write_en,
    input  logic           [INDEX_W-1:0] write_index,
    input  logic           [       31:0] write_data,
    input  logic           [        3:0] write_strb,
    // whole-set loads
    input  logic                         active_we,
    input  logic                         active_from_lkg,
    input  logic                         lkg_we,
    // read port, same index in all three sets
    input  logic           [INDEX_W-1:0] read_index,
    output logic                         read_mapped,
    output logic           [       31:0] read_shadow,
    output logic           [       31:0] read_active,
    output logic           [       31:0] read_lkg,
    // sets and checks
    output cfg_t                         shadow,
    output cfg_t                         active,
    output cfg_t                         lkg,
    output commit_status_e               check_code,
    output logic                         check_ready,
    output logic                         integrity_error
);

  // The shadow set is kept as register words so that a write touches one complement pair,
  // while active and LKG are only ever loaded whole. Word i sits at R_PRI_INC_LO + 4*i.
  typedef logic [WORDS-1:0][31:0] words_t;

  localparam int unsigned FRESH_WORD0 = 32'(R_FRESH_BASE - R_PRI_INC_LO) / 4;
  localparam int unsigned FRESH_WORDS = 32'(FRESH_STRIDE) / 4;
  localparam int unsigned FAULT_WORD0 = 32'(R_FAULT_CFG_BASE - R_PRI_INC_LO) / 4;
  localparam int unsigned NET_WORD0 = 32'(R_NET_CTRL - R_PRI_INC_LO) / 4;

  // Word view of a set
  function automatic words_t cfg_to_words(cfg_t c);
    words_t w;
    w = '0;
    w[0] = c.pri_inc[31:0];
    w[1][INC_W-33:0] = c.pri_inc[INC_W-1:32];
    w[2] = c.sec_inc[31:0];
    w[3][INC_W-33:0] = c.sec_inc[INC_W-1:32];
    w[4][SLEW_RATE_W-1:0] = c.slew_rate;
    w[5] = c.det_expect;
    w[6][WIN_W-1:0] = c.det_fast_win;
    w[6][8+:WIN_W] = c.det_slow_win;
    w[7] = {c.det_fast_off, c.det_fast_on};
    w[8] = {c.det_slow_off, c.det_slow_on};
    w[9] = {c.det_phase_off, c.det_phase_on};
    w[10][15:0] = c.det_phase_leak;
    w[11][23:0] = {
      c.det_phase_m, c.det_phase_n, c.det_slow_m, c.det_slow_n, c.det_fast_m, c.det_fast_n
    };
    w[12][LOST_REF_LIMIT_W-1:0] = c.lost_ref_limit;
    w[13] = c.xc_latency;
    w[14] = c.xc_band;
    w[15][7:0] = {c.xc_m, c.xc_n};
    w[16][GAIN_W+:GAIN_SHIFT_W] = c.servo_kp_shift;
    w[16][GAIN_W-1:0] = c.servo_kp;
    w[17][GAIN_W+:GAIN_SHIFT_W] = c.servo_ki_shift;
    w[17][GAIN_W-1:0] = c.servo_ki;
    w[18] = c.servo_clamp;
    w[19][16:0] = {c.fo_sel_secondary, c.fo_lockout};
    w[20][15:0] = c.grace_slots;
    w[21][17:0] = {c.err_sev, c.err_period};
    w[22][16:0] = {c.selftest_en, c.selftest_period};
    w[NET_WORD0][1:0] = {c.net_rearm, c.net_enable};
    w[NET_WORD0][16+:NET_LAT_W] = c.net_latency;
    w[NET_WORD0+1] = {c.net_fast_off, c.net_fast_on};
    w[NET_WORD0+2] = {c.net_slow_off, c.net_slow_on};
    w[NET_WORD0+3] = {c.net_phase_off, c.net_phase_on};
    w[NET_WORD0+4][15:0] = c.net_phase_leak;
    for (int unsigned ch = 0; ch < FRESH_N; ch++) begin
      w[FRESH_WORD0+FRESH_WORDS*ch] = c.fresh[ch].min_interval;
      w[FRESH_WORD0+FRESH_WORDS*ch+1] = c.fresh[ch].max_interval;
      w[FRESH_WORD0+FRESH_WORDS*ch+2][15:0] = {
        c.fresh[ch].crc_limit,
        5'd0,
        c.fresh[ch].seq_check,
        c.fresh[ch].heartbeat,
        c.fresh[ch].enable
      };
    end
    for (int unsigned id = 0; id < FAULT_N; id++) begin
      w[FAULT_WORD0+id][FAULT_CFG_W-1:0] = c.fault[id];
    end
    return w;
  endfunction

  function automatic cfg_t words_to_cfg(words_t w);
    cfg_t c;
    c = '0;
    c.pri_inc = {w[1][INC_W-33:0], w[0]};
    c.sec_inc = {w[3][INC_W-33:0], w[2]};
    c.slew_rate = w[4][SLEW_RATE_W-1:0];
    c.det_expect = w[5];
    c.det_fast_win = w[6][WIN_W-1:0];
    c.det_slow_win = w[6][8+:WIN_W];
    {c.det_fast_off, c.det_fast_on} = w[7];
    {c.det_slow_off, c.det_slow_on} = w[8];
    {c.det_phase_off, c.det_phase_on} = w[9];
    c.det_phase_leak = w[10][15:0];
    {c.det_phase_m, c.det_phase_n, c.det_slow_m, c.det_slow_n, c.det_fast_m, c.det_fast_n} =
        w[11][23:0];
    c.lost_ref_limit = w[12][LOST_REF_LIMIT_W-1:0];
    c.xc_latency = w[13];
    c.xc_band = w[14];
    {c.xc_m, c.xc_n} = w[15][7:0];
    c.servo_kp_shift = w[16][GAIN_W+:GAIN_SHIFT_W];
    c.servo_kp = w[16][GAIN_W-1:0];
    c.servo_ki_shift = w[17][GAIN_W+:GAIN_SHIFT_W];
    c.servo_ki = w[17][GAIN_W-1:0];
    c.servo_clamp = w[18];
    {c.fo_sel_secondary, c.fo_lockout} = w[19][16:0];
    c.grace_slots = w[20][15:0];
    {c.err_sev, c.err_period} = w[21][17:0];
    {c.selftest_en, c.selftest_period} = w[22][16:0];
    {c.net_rearm, c.net_enable} = w[NET_WORD0][1:0];
    c.net_latency = w[NET_WORD0][16+:NET_LAT_W];
    {c.net_fast_off, c.net_fast_on} = w[NET_WORD0+1];
    {c.net_slow_off, c.net_slow_on} = w[NET_WORD0+2];
    {c.net_phase_off, c.net_phase_on} = w[NET_WORD0+3];
    c.net_phase_leak = w[NET_WORD0+4][15:0];
    for (int unsigned ch = 0; ch < FRESH_N; ch++) begin
      c.fresh[ch].min_interval = w[FRESH_WORD0+FRESH_WORDS*ch];
      c.fresh[ch].max_interval = w[FRESH_WORD0+FRESH_WORDS*ch+1];
      c.fresh[ch].crc_limit = w[FRESH_WORD0+FRESH_WORDS*ch+2][15:8];
      c.fresh[ch].seq_check = w[FRESH_WORD0+FRESH_WORDS*ch+2][2];
      c.fresh[ch].heartbeat = w[FRESH_WORD0+FRESH_WORDS*ch+2][1];
      c.fresh[ch].enable = w[FRESH_WORD0+FRESH_WORDS*ch+2][0];
    end
    for (int unsigned id = 0; id < FAULT_N; id++) begin
      c.fault[id] = w[FAULT_WORD0+id][FAULT_CFG_W-1:0];
    end
    return c;
  endfunction

  // Ranges of the commit rules
  localparam inc_t PRI_INC_MIN = 40'h02_B000_0000;
  localparam inc_t PRI_INC_MAX = 40'h02_E000_0000;
  localparam inc_t SEC_INC_MIN = 40'h13_0000_0000;
  localparam inc_t SEC_INC_MAX = 40'h15_0000_0000;
  localparam logic [31:0] DET_EXPECT_MIN = 32'h1770_0000;
  localparam logic [31:0] DET_EXPECT_MAX = 32'h2328_0000;
  localparam int unsigned ERR_PERIOD_MIN = 2;
  localparam logic [TRIM_W-1:0] SERVO_CLAMP_MAX = 32'd85_899_345;

  function automatic logic bad_nofm_pair(logic [NOFM_W-1:0] n, logic [NOFM_W-1:0] m);
    return n == '0 || n > m || 32'(m) > NOFM_MAX;
  endfunction

  function automatic logic bad_thresh_pair(logic [THR_W-1:0] on, logic [THR_W-1:0] off);
    return on == '0 || off >= on;
  endfunction

  function automatic logic bad_window(logic [WIN_W-1:0] w);
    return 32'(w) < WIN_LOG2_MIN || 32'(w) > WIN_LOG2_MAX;
  endfunction

  // Static validation, first failing rule wins. The rules read only some fields of the set.
  // zero_step is the primary slew step rule, which is computed apart (see below).
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic commit_status_e check_set(cfg_t c, logic zero_step);
    logic bad_inc;
    logic bad_win;
    logic bad_thresh;
    logic bad_net;
    logic bad_nofm;
    logic bad_slew;
    logic bad_lost;
    logic bad_fresh;
    logic bad_servo;
    logic bad_react;
    commit_status_e code;
    bad_inc = c.pri_inc < PRI_INC_MIN || c.pri_inc > PRI_INC_MAX || c.sec_inc < SEC_INC_MIN ||
        c.sec_inc > SEC_INC_MAX;
    bad_win = bad_window(c.det_fast_win) || bad_window(c.det_slow_win);
    bad_win |= c.det_expect < DET_EXPECT_MIN || c.det_expect > DET_EXPECT_MAX;
    bad_thresh = bad_thresh_pair(c.det_fast_on, c.det_fast_off);
    bad_thresh |= bad_thresh_pair(c.det_slow_on, c.det_slow_off);
    bad_thresh |= bad_thresh_pair(c.det_phase_on, c.det_phase_off);
    bad_thresh |= c.xc_band == '0 || c.fo_lockout == '0 || c.grace_slots == '0;
    bad_thresh |= 32'(c.err_period) < ERR_PERIOD_MIN;
    bad_thresh |= EN_SELFTEST && c.selftest_en && c.selftest_period == '0;
    bad_net = bad_thresh_pair(c.net_fast_on, c.net_fast_off);
    bad_net |= bad_thresh_pair(c.net_slow_on, c.net_slow_off);
    bad_net |= bad_thresh_pair(c.net_phase_on, c.net_phase_off);
    bad_thresh |= EN_NET && bad_net;
    bad_nofm = bad_nofm_pair(c.det_fast_n, c.det_fast_m);
    bad_nofm |= bad_nofm_pair(c.det_slow_n, c.det_slow_m);
    bad_nofm |= bad_nofm_pair(c.det_phase_n, c.det_phase_m);
    bad_nofm |= bad_nofm_pair(c.xc_n, c.xc_m);
    bad_slew  = c.slew_rate == '0 || c.slew_rate > SLEW_RATE_MAX || zero_step;
    bad_lost  = c.lost_ref_limit < LOST_REF_LIMIT_MIN || c.lost_ref_limit > LOST_REF_LIMIT_MAX;
    bad_fresh = 1'b0;
    for (int unsigned ch = 0; ch < FRESH_N; ch++) begin
      bad_fresh |= c.fresh[ch].enable &&
          (c.fresh[ch].min_interval >= c.fresh[ch].max_interval || c.fresh[ch].crc_limit == '0);
    end
    bad_servo = c.servo_clamp == '0 || c.servo_clamp > SERVO_CLAMP_MAX;

    // With failover on fault 13, both_bad on the primary would hold its own request
    bad_react = c.fault[F_BOTH_BAD].react.failover;

    // One return at the end, because the line coverage does not count an arm that returns
    if (bad_inc) code = CS_BAD_INC;
    else if (bad_win) code = CS_BAD_WINDOW;
    else if (bad_thresh) code = CS_BAD_THRESH;
    else if (bad_nofm) code = CS_BAD_NOFM;
    else if (bad_slew) code = CS_BAD_SLEW;
    else if (bad_lost) code = CS_BAD_LOST;
    else if (EN_FRESH && bad_fresh) code = CS_BAD_FRESH;
    else if (bad_servo) code = CS_BAD_SERVO;
    else if (bad_react) code = CS_BAD_REACT;
    else code = CS_OK;
    return code;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The zero-step rule needs PRI_INC * SLEW_RATE, which we do not want as one multiplier in a
  // single clk_sys cycle. Two partial products, one per half of the rate, are registered from the
  // stored shadow words, and their sum is compared in the following cycle with the other rules.
  // The flag therefore trails a write of its words by one cycle more than the rest of the
  // validation, and check_ready is low until it has caught up, so that a commit right behind such
  // a write waits one cycle. With a nonzero rate only increments below 2^20 give a zero step, so
  // the partial products use the low 20 bits. With the PRI_INC range rule ahead of it the rule
  // never decides on its own, but it keeps the step nonzero should that range ever be widened.
  localparam int unsigned STEP_P_W = SLEW_RATE_SHIFT;
  localparam int unsigned RATE_LO_W = SLEW_RATE_W / 2;
  localparam int unsigned RATE_HI_W = SLEW_RATE_W - RATE_LO_W;
  localparam int unsigned PART_LO_W = STEP_P_W + RATE_LO_W;
  localparam int unsigned PART_HI_W = STEP_P_W + RATE_HI_W;
  localparam int unsigned STEP_SUM_W = STEP_P_W + SLEW_RATE_W;

  typedef struct packed {
    logic                 no_rate;
    logic                 big;
    logic [PART_LO_W-1:0] low;
    logic [PART_HI_W-1:0] high;
  } step_parts_t;

  function automatic step_parts_t step_parts(inc_t pri_inc, logic [SLEW_RATE_W-1:0] rate);
    step_parts_t s;
    logic [STEP_P_W-1:0] p;
    p = pri_inc[STEP_P_W-1:0];
    s.no_rate = rate == '0;
    s.big = pri_inc[INC_W-1:STEP_P_W] != '0;
    s.low = PART_LO_W'(p) * PART_LO_W'(rate[RATE_LO_W-1:0]);
    s.high = PART_HI_W'(p) * PART_HI_W'(rate[SLEW_RATE_W-1:RATE_LO_W]);
    return s;
  endfunction

  function automatic logic zero_step_of(step_parts_t s);
    logic [STEP_SUM_W-1:0] sum;
    sum = STEP_SUM_W'(s.low) + (STEP_SUM_W'(s.high) << RATE_LO_W);
    return s.no_rate || (!s.big && sum < STEP_SUM_W'(1 << STEP_P_W));
  endfunction

  // Without the freshness unit, the self-test or the network input their words are not stored
  // in any set and read as zero
  function automatic cfg_t stored(cfg_t c);
    cfg_t s;
    s = c;
    if (!EN_FRESH) s.fresh = '0;
    if (!EN_SELFTEST) begin
      s.selftest_en     = 1'b0;
      s.selftest_period = '0;
    end
    if (!EN_NET) begin
      {s.net_enable, s.net_rearm, s.net_latency, s.net_phase_leak} = '0;
      {s.net_fast_on, s.net_fast_off, s.net_slow_on, s.net_slow_off} = '0;
      {s.net_phase_on, s.net_phase_off} = '0;
    end
    return s;
  endfunction

  localparam cfg_t RESET_SET = stored(cfg_reset());
  localparam cfg_t SET_MASK = stored('1);
  localparam words_t RESET_WORDS = cfg_to_words(RESET_SET);
  localparam words_t WORD_MASK = cfg_to_words(SET_MASK);
  localparam words_t MAPPED_MASK = cfg_to_words('1);
  localparam step_parts_t RESET_PARTS = step_parts(RESET_SET.pri_inc, RESET_SET.slew_rate);
  localparam commit_status_e RESET_CODE = check_set(RESET_SET, zero_step_of(RESET_PARTS));

  // The reset set must pass every rule, in particular the fault 13 reaction rule
  if (RESET_CODE != CS_OK) begin : g_reset_set_invalid
    $fatal(1, "wtb_cfg_sets: the reset configuration fails the commit rules");
  end

  // Shadow words
  words_t             shadow_words;
  logic   [WORDS-1:0] shadow_mismatch;
  logic   [     31:0] strb_mask;
  logic   [     31:0] merged_word;

  always_comb begin
    for (int unsigned b = 0; b < 4; b++) begin
      strb_mask[8*b+:8] = {8{write_strb[b]}};
    end
  end

  assign merged_word = (shadow_words[write_index] & ~strb_mask) | (write_data & strb_mask);

  for (genvar i = 0; i < WORDS; i++) begin : g_word
    if (WORD_MASK[i] != '0) begin : g_used
      logic word_we;

      assign word_we = write_en && (write_index == INDEX_W'(i));

      wtb_cpl_reg #(
          .WIDTH      (32),
          .RESET_VALUE(RESET_WORDS[i]),
          .USED       (WORD_MASK[i])
      ) u_word (
          .clk     (clk),
          .rst_n   (rst_n),
          .we      (word_we),
          .d       (merged_word & WORD_MASK[i]),
          .q       (shadow_words[i]),
          .mismatch(shadow_mismatch[i])
      );
    end else begin : g_hole
      assign shadow_words[i] = '0;
      assign shadow_mismatch[i] = 1'b0;
    end
  end

  assign shadow = words_to_cfg(shadow_words);

  // Active and last-known-good sets
  cfg_t active_d;
  cfg_t active_q;
  cfg_t lkg_q;
  logic active_mismatch;
  logic lkg_mismatch;

  assign active_d = stored(active_from_lkg ? lkg : shadow);

  wtb_cpl_reg #(
      .WIDTH      (CFG_W),
      .RESET_VALUE(RESET_SET),
      .USED       (SET_MASK)
  ) u_active (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (active_we),
      .d       (active_d),
      .q       (active_q),
      .mismatch(active_mismatch)
  );

  wtb_cpl_reg #(
      .WIDTH      (CFG_W),
      .RESET_VALUE(RESET_SET),
      .USED       (SET_MASK)
  ) u_lkg (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (lkg_we),
      .d       (active),
      .q       (lkg_q),
      .mismatch(lkg_mismatch)
  );

  assign active = active_q;
  assign lkg = lkg_q;

  // Read port
  words_t active_words;
  words_t lkg_words;

  assign active_words = cfg_to_words(active);
  assign lkg_words = cfg_to_words(lkg);
  assign read_mapped = MAPPED_MASK[read_index] != '0;
  assign read_shadow = shadow_words[read_index];
  assign read_active = active_words[read_index];
  assign read_lkg = lkg_words[read_index];

  // Slew step products, one cycle behind the shadow
  localparam int unsigned PRI_LO_WORD = 32'(R_PRI_INC_LO - R_PRI_INC_LO) / 4;
  localparam int unsigned PRI_HI_WORD = 32'(R_PRI_INC_HI - R_PRI_INC_LO) / 4;
  localparam int unsigned SLEW_WORD = 32'(R_SLEW_RATE - R_PRI_INC_LO) / 4;

  logic              parts_we;
  logic        [1:0] parts_stale_q;
  step_parts_t       parts_q;

  assign parts_we = write_en && (write_index == INDEX_W'(PRI_LO_WORD) ||
                                 write_index == INDEX_W'(PRI_HI_WORD) ||
                                 write_index == INDEX_W'(SLEW_WORD));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parts_q       <= RESET_PARTS;
      parts_stale_q <= '0;
    end else begin
      parts_q       <= step_parts(shadow.pri_inc, shadow.slew_rate);
      parts_stale_q <= {parts_stale_q[0], parts_we};
    end
  end

  assign check_ready = parts_stale_q == '0;

  logic zero_step;

  assign zero_step = zero_step_of(parts_q);

  // Validation and integrity, registered
  commit_status_e check_q;
  logic           integrity_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_q     <= RESET_CODE;
      integrity_q <= 1'b0;
    end else begin
      check_q     <= check_set(shadow, zero_step);
      integrity_q <= (|shadow_mismatch) || active_mismatch || lkg_mismatch;
    end
  end

  assign check_code = check_q;
  assign integrity_error = integrity_q;

endmodule
