// Shared widths, formats, fault numbers, register map and crossing types
package wtb_pkg;

  // Time and increment formats
  localparam int unsigned NS_W = 64;
  localparam int unsigned FRAC_W = 32;
  localparam int unsigned TIME_W = NS_W + FRAC_W;
  localparam int unsigned SEG_W = 32;
  localparam int unsigned SEGS = TIME_W / SEG_W;
  localparam int unsigned INC_NS_W = 8;
  localparam int unsigned INC_W = INC_NS_W + FRAC_W;

  typedef logic [TIME_W-1:0] time_t;
  typedef logic [INC_W-1:0] inc_t;

  localparam inc_t PRI_INC_RESET = 40'h02_C71C_71C7;
  localparam inc_t SEC_INC_RESET = 40'h14_0000_0000;

  // Slew rate in units of 2^-20 of the increment (about 0.954 ppm)
  localparam int unsigned SLEW_RATE_W = 11;
  localparam int unsigned SLEW_RATE_SHIFT = 20;
  localparam logic [SLEW_RATE_W-1:0] SLEW_RATE_MAX = 11'd1048;
  localparam logic [SLEW_RATE_W-1:0] SLEW_RATE_RESET = 11'd1048;

  // Reference ticks, slots and snapshots
  localparam int unsigned TICK_CNT_W = 8;
  localparam int unsigned RAW_TICK_W = 64;
  localparam int unsigned SLOT_TICKS_LOG2 = 10;
  localparam int unsigned SNAP_TICKS_LOG2 = 4;
  localparam int unsigned SYS_CNT_W = 32;
  localparam int unsigned ACT_CODE_W = 5;
  localparam int unsigned MISSING_PAIR_TICKS = 20;

  typedef logic [TICK_CNT_W-1:0] tick_num_t;

  // Detector
  localparam int unsigned WIN_LOG2_MIN = 10;
  localparam int unsigned WIN_LOG2_MAX = 16;
  localparam int unsigned WIN_W = 5;
  localparam int unsigned HIST_DEPTH = 64;
  localparam int unsigned DEV_W = 32;
  localparam int unsigned THR_W = 16;
  localparam int unsigned NOFM_W = 4;
  localparam int unsigned NOFM_MAX = 8;
  localparam logic [31:0] DET_EXPECT_RESET = 32'h1CCC_CCCD;
  localparam int unsigned LOST_REF_LIMIT_W = 5;
  localparam logic [LOST_REF_LIMIT_W-1:0] LOST_REF_LIMIT_RESET = 5'd16;
  localparam logic [LOST_REF_LIMIT_W-1:0] LOST_REF_LIMIT_MIN = 5'd10;
  localparam logic [LOST_REF_LIMIT_W-1:0] LOST_REF_LIMIT_MAX = 5'd24;

  // Network time input and the vote
  localparam int unsigned NET_SEC_W = 48;
  localparam int unsigned NET_NSEC_W = 30;
  localparam int unsigned NET_ACT_W = 4;
  localparam int unsigned NET_LAT_W = 16;
  localparam int unsigned NET_THR_W = 16;
  localparam int unsigned NET_DEV_W = 32;
  localparam int unsigned NET_KINDS = 3;
  localparam int unsigned EPISODE_KINDS = 4;
  localparam int unsigned VOTE_CNT_W = 16;
  localparam logic [29:0] NS_PER_SEC = 30'd1_000_000_000;

  typedef struct packed {
    logic [NET_SEC_W-1:0]  sec;
    logic [NET_NSEC_W-1:0] nsec;
  } net_time_t;

  // Check kinds: index into the NR, PN and episode vectors
  localparam int unsigned KIND_FAST = 0;
  localparam int unsigned KIND_SLOW = 1;
  localparam int unsigned KIND_PHASE = 2;
  localparam int unsigned KIND_BAND = 3;

  // Admission of the network source
  typedef enum logic [1:0] {
    NET_OFF      = 2'd0,
    NET_QUALIFY  = 2'd1,
    NET_ADMITTED = 2'd2,
    NET_EXCLUDED = 2'd3
  } net_state_e;

  // Cross-check offset, signed ns Q16.16
  localparam int unsigned OFFSET_W = 48;
  localparam int unsigned OFFSET_FRAC_W = 16;
  typedef logic signed [OFFSET_W-1:0] offset_t;

  // Servo
  localparam int unsigned GAIN_W = 16;
  localparam int unsigned GAIN_SHIFT_W = 5;
  localparam int unsigned TRIM_W = 32;
  localparam int unsigned TRIM_HIST_DEPTH = 84;
  typedef logic signed [TRIM_W-1:0] trim_t;
  localparam int unsigned BASE_CORR_W = 48;
  localparam int unsigned HOLD_CORR_W = 32;
  localparam int unsigned SLOT_IDX_W = 16;

  // Fault unit
  localparam int unsigned FAULT_N = 64;
  localparam int unsigned FAULT_EXT_N = 32;
  localparam int unsigned LOG_DEPTH = 16;
  localparam int unsigned LOG_IDX_W = 4;
  localparam int unsigned LOG_SEQ_W = 8;
  localparam int unsigned LOG_OVF_W = 8;
  localparam int unsigned SEV_W = 2;

  typedef logic [FAULT_N-1:0] fault_vec_t;

  // Fault numbers
  typedef enum logic [5:0] {
    F_LOST_SYS      = 6'd0,
    F_LOST_REF      = 6'd1,
    F_SYS_RESET     = 6'd2,
    F_FAST          = 6'd3,
    F_SLOW          = 6'd4,
    F_PHASE         = 6'd5,
    F_XC_BAND       = 6'd6,
    F_XC_MISSING    = 6'd7,
    F_SERVO_SAT     = 6'd8,
    F_ROLLBACK      = 6'd9,
    F_REG_INTEGRITY = 6'd10,
    F_ACCESS        = 6'd11,
    F_MONOTONIC     = 6'd12,
    F_BOTH_BAD      = 6'd13,
    F_ST_DETECTOR   = 6'd14,
    F_ST_XCHECK     = 6'd15,
    F_FRESH0        = 6'd16,
    F_LS_FAILOVER   = 6'd24,
    F_LS_FAULT      = 6'd25,
    F_REF_OUTLIER   = 6'd26,
    F_NET_OUTLIER   = 6'd27,
    F_NET_LOST      = 6'd28,
    F_EXT0          = 6'd32
  } fault_id_e;

  localparam int unsigned FRESH_N = 8;

  // Stored state of the lockstepped units, checked against each unit's own state type
  localparam int unsigned FO_LOCKOUT_W = 16;
  localparam int unsigned FO_STATE_W = 57;
  localparam int unsigned FAULT_STATE_W = 305;

  // Self-test round period in slots
  localparam logic [15:0] SELFTEST_PERIOD_RESET = 16'd4;

  // Faults raised in clk_sys, crossing as levels
  localparam fault_vec_t SYS_FAULT_MASK = fault_vec_t'(
      (64'd1 << F_LOST_REF) | (64'd1 << F_REG_INTEGRITY) | (64'd1 << F_ACCESS) |
      (64'd1 << F_MONOTONIC) | (64'd1 << F_BOTH_BAD) | (64'hFF << F_FRESH0) |
      (64'd1 << F_LS_FAILOVER));

  // Reaction bits and per-fault configuration
  localparam int unsigned REACT_W = 5;
  typedef struct packed {
    logic safe;
    logic reset;
    logic failover;
    logic nmi;
    logic irq;
  } react_t;

  typedef struct packed {
    logic cfg_sensitive;
    react_t react;
    logic [SEV_W-1:0] sev;
    logic enable;
  } fault_cfg_t;

  localparam int unsigned FAULT_CFG_W = $bits(fault_cfg_t);

  // Freshness channel configuration
  typedef struct packed {
    logic [7:0] crc_limit;
    logic seq_check;
    logic heartbeat;
    logic enable;
    logic [31:0] max_interval;
    logic [31:0] min_interval;
  } fresh_cfg_t;

  // Active configuration set, one copy per domain
  typedef struct packed {
    // timebase
    inc_t pri_inc;
    inc_t sec_inc;
    logic [SLEW_RATE_W-1:0] slew_rate;
    // detector
    logic [31:0] det_expect;
    logic [WIN_W-1:0] det_fast_win;
    logic [WIN_W-1:0] det_slow_win;
    logic [THR_W-1:0] det_fast_on;
    logic [THR_W-1:0] det_fast_off;
    logic [THR_W-1:0] det_slow_on;
    logic [THR_W-1:0] det_slow_off;
    logic [THR_W-1:0] det_phase_on;
    logic [THR_W-1:0] det_phase_off;
    logic [15:0] det_phase_leak;
    logic [NOFM_W-1:0] det_fast_n;
    logic [NOFM_W-1:0] det_fast_m;
    logic [NOFM_W-1:0] det_slow_n;
    logic [NOFM_W-1:0] det_slow_m;
    logic [NOFM_W-1:0] det_phase_n;
    logic [NOFM_W-1:0] det_phase_m;
    logic [LOST_REF_LIMIT_W-1:0] lost_ref_limit;
    // cross-check
    logic [31:0] xc_latency;
    logic [31:0] xc_band;
    logic [NOFM_W-1:0] xc_n;
    logic [NOFM_W-1:0] xc_m;
    // servo
    logic [GAIN_W-1:0] servo_kp;
    logic [GAIN_SHIFT_W-1:0] servo_kp_shift;
    logic [GAIN_W-1:0] servo_ki;
    logic [GAIN_SHIFT_W-1:0] servo_ki_shift;
    logic [TRIM_W-1:0] servo_clamp;
    // failover, grace, error pin
    logic [15:0] fo_lockout;
    logic fo_sel_secondary;
    logic [15:0] grace_slots;
    logic [15:0] err_period;
    logic [SEV_W-1:0] err_sev;
    // self-test
    logic [15:0] selftest_period;
    logic selftest_en;
    // network input and vote
    logic net_enable;
    logic net_rearm;
    logic [NET_LAT_W-1:0] net_latency;
    logic [NET_THR_W-1:0] net_fast_on;
    logic [NET_THR_W-1:0] net_fast_off;
    logic [NET_THR_W-1:0] net_slow_on;
    logic [NET_THR_W-1:0] net_slow_off;
    logic [NET_THR_W-1:0] net_phase_on;
    logic [NET_THR_W-1:0] net_phase_off;
    logic [15:0] net_phase_leak;
    // per fault and per channel
    fault_cfg_t [FAULT_N-1:0] fault;
    fresh_cfg_t [FRESH_N-1:0] fresh;
  } cfg_t;

  localparam int unsigned CFG_W = $bits(cfg_t);

  // 2.5 sys cycles of crossing delay (6.944 ns) and a 500 ns band, both Q16.16 ns
  localparam logic [31:0] XC_LATENCY_RESET = 32'h0006_F1C7;
  localparam logic [31:0] XC_BAND_RESET = 32'h01F4_0000;

  // 2.5 clk_net cycles at 125 MHz, whole ns
  localparam logic [NET_LAT_W-1:0] NET_LATENCY_RESET = 16'd20;

  // Servo gains are mantissa times 2^-shift; clamp is 200 ppm of 20 ns in 2^-32 ns
  localparam logic [GAIN_W-1:0] SERVO_KP_RESET = 16'd16384;
  localparam logic [GAIN_SHIFT_W-1:0] SERVO_KP_SHIFT_RESET = 5'd10;
  localparam logic [GAIN_W-1:0] SERVO_KI_RESET = 16'd16384;
  localparam logic [GAIN_SHIFT_W-1:0] SERVO_KI_SHIFT_RESET = 5'd14;
  localparam logic [TRIM_W-1:0] SERVO_CLAMP_RESET = 32'd17179869;

  // Kind of the last announced set load, kept in every bundle until the next one
  typedef struct packed {
    logic cfg_load;
    logic lkg_load;
    logic lkg_update;
  } load_kind_t;

  // Tick bundle, written on the ref edge of tick k and held for the whole tick
  typedef struct packed {
    logic valid;
    logic slot;
    logic cfg_load;
    logic lkg_load;
    logic lkg_update;
    logic load_gen;
    load_kind_t load_kind;
    logic op_apply;
    logic op_ack;
    logic sys_reload;
    logic failover_req;
    logic failover_req_other;
    logic hold_corr_valid;
    logic hold_gen;
    logic signed [31:0] hold_corr;
    logic vote_valid;
    net_state_e net_state;
    logic sec_distrusted;
    logic pri_blamed;
    time_t sec_time;
    time_t sec_next;
  } tick_bundle_t;

  localparam int unsigned BUNDLE_W = $bits(tick_bundle_t);

  // Snapshot, captured when clk_sys observes a tick that is a multiple of 16
  typedef struct packed {
    tick_num_t tick;
    logic span;
    logic ref_lost;
    logic src_valid;
    logic src_stale;
    logic on_secondary;
    logic [SYS_CNT_W-1:0] sys_count;
    time_t pri_time;
    time_t src_time;
  } snap_t;

  localparam int unsigned SNAP_W = $bits(snap_t);

  // Timebase operations
  typedef enum logic [1:0] {
    OP_NONE = 2'd0,
    OP_STEP = 2'd1,
    OP_SLEW = 2'd2
  } op_kind_e;

  typedef struct packed {
    op_kind_e kind;
    logic signed [63:0] amount;
  } op_t;

  // Output status
  typedef struct packed {
    logic holdover;
    logic lockout;
    logic decaying;
    logic guard_hold;
    logic both_bad;
    logic on_secondary;
  } tb_status_t;

  localparam int unsigned TB_STATUS_W = $bits(tb_status_t);

  // Commit status codes
  typedef enum logic [3:0] {
    CS_OK          = 4'd0,
    CS_PENDING     = 4'd1,
    CS_BAD_INC     = 4'd2,
    CS_BAD_WINDOW  = 4'd3,
    CS_BAD_THRESH  = 4'd4,
    CS_BAD_NOFM    = 4'd5,
    CS_BAD_SLEW    = 4'd6,
    CS_BAD_LOST    = 4'd7,
    CS_BAD_FRESH   = 4'd8,
    CS_BAD_SERVO   = 4'd9,
    CS_BUSY        = 4'd10,
    CS_ROLLED_BACK = 4'd11,
    CS_BAD_REACT   = 4'd12
  } commit_status_e;

  // Register map (byte offsets, 12-bit address)
  localparam int unsigned APB_ADDR_W = 12;
  typedef logic [APB_ADDR_W-1:0] reg_addr_t;

  localparam logic [31:0] UNLOCK_KEY1 = 32'hA5C3_0F96;
  localparam logic [31:0] UNLOCK_KEY2 = 32'h5A3C_F069;
  localparam logic [31:0] ID_VALUE = 32'h5754_4231;
  localparam logic [15:0] VERSION_VALUE = 16'h0100;

  // control and status, clk_sys
  localparam reg_addr_t R_ID = 12'h000;
  localparam reg_addr_t R_BUILD = 12'h004;
  localparam reg_addr_t R_LOCK = 12'h008;
  localparam reg_addr_t R_CTRL = 12'h00C;
  localparam reg_addr_t R_STATUS = 12'h010;
  localparam reg_addr_t R_SYS_FAULT = 12'h014;
  localparam reg_addr_t R_SYS_IRQ_EN = 12'h018;
  localparam reg_addr_t R_COMMIT_TIMEOUT = 12'h01C;
  localparam reg_addr_t R_OP_AMOUNT_LO = 12'h020;
  localparam reg_addr_t R_OP_AMOUNT_HI = 12'h024;
  localparam reg_addr_t R_OP_CTRL = 12'h028;
  localparam reg_addr_t R_OP_STATUS = 12'h02C;
  localparam reg_addr_t R_TIME_LO = 12'h030;
  localparam reg_addr_t R_TIME_MID = 12'h034;
  localparam reg_addr_t R_TIME_HI = 12'h038;
  localparam reg_addr_t R_OUT_STATUS = 12'h03C;
  localparam reg_addr_t R_REF_TIMEOUT = 12'h040;
  localparam reg_addr_t R_HEARTBEAT = 12'h044;

  // configuration set: shadow at its offset, active at +ACTIVE_OFS, last known good at +LKG_OFS
  localparam reg_addr_t ACTIVE_OFS = 12'h300;
  localparam reg_addr_t LKG_OFS = 12'h600;
  localparam reg_addr_t R_PRI_INC_LO = 12'h100;
  localparam reg_addr_t R_PRI_INC_HI = 12'h104;
  localparam reg_addr_t R_SEC_INC_LO = 12'h108;
  localparam reg_addr_t R_SEC_INC_HI = 12'h10C;
  localparam reg_addr_t R_SLEW_RATE = 12'h110;
  localparam reg_addr_t R_DET_EXPECT = 12'h114;
  localparam reg_addr_t R_DET_WIN = 12'h118;
  localparam reg_addr_t R_DET_FAST_THR = 12'h11C;
  localparam reg_addr_t R_DET_SLOW_THR = 12'h120;
  localparam reg_addr_t R_DET_PHASE_THR = 12'h124;
  localparam reg_addr_t R_DET_PHASE_LEAK = 12'h128;
  localparam reg_addr_t R_DET_NOFM = 12'h12C;
  localparam reg_addr_t R_LOST_REF = 12'h130;
  localparam reg_addr_t R_XC_LATENCY = 12'h134;
  localparam reg_addr_t R_XC_BAND = 12'h138;
  localparam reg_addr_t R_XC_NOFM = 12'h13C;
  localparam reg_addr_t R_SERVO_KP = 12'h140;
  localparam reg_addr_t R_SERVO_KI = 12'h144;
  localparam reg_addr_t R_SERVO_CLAMP = 12'h148;
  localparam reg_addr_t R_FO_CTRL = 12'h14C;
  localparam reg_addr_t R_GRACE = 12'h150;
  localparam reg_addr_t R_ERR_OUT = 12'h154;
  localparam reg_addr_t R_SELFTEST_CTRL = 12'h158;
  localparam reg_addr_t R_NET_CTRL = 12'h15C;
  localparam reg_addr_t R_NET_FAST_THR = 12'h160;
  localparam reg_addr_t R_NET_SLOW_THR = 12'h164;
  localparam reg_addr_t R_NET_PHASE_THR = 12'h168;
  localparam reg_addr_t R_NET_PHASE_LEAK = 12'h16C;
  localparam reg_addr_t R_FRESH_BASE = 12'h180;
  localparam reg_addr_t FRESH_STRIDE = 12'h00C;
  localparam reg_addr_t R_FAULT_CFG_BASE = 12'h200;

  // ref-domain registers, reached through the request crossing
  localparam reg_addr_t REF_BASE = 12'hA00;
  localparam reg_addr_t REF_END = 12'hAFC;
  localparam reg_addr_t R_FAULT_STATUS_LO = 12'hA00;
  localparam reg_addr_t R_FAULT_STATUS_HI = 12'hA04;
  localparam reg_addr_t R_FAULT_LIVE_LO = 12'hA08;
  localparam reg_addr_t R_FAULT_LIVE_HI = 12'hA0C;
  localparam reg_addr_t R_FAULT_REACT = 12'hA10;
  localparam reg_addr_t R_LOG_STATUS = 12'hA14;
  localparam reg_addr_t R_LOG_INDEX = 12'hA18;
  localparam reg_addr_t R_LOG_RETIRE = 12'hA1C;
  localparam reg_addr_t R_LOG_VEC_LO = 12'hA20;
  localparam reg_addr_t R_LOG_VEC_HI = 12'hA24;
  localparam reg_addr_t R_LOG_TIME_LO = 12'hA28;
  localparam reg_addr_t R_LOG_TIME_HI = 12'hA2C;
  localparam reg_addr_t R_LOG_SEQ = 12'hA30;
  localparam reg_addr_t R_DET_STATUS = 12'hA40;
  localparam reg_addr_t R_DET_FAST_VAL = 12'hA44;
  localparam reg_addr_t R_DET_SLOW_VAL = 12'hA48;
  localparam reg_addr_t R_DET_PHASE_VAL = 12'hA4C;
  localparam reg_addr_t R_DET_SLOT_DEV = 12'hA50;
  localparam reg_addr_t R_XC_OFFSET_LO = 12'hA60;
  localparam reg_addr_t R_XC_OFFSET_HI = 12'hA64;
  localparam reg_addr_t R_XC_STATUS = 12'hA68;
  localparam reg_addr_t R_SERVO_TRIM = 12'hA70;
  localparam reg_addr_t R_SERVO_STATUS = 12'hA74;
  localparam reg_addr_t R_SERVO_TRIM_ACT = 12'hA78;
  localparam reg_addr_t R_SELFTEST_STATUS = 12'hA80;
  localparam reg_addr_t R_SEC_TIME_LO = 12'hA90;
  localparam reg_addr_t R_SEC_TIME_MID = 12'hA94;
  localparam reg_addr_t R_SEC_TIME_HI = 12'hA98;
  localparam reg_addr_t R_NET_STATUS = 12'hAA0;
  localparam reg_addr_t R_NET_NR_FAST = 12'hAA4;
  localparam reg_addr_t R_NET_NR_SLOW = 12'hAA8;
  localparam reg_addr_t R_NET_NR_PHASE = 12'hAAC;
  localparam reg_addr_t R_NET_PN_FAST = 12'hAB0;
  localparam reg_addr_t R_NET_PN_SLOW = 12'hAB4;
  localparam reg_addr_t R_NET_PN_PHASE = 12'hAB8;
  localparam reg_addr_t R_VOTE_BLAMES = 12'hABC;
  localparam reg_addr_t R_VOTE_NET = 12'hAC0;
  localparam reg_addr_t R_REF_SCRATCH = 12'hAF0;

  // freshness status, clk_sys
  localparam reg_addr_t R_FRESH_STATUS = 12'hB00;
  localparam reg_addr_t R_FRESH_LAST_BASE = 12'hB10;

  // Reset configuration
  function automatic fault_cfg_t fault_cfg_reset(int unsigned id);
    fault_cfg_t f;
    f = '0;
    f.enable = id < 29;
    f.sev = 2'd2;
    f.react.irq = id < 29;
    case (fault_id_e'(id))
      F_LOST_SYS: f.sev = 2'd3;
      F_SYS_RESET: f.sev = 2'd1;
      F_FAST, F_SLOW, F_PHASE, F_XC_BAND: begin
        f.react.failover = 1'b1;
        f.cfg_sensitive  = 1'b1;
      end
      F_SERVO_SAT: begin
        f.sev = 2'd1;
        f.cfg_sensitive = 1'b1;
      end
      F_REG_INTEGRITY: begin
        f.sev = 2'd3;
        f.react.nmi = 1'b1;
      end
      F_ACCESS: f.sev = 2'd1;
      F_MONOTONIC: begin
        f.sev = 2'd3;
        f.react.failover = 1'b1;
      end
      F_BOTH_BAD: begin
        f.sev = 2'd3;
        f.react.nmi = 1'b1;
      end
      F_LS_FAILOVER: begin
        f.sev = 2'd3;
        f.react.nmi = 1'b1;
      end
      F_LS_FAULT: begin
        f.sev = 2'd3;
        f.react.nmi = 1'b1;
        f.react.safe = 1'b1;
      end
      F_REF_OUTLIER, F_NET_OUTLIER: f.cfg_sensitive = 1'b1;
      default: begin
        if (id >= 16 && id < 24) f.sev = 2'd1;
      end
    endcase
    return f;
  endfunction

  function automatic cfg_t cfg_reset();
    cfg_t c;
    c = '0;
    c.pri_inc = PRI_INC_RESET;
    c.sec_inc = SEC_INC_RESET;
    c.slew_rate = SLEW_RATE_RESET;
    c.det_expect = DET_EXPECT_RESET;
    c.det_fast_win = 5'd12;
    c.det_slow_win = 5'd16;
    c.det_fast_on = 16'd74;
    c.det_fast_off = 16'd37;
    c.det_slow_on = 16'd94;
    c.det_slow_off = 16'd60;
    c.det_phase_on = 16'd256;
    c.det_phase_off = 16'd128;
    c.det_phase_leak = 16'h0180;
    c.det_fast_n = 4'd2;
    c.det_fast_m = 4'd3;
    c.det_slow_n = 4'd2;
    c.det_slow_m = 4'd3;
    c.det_phase_n = 4'd1;
    c.det_phase_m = 4'd1;
    c.lost_ref_limit = LOST_REF_LIMIT_RESET;
    c.xc_latency = XC_LATENCY_RESET;
    c.xc_band = XC_BAND_RESET;
    c.xc_n = 4'd2;
    c.xc_m = 4'd3;
    c.servo_kp = SERVO_KP_RESET;
    c.servo_kp_shift = SERVO_KP_SHIFT_RESET;
    c.servo_ki = SERVO_KI_RESET;
    c.servo_ki_shift = SERVO_KI_SHIFT_RESET;
    c.servo_clamp = SERVO_CLAMP_RESET;
    c.fo_lockout = 16'd16;
    c.fo_sel_secondary = 1'b0;
    c.grace_slots = 16'd64;
    c.err_period = 16'd25000;
    c.err_sev = 2'd2;
    c.selftest_period = SELFTEST_PERIOD_RESET;
    c.selftest_en = 1'b1;
    c.net_latency = NET_LATENCY_RESET;
    c.net_fast_on = 16'd206;
    c.net_fast_off = 16'd103;
    c.net_slow_on = 16'd261;
    c.net_slow_off = 16'd167;
    c.net_phase_on = 16'd711;
    c.net_phase_off = 16'd356;
    c.net_phase_leak = 16'h042B;
    for (int unsigned i = 0; i < FAULT_N; i++) c.fault[i] = fault_cfg_reset(i);
    for (int unsigned i = 0; i < FRESH_N; i++) begin
      c.fresh[i].max_interval = '1;
      c.fresh[i].crc_limit = 8'd4;
    end
    return c;
  endfunction

endpackage
