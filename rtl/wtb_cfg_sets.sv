// Shadow, active and last-known-good configuration sets of clk_sys
module wtb_cfg_sets
  import wtb_pkg::*;
#(
    parameter int unsigned WORDS   = 128,
    parameter int unsigned INDEX_W = 7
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
    output logic                         integrity_error
);

  // The shadow set is kept as register words so that a write touches one complement pair,
  // while active and LKG are only ever loaded whole. Word i sits at R_PRI_INC_LO + 4*i.
  typedef logic [WORDS-1:0][31:0] words_t;

  localparam int unsigned FRESH_WORD0 = 32'(R_FRESH_BASE - R_PRI_INC_LO) / 4;
  localparam int unsigned FRESH_WORDS = 32'(FRESH_STRIDE) / 4;
  localparam int unsigned FAULT_WORD0 = 32'(R_FAULT_CFG_BASE - R_PRI_INC_LO) / 4;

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

  // Static validation, first failing rule wins. The rules read only some fields of the set.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic commit_status_e check_set(cfg_t c);
    logic bad_nofm;
    logic bad_fresh;
    bad_nofm = 1'b0;
    bad_nofm |= c.det_fast_n == '0 || c.det_fast_n > c.det_fast_m || 32'(c.det_fast_m) > NOFM_MAX;
    bad_nofm |= c.det_slow_n == '0 || c.det_slow_n > c.det_slow_m || 32'(c.det_slow_m) > NOFM_MAX;
    bad_nofm |= c.det_phase_n == '0 || c.det_phase_n > c.det_phase_m || 32'(c.det_phase_m) > NOFM_MAX;
    bad_nofm |= c.xc_n == '0 || c.xc_n > c.xc_m || 32'(c.xc_m) > NOFM_MAX;
    bad_fresh = 1'b0;
    for (int unsigned ch = 0; ch < FRESH_N; ch++) begin
      bad_fresh |= c.fresh[ch].enable && c.fresh[ch].min_interval >= c.fresh[ch].max_interval;
    end
    if (c.pri_inc == '0 || c.sec_inc == '0) return CS_BAD_INC;
    if (32'(c.det_fast_win) < WIN_LOG2_MIN || 32'(c.det_fast_win) > WIN_LOG2_MAX ||
        32'(c.det_slow_win) < WIN_LOG2_MIN || 32'(c.det_slow_win) > WIN_LOG2_MAX)
      return CS_BAD_WINDOW;
    if (c.det_fast_off >= c.det_fast_on || c.det_slow_off >= c.det_slow_on ||
        c.det_phase_off >= c.det_phase_on)
      return CS_BAD_THRESH;
    if (bad_nofm) return CS_BAD_NOFM;
    if (c.slew_rate == '0 || c.slew_rate > SLEW_RATE_MAX) return CS_BAD_SLEW;
    if (c.lost_ref_limit < LOST_REF_LIMIT_MIN || c.lost_ref_limit > LOST_REF_LIMIT_MAX)
      return CS_BAD_LOST;
    if (bad_fresh) return CS_BAD_FRESH;
    if (c.servo_clamp == '0) return CS_BAD_SERVO;
    return CS_OK;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam cfg_t RESET_SET = cfg_reset();
  localparam words_t RESET_WORDS = cfg_to_words(RESET_SET);
  localparam words_t WORD_MASK = cfg_to_words('1);
  localparam commit_status_e RESET_CODE = check_set(RESET_SET);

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
          .RESET_VALUE(RESET_WORDS[i])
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
  logic active_mismatch;
  logic lkg_mismatch;

  assign active_d = active_from_lkg ? lkg : shadow;

  wtb_cpl_reg #(
      .WIDTH      (CFG_W),
      .RESET_VALUE(RESET_SET)
  ) u_active (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (active_we),
      .d       (active_d),
      .q       (active),
      .mismatch(active_mismatch)
  );

  wtb_cpl_reg #(
      .WIDTH      (CFG_W),
      .RESET_VALUE(RESET_SET)
  ) u_lkg (
      .clk     (clk),
      .rst_n   (rst_n),
      .we      (lkg_we),
      .d       (active),
      .q       (lkg),
      .mismatch(lkg_mismatch)
  );

  // Read port
  words_t active_words;
  words_t lkg_words;

  assign active_words = cfg_to_words(active);
  assign lkg_words = cfg_to_words(lkg);
  assign read_mapped = WORD_MASK[read_index] != '0;
  assign read_shadow = shadow_words[read_index];
  assign read_active = active_words[read_index];
  assign read_lkg = lkg_words[read_index];

  // Validation and integrity, registered
  commit_status_e check_q;
  logic           integrity_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_q     <= RESET_CODE;
      integrity_q <= 1'b0;
    end else begin
      check_q     <= check_set(shadow);
      integrity_q <= (|shadow_mismatch) || active_mismatch || lkg_mismatch;
    end
  end

  assign check_code = check_q;
  assign integrity_error = integrity_q;

endmodule
