// Transaction-level reference model of wtb_top
package wtb_model_pkg;

  // Constants of the register map
  localparam logic [31:0] ID_VALUE = 32'h5754_4231;
  localparam logic [31:0] VERSION_VALUE = 32'h0000_0100;
  localparam logic [31:0] UNLOCK_KEY1 = 32'hA5C3_0F96;
  localparam logic [31:0] UNLOCK_KEY2 = 32'h5A3C_F069;

  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_BUILD = 12'h004;
  localparam logic [11:0] A_LOCK = 12'h008;
  localparam logic [11:0] A_CTRL = 12'h00C;
  localparam logic [11:0] A_STATUS = 12'h010;
  localparam logic [11:0] A_SYS_FAULT = 12'h014;
  localparam logic [11:0] A_SYS_IRQ_EN = 12'h018;
  localparam logic [11:0] A_COMMIT_TIMEOUT = 12'h01C;
  localparam logic [11:0] A_OP_AMOUNT_LO = 12'h020;
  localparam logic [11:0] A_OP_AMOUNT_HI = 12'h024;
  localparam logic [11:0] A_OP_CTRL = 12'h028;
  localparam logic [11:0] A_OP_STATUS = 12'h02C;
  localparam logic [11:0] A_TIME_LO = 12'h030;
  localparam logic [11:0] A_TIME_MID = 12'h034;
  localparam logic [11:0] A_TIME_HI = 12'h038;
  localparam logic [11:0] A_OUT_STATUS = 12'h03C;
  localparam logic [11:0] A_REF_TIMEOUT = 12'h040;
  localparam logic [11:0] A_HEARTBEAT = 12'h044;

  // Shadow set offsets
  localparam logic [11:0] A_PRI_INC_LO = 12'h100;
  localparam logic [11:0] A_PRI_INC_HI = 12'h104;
  localparam logic [11:0] A_SEC_INC_LO = 12'h108;
  localparam logic [11:0] A_SEC_INC_HI = 12'h10C;
  localparam logic [11:0] A_SLEW_RATE = 12'h110;
  localparam logic [11:0] A_DET_EXPECT = 12'h114;
  localparam logic [11:0] A_DET_WIN = 12'h118;
  localparam logic [11:0] A_DET_FAST_THR = 12'h11C;
  localparam logic [11:0] A_DET_SLOW_THR = 12'h120;
  localparam logic [11:0] A_DET_PHASE_THR = 12'h124;
  localparam logic [11:0] A_DET_PHASE_LEAK = 12'h128;
  localparam logic [11:0] A_DET_NOFM = 12'h12C;
  localparam logic [11:0] A_LOST_REF = 12'h130;
  localparam logic [11:0] A_XC_LATENCY = 12'h134;
  localparam logic [11:0] A_XC_BAND = 12'h138;
  localparam logic [11:0] A_XC_NOFM = 12'h13C;
  localparam logic [11:0] A_SERVO_KP = 12'h140;
  localparam logic [11:0] A_SERVO_KI = 12'h144;
  localparam logic [11:0] A_SERVO_CLAMP = 12'h148;
  localparam logic [11:0] A_FO_CTRL = 12'h14C;
  localparam logic [11:0] A_GRACE = 12'h150;
  localparam logic [11:0] A_ERR_OUT = 12'h154;
  localparam logic [11:0] A_SELFTEST_CTRL = 12'h158;
  localparam logic [11:0] A_NET_CTRL = 12'h15C;
  localparam logic [11:0] A_NET_FAST_THR = 12'h160;
  localparam logic [11:0] A_NET_SLOW_THR = 12'h164;
  localparam logic [11:0] A_NET_PHASE_THR = 12'h168;
  localparam logic [11:0] A_NET_PHASE_LEAK = 12'h16C;
  localparam logic [11:0] A_FRESH = 12'h180;
  localparam logic [11:0] A_FAULT_CFG = 12'h200;
  localparam logic [11:0] ACTIVE_OFFSET = 12'h300;
  localparam logic [11:0] LKG_OFFSET = 12'h600;

  // Ref window
  localparam logic [11:0] A_FAULT_STATUS_LO = 12'hA00;
  localparam logic [11:0] A_FAULT_STATUS_HI = 12'hA04;
  localparam logic [11:0] A_FAULT_LIVE_LO = 12'hA08;
  localparam logic [11:0] A_FAULT_LIVE_HI = 12'hA0C;
  localparam logic [11:0] A_FAULT_REACT = 12'hA10;
  localparam logic [11:0] A_LOG_STATUS = 12'hA14;
  localparam logic [11:0] A_LOG_INDEX = 12'hA18;
  localparam logic [11:0] A_LOG_RETIRE = 12'hA1C;
  localparam logic [11:0] A_LOG_VEC_LO = 12'hA20;
  localparam logic [11:0] A_LOG_VEC_HI = 12'hA24;
  localparam logic [11:0] A_LOG_TIME_LO = 12'hA28;
  localparam logic [11:0] A_LOG_TIME_HI = 12'hA2C;
  localparam logic [11:0] A_LOG_SEQ = 12'hA30;
  localparam logic [11:0] A_DET_STATUS = 12'hA40;
  localparam logic [11:0] A_DET_FAST_VAL = 12'hA44;
  localparam logic [11:0] A_DET_SLOW_VAL = 12'hA48;
  localparam logic [11:0] A_DET_PHASE_VAL = 12'hA4C;
  localparam logic [11:0] A_DET_SLOT_DEV = 12'hA50;
  localparam logic [11:0] A_XC_OFFSET_LO = 12'hA60;
  localparam logic [11:0] A_XC_OFFSET_HI = 12'hA64;
  localparam logic [11:0] A_XC_STATUS = 12'hA68;
  localparam logic [11:0] A_SERVO_TRIM = 12'hA70;
  localparam logic [11:0] A_SERVO_STATUS = 12'hA74;
  localparam logic [11:0] A_SERVO_TRIM_ACT = 12'hA78;
  localparam logic [11:0] A_SELFTEST_STATUS = 12'hA80;
  localparam logic [11:0] A_SEC_TIME_LO = 12'hA90;
  localparam logic [11:0] A_SEC_TIME_MID = 12'hA94;
  localparam logic [11:0] A_SEC_TIME_HI = 12'hA98;
  localparam logic [11:0] A_NET_STATUS = 12'hAA0;
  localparam logic [11:0] A_NET_NR_FAST = 12'hAA4;
  localparam logic [11:0] A_NET_NR_SLOW = 12'hAA8;
  localparam logic [11:0] A_NET_NR_PHASE = 12'hAAC;
  localparam logic [11:0] A_NET_PN_FAST = 12'hAB0;
  localparam logic [11:0] A_NET_PN_SLOW = 12'hAB4;
  localparam logic [11:0] A_NET_PN_PHASE = 12'hAB8;
  localparam logic [11:0] A_VOTE_BLAMES = 12'hABC;
  localparam logic [11:0] A_VOTE_NET = 12'hAC0;
  localparam logic [11:0] A_REF_SCRATCH = 12'hAF0;
  localparam logic [11:0] A_FRESH_STATUS = 12'hB00;
  localparam logic [11:0] A_FRESH_LAST = 12'hB10;

  localparam logic [11:0] REF_WINDOW_FIRST = 12'hA00;
  localparam logic [11:0] REF_WINDOW_LAST = 12'hAFC;

  // CTRL and status fields
  localparam int CTRL_COMMIT = 0;
  localparam int CTRL_SWITCH_SECONDARY = 1;
  localparam int CTRL_SWITCH_PRIMARY = 2;

  localparam int STATUS_PENDING = 4;
  localparam int STATUS_TIMEOUT_APPLIED = 5;
  localparam int STATUS_REF_RESET = 6;
  localparam int STATUS_REF_LOST = 7;
  localparam int STATUS_UNLOCKED = 8;

  localparam int OP_KIND_STEP = 1;
  localparam int OP_KIND_SLEW = 2;

  localparam int OP_BUSY = 0;
  localparam int OP_REFUSED = 1;
  localparam int OP_APPLIED = 2;
  localparam int OP_ABORTED = 3;
  // clk_sys cycles from a restart until OP_STATUS shows an operation taken at the first tick after it
  localparam int OP_RESTART_CYCLES = 4;

  localparam int OUT_VALID = 8;

  // SYS_FAULT and SYS_IRQ_EN bits
  localparam int SF_REF_LOST = 0;
  localparam int SF_ACCESS = 1;
  localparam int SF_INTEGRITY = 2;
  localparam int SF_STEP_REFUSED = 3;
  localparam int SF_COMMIT_REFUSED = 4;
  localparam int SF_TIMEOUT_APPLIED = 5;
  localparam int SF_REF_TIMEOUT = 6;
  localparam int SF_ROLLBACK = 7;

  localparam logic [31:0] SYS_FAULT_MASK = 32'h0000_00FF;
  localparam logic [31:0] SYS_IRQ_EN_RESET = 32'h0000_0001;

  // Commit status codes
  typedef enum int {
    CS_OK          = 0,
    CS_PENDING     = 1,
    CS_BAD_INC     = 2,
    CS_BAD_WINDOW  = 3,
    CS_BAD_THRESH  = 4,
    CS_BAD_NOFM    = 5,
    CS_BAD_SLEW    = 6,
    CS_BAD_LOST    = 7,
    CS_BAD_FRESH   = 8,
    CS_BAD_SERVO   = 9,
    CS_BUSY        = 10,
    CS_ROLLED_BACK = 11,
    CS_BAD_REACT   = 12
  } commit_status_e;

  // Time and increments
  localparam logic [39:0] PRI_INC_RESET = 40'h02_C71C_71C7;
  localparam logic [39:0] SEC_INC_RESET = 40'h14_0000_0000;
  localparam int SLOT_TICKS = 1024;
  localparam int SNAP_TICKS = 16;
  localparam real REF_PERIOD_NS = 20.0;
  localparam real SYS_PERIOD_NS = 1000.0 / 360.0;
  // A step or base correction lands 3 ticks after the secondary takes it, on tick A + 1 for a
  // step with apply tick A and c + 3 for a correction presented in cycle c. A seed skips a
  // snapshot less than 3 ticks past the landing of one taken before the snapshot arrived. The
  // snapshot arrives about 3 ticks after its own, and a take up to 6 ticks after it may come
  // before the arrival or after it.
  localparam int STEP_TAKEN_TICKS = 3;
  localparam int STEP_CLEAR_TICKS = 3;
  localparam int SNAP_ARRIVAL_FIRST = 3;
  localparam int SNAP_ARRIVAL_LAST = 6;

  typedef enum int {
    ACC_RO,
    ACC_RW,
    ACC_WO,
    ACC_W1C
  } access_e;

  typedef enum int {
    REG_SYS,
    REG_SHADOW,
    REG_ACTIVE,
    REG_LKG,
    REG_REF,
    REG_FRESH
  } region_e;

  // Bytes a reg_info entry needs to judge one transfer
  typedef struct {
    bit          mapped;
    region_e     region;
    access_e     access;
    bit          protect;
    bit          command;
    logic [31:0] mask;
    logic [31:0] reset_value;
    int          set_index;
  } reg_info_t;

  // Expected outcome of one transfer
  typedef struct {
    bit          error_known;
    bit          error;
    logic [31:0] data;
    logic [31:0] care;
  } apb_expect_t;

  function automatic logic [31:0] merge_bytes(logic [31:0] old_value, logic [31:0] new_value,
                                               logic [3:0] strobe);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = strobe[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return result;
  endfunction

  // The step rule for the snapshot of tick j and a step or correction that lands on tick landing
  function automatic void step_rule(longint landing, longint j, output bit sure, output bit may);
    sure = 1'b0;
    may = 1'b0;
    if (j >= landing + STEP_CLEAR_TICKS) return;
    sure = landing - STEP_TAKEN_TICKS < j + SNAP_ARRIVAL_FIRST;
    may = !sure && landing - STEP_TAKEN_TICKS <= j + SNAP_ARRIVAL_LAST;
  endfunction

  function automatic logic [95:0] slew_step_of(logic [39:0] increment, logic [10:0] rate);
    logic [63:0] product;
    product = 64'(increment) * 64'(rate);
    return 96'(product >> 20);
  endfunction

  function automatic real time_to_ns(logic [95:0] value);
    return real'(value[95:32]) + real'(value[31:0]) / 4294967296.0;
  endfunction

  // Faults whose confirmations the model predicts itself: the detector checks, the rollback and
  // fault_in. The spare inputs never confirm. Every other fault is known only from the pins.
  localparam logic [63:0] UNMODELLED_FAULTS = 64'h0000_0000_03FF_FDC7;
  localparam int FAULT_ROLLBACK = 9;
  localparam int CFG_SENSITIVE = 8;

  // How the grace rule judged a confirmation, for coverage
  typedef enum int {
    JUDGE_LOAD_EDGE,
    JUDGE_ROLLBACK,
    JUDGE_ROLLBACK_AT_END,
    JUDGE_AFTER_GRACE,
    JUDGE_NOT_SENSITIVE
  } judgement_e;

  // Kind of a load that waited for clk_sys, for coverage
  typedef enum int {
    WAIT_GRACE_END,
    WAIT_ROLLBACK,
    WAIT_COMMIT
  } load_wait_e;

  // Reaction bits of a FAULT_CFG word, in the order of the pins irq, nmi, reset_req, safe_state
  localparam int REACTION_BIT[4] = '{3, 4, 6, 7};
  localparam int FAULT_CFG_FAILOVER = 5;
  localparam int FAULT_BOTH_BAD = 13;

  // Configuration set: 128 words from 0x100 to 0x2FC, indexed by (offset - 0x100) / 4
  localparam int CFG_WORDS = 128;

  function automatic int cfg_index(logic [11:0] offset);
    return int'((offset - A_PRI_INC_LO) >> 2);
  endfunction

  function automatic logic [31:0] fault_cfg_reset(int fault);
    if (fault == 0) return 32'h00F;
    if (fault == 1) return 32'h00D;
    if (fault == 2) return 32'h00B;
    if (fault >= 3 && fault <= 6) return 32'h12D;
    if (fault == 7) return 32'h00D;
    if (fault == 8) return 32'h10B;
    if (fault == 9) return 32'h00D;
    if (fault == 10) return 32'h01F;
    if (fault == 11) return 32'h00B;
    if (fault == 12) return 32'h02F;
    if (fault == 13) return 32'h01F;
    if (fault == 14 || fault == 15) return 32'h00D;
    if (fault >= 16 && fault <= 23) return 32'h00B;
    if (fault == 24) return 32'h01F;
    if (fault == 25) return 32'h09F;
    if (fault == 26 || fault == 27) return 32'h10D;
    if (fault == 28) return 32'h00D;
    return 32'h004;
  endfunction

  // Field masks and reset values of the shadow words, 0 mask for an unmapped word
  // Without the freshness unit or the network input their words are mapped but store nothing
  function automatic void cfg_word_info(int index, output bit mapped, output logic [31:0] mask,
                                        output logic [31:0] reset_value, input bit en_fresh = 1'b1,
                                        input bit en_net = 1'b1);
    logic [11:0] offset;
    offset      = A_PRI_INC_LO + 12'(index * 4);
    mapped      = 1'b1;
    mask        = 32'hFFFF_FFFF;
    reset_value = 32'h0;
    case (offset)
      A_PRI_INC_LO: reset_value = 32'hC71C_71C7;
      A_PRI_INC_HI: begin
        mask = 32'hFF;
        reset_value = 32'h2;
      end
      A_SEC_INC_LO: reset_value = 32'h0;
      A_SEC_INC_HI: begin
        mask = 32'hFF;
        reset_value = 32'h14;
      end
      A_SLEW_RATE: begin
        mask = 32'h7FF;
        reset_value = 32'h418;
      end
      A_DET_EXPECT: reset_value = 32'h1CCC_CCCD;
      A_DET_WIN: begin
        mask = 32'h1F1F;
        reset_value = 32'h100C;
      end
      A_DET_FAST_THR: reset_value = 32'h0025_004A;
      A_DET_SLOW_THR: reset_value = 32'h003C_005E;
      A_DET_PHASE_THR: reset_value = 32'h0080_0100;
      A_DET_PHASE_LEAK: begin
        mask = 32'hFFFF;
        reset_value = 32'h180;
      end
      A_DET_NOFM: begin
        mask = 32'hFF_FFFF;
        reset_value = 32'h0011_3232;
      end
      A_LOST_REF: begin
        mask = 32'h1F;
        reset_value = 32'h10;
      end
      A_XC_LATENCY: reset_value = 32'h0006_F1C7;
      A_XC_BAND: reset_value = 32'h01F4_0000;
      A_XC_NOFM: begin
        mask = 32'hFF;
        reset_value = 32'h32;
      end
      A_SERVO_KP: begin
        mask = 32'h1F_FFFF;
        reset_value = 32'h000A_4000;
      end
      A_SERVO_KI: begin
        mask = 32'h1F_FFFF;
        reset_value = 32'h000E_4000;
      end
      A_SERVO_CLAMP: reset_value = 32'h0106_24DD;
      A_FO_CTRL: begin
        mask = 32'h1_FFFF;
        reset_value = 32'h10;
      end
      A_GRACE: begin
        mask = 32'hFFFF;
        reset_value = 32'h40;
      end
      A_ERR_OUT: begin
        mask = 32'h3_FFFF;
        reset_value = 32'h0002_61A8;
      end
      A_SELFTEST_CTRL: begin
        mask = 32'h1_FFFF;
        reset_value = 32'h0001_0004;
      end
      A_NET_CTRL: begin
        mask = 32'hFFFF_0003;
        reset_value = 32'h0014_0000;
      end
      A_NET_FAST_THR: reset_value = 32'h0067_00CE;
      A_NET_SLOW_THR: reset_value = 32'h00A7_0105;
      A_NET_PHASE_THR: reset_value = 32'h0164_02C7;
      A_NET_PHASE_LEAK: begin
        mask = 32'hFFFF;
        reset_value = 32'h042B;
      end
      default: begin
        if (offset >= A_FRESH && offset < A_FRESH + 12'd96) begin
          case ((offset - A_FRESH) % 12)
            0: reset_value = 32'h0;
            4: reset_value = 32'hFFFF_FFFF;
            default: begin
              mask = 32'hFF07;
              reset_value = 32'h400;
            end
          endcase
          if (!en_fresh) begin
            mask = 32'h0;
            reset_value = 32'h0;
          end
        end else if (offset >= A_FAULT_CFG && offset <= 12'h2FC) begin
          mask = 32'h1FF;
          reset_value = fault_cfg_reset(int'((offset - A_FAULT_CFG) >> 2));
        end else begin
          mapped = 1'b0;
          mask = 32'h0;
        end
      end
    endcase
    if (!en_net && offset >= A_NET_CTRL && offset <= A_NET_PHASE_LEAK) begin
      mask = 32'h0;
      reset_value = 32'h0;
    end
  endfunction

  // Detector arithmetic, exact per slot
  class wtb_det_model;
    logic [15:0] fraction;
    int          running_sum_history[$];
    longint      phase_sum;
    bit          fast_history[$];
    bit          slow_history[$];
    bit          phase_history[$];
    bit          fast_fault;
    bit          slow_fault;
    bit          phase_fault;
    int          last_dev;
    int          last_expected;
    int          fast_value;
    int          slow_value;
    int          slots_evaluated;
    // marginal evaluations, where a one-count error could change the outcome
    int          marginal;
    int          confirmations[3];
    int          confirm_slot[3][$];

    // configuration in use
    logic [31:0] det_expect;
    int          fast_window;
    int          slow_window;
    int          fast_on, fast_off, slow_on, slow_off, phase_on, phase_off;
    int          fast_n, fast_m, slow_n, slow_m, phase_n, phase_m;
    longint      leak;

    function new();
      reset();
    endfunction

    function void reset();
      fraction = 16'h0;
      running_sum_history.delete();
      phase_sum = 0;
      fast_history.delete();
      slow_history.delete();
      phase_history.delete();
      fast_fault = 1'b0;
      slow_fault = 1'b0;
      phase_fault = 1'b0;
      last_dev = 0;
      fast_value = 0;
      slow_value = 0;
      slots_evaluated = 0;
      marginal = 0;
      for (int i = 0; i < 3; i++) begin
        confirmations[i] = 0;
        confirm_slot[i].delete();
      end
    endfunction

    function void load_config(logic [31:0] cfg[CFG_WORDS]);
      det_expect  = cfg[cfg_index(A_DET_EXPECT)];
      fast_window = int'(cfg[cfg_index(A_DET_WIN)][4:0]);
      slow_window = int'(cfg[cfg_index(A_DET_WIN)][12:8]);
      fast_on     = int'(cfg[cfg_index(A_DET_FAST_THR)][15:0]);
      fast_off    = int'(cfg[cfg_index(A_DET_FAST_THR)][31:16]);
      slow_on     = int'(cfg[cfg_index(A_DET_SLOW_THR)][15:0]);
      slow_off    = int'(cfg[cfg_index(A_DET_SLOW_THR)][31:16]);
      phase_on    = int'(cfg[cfg_index(A_DET_PHASE_THR)][15:0]);
      phase_off   = int'(cfg[cfg_index(A_DET_PHASE_THR)][31:16]);
      leak        = longint'(cfg[cfg_index(A_DET_PHASE_LEAK)][15:0]);
      fast_n      = int'(cfg[cfg_index(A_DET_NOFM)][3:0]);
      fast_m      = int'(cfg[cfg_index(A_DET_NOFM)][7:4]);
      slow_n      = int'(cfg[cfg_index(A_DET_NOFM)][11:8]);
      slow_m      = int'(cfg[cfg_index(A_DET_NOFM)][15:12]);
      phase_n     = int'(cfg[cfg_index(A_DET_NOFM)][19:16]);
      phase_m     = int'(cfg[cfg_index(A_DET_NOFM)][23:20]);
    endfunction

    function int window_value(int window_bits);
      int span;
      int depth;
      span  = 1 << (window_bits - 10);
      depth = running_sum_history.size();
      if (depth == 0) return 0;
      if (depth > span) return running_sum_history[depth-1] - running_sum_history[depth-1-span];
      return running_sum_history[depth-1];
    endfunction

    // Hysteresis and N-of-M; returns the new fault state
    function bit judge(ref bit history[$], input bit over, input bit calm, input int n, input int m,
                       input bit fault_now);
      int over_count;
      int calm_count;
      int depth;
      history.push_back(over);
      // calm is kept as the negated over only for the clear rule below
      while (history.size() > 16) void'(history.pop_front());
      depth = history.size();
      over_count = 0;
      for (int i = 0; i < m && i < depth; i++) over_count += history[depth-1-i];
      if (over_count >= n) return 1'b1;
      return fault_now;
    endfunction

    // Evaluate one slot boundary; measured is the clk_sys count of the slot, excluded as the spec
    // defines. The calm flags are kept per check in calm queues.
    bit fast_calm[$];
    bit slow_calm[$];
    bit phase_calm[$];

    function bit all_calm(ref bit calm_history[$], input int m);
      int depth;
      depth = calm_history.size();
      if (depth < m) return 1'b0;
      for (int i = 0; i < m; i++) if (!calm_history[depth-1-i]) return 1'b0;
      return 1'b1;
    endfunction

    function void evaluate(int measured, bit excluded, int slot_number);
      logic [31:0] accumulated;
      int          expected;
      accumulated = {16'h0, fraction} + det_expect;
      expected = int'(accumulated >> 16);
      fraction = accumulated[15:0];
      last_expected = expected;
      judge_deviation(excluded ? 0 : measured - expected, slot_number, 2);
    endfunction

    // Over-threshold flags of the last evaluation (fast, slow, phase)
    bit last_over[3];

    // Windows, phase sum and checks of one slot deviation; tolerance is the error of a window
    // value that marks an evaluation as marginal
    function void judge_deviation(int dev, int slot_number, int tolerance);
      int          sum;
      longint      t;
      bit          over;
      bit          calm;
      bit          previous[3];
      previous[0] = fast_fault;
      previous[1] = slow_fault;
      previous[2] = phase_fault;
      last_dev = dev;

      sum = (running_sum_history.size() == 0) ? 0 : running_sum_history[$];
      running_sum_history.push_back(sum + dev);
      while (running_sum_history.size() > 65) void'(running_sum_history.pop_front());

      t = phase_sum + (longint'(dev) <<< 8);
      if (t > leak) phase_sum = t - leak;
      else if (t < -leak) phase_sum = t + leak;
      else phase_sum = 0;

      fast_value = window_value(fast_window);
      slow_value = window_value(slow_window);

      check_margin(fast_value, fast_on, fast_off, tolerance);
      check_margin(slow_value, slow_on, slow_off, tolerance);

      over = abs_of(fast_value) > fast_on;
      last_over[0] = over;
      calm = abs_of(fast_value) < fast_off;
      fast_calm.push_back(calm);
      fast_fault = judge(fast_history, over, calm, fast_n, fast_m, fast_fault);
      if (all_calm(fast_calm, fast_m)) fast_fault = 1'b0;

      over = abs_of(slow_value) > slow_on;
      last_over[1] = over;
      calm = abs_of(slow_value) < slow_off;
      slow_calm.push_back(calm);
      slow_fault = judge(slow_history, over, calm, slow_n, slow_m, slow_fault);
      if (all_calm(slow_calm, slow_m)) slow_fault = 1'b0;

      over = labs_of(phase_sum) > (longint'(phase_on) <<< 8);
      last_over[2] = over;
      calm = labs_of(phase_sum) < (longint'(phase_off) <<< 8);
      phase_calm.push_back(calm);
      phase_fault = judge(phase_history, over, calm, phase_n, phase_m, phase_fault);
      if (all_calm(phase_calm, phase_m)) phase_fault = 1'b0;
      while (fast_calm.size() > 16) void'(fast_calm.pop_front());
      while (slow_calm.size() > 16) void'(slow_calm.pop_front());
      while (phase_calm.size() > 16) void'(phase_calm.pop_front());

      if (fast_fault && !previous[0]) begin
        confirmations[0]++;
        confirm_slot[0].push_back(slot_number);
      end
      if (slow_fault && !previous[1]) begin
        confirmations[1]++;
        confirm_slot[1].push_back(slot_number);
      end
      if (phase_fault && !previous[2]) begin
        confirmations[2]++;
        confirm_slot[2].push_back(slot_number);
      end
      slots_evaluated++;
    endfunction

    // Any over evaluation among the newest entries of a confirmation history. These histories
    // survive a load, so a set with a larger M still counts the overs of the set before it.
    function bit over_within(int depth);
      for (int i = 0; i < depth; i++) begin
        if (i < fast_history.size() && fast_history[fast_history.size()-1-i]) return 1'b1;
        if (i < slow_history.size() && slow_history[slow_history.size()-1-i]) return 1'b1;
        if (i < phase_history.size() && phase_history[phase_history.size()-1-i]) return 1'b1;
      end
      return 1'b0;
    endfunction

    function void check_margin(int value, int on_threshold, int off_threshold, int tolerance);
      int magnitude;
      magnitude = abs_of(value);
      if (magnitude >= on_threshold - tolerance && magnitude <= on_threshold + tolerance) marginal++;
      if (magnitude >= off_threshold - tolerance && magnitude <= off_threshold + tolerance)
        marginal++;
    endfunction

    static function int abs_of(int value);
      return (value < 0) ? -value : value;
    endfunction

    static function longint labs_of(longint value);
      return (value < 0) ? -value : value;
    endfunction
  endclass

  // One fault log entry
  typedef struct {
    logic [63:0] vector;
    longint      tick;
    logic [7:0]  sequence_number;
  } log_entry_t;

  // Register map, lock, commit and timebase operation rules
  class wtb_model;
    bit          en_fresh;
    bit          en_selftest;
    bit          en_lockstep;
    bit          en_net;

    // configuration sets
    logic [31:0] shadow[CFG_WORDS];
    logic [31:0] active[CFG_WORDS];
    logic [31:0] lkg[CFG_WORDS];

    // clk_sys registers
    bit          unlocked;
    bit          key1_seen;
    bit          lock_known;
    commit_status_e commit_status;
    bit          commit_pending;
    longint      commit_tick;
    longint      commit_boundary;
    bit          timeout_applied;
    bit          timeout_applied_known;
    logic [31:0] sys_fault;
    logic [31:0] sys_fault_known;
    logic [31:0] sys_irq_enable;
    logic [31:0] commit_timeout;
    logic [63:0] op_amount;
    logic [31:0] ref_timeout;
    bit          requested_secondary;
    bit          fresh_touched;

    // timebase operation, OP_STATUS fields and their timing
    bit          op_busy;
    bit          op_refused;
    bit          op_applied;
    bit          op_aborted;
    logic [1:0]  op_kind;
    logic [3:0]  op_known;
    realtime     op_apply_time;
    realtime     op_done_time;
    realtime     op_margin;
    // clk_sys stops that met the operation delay its apply observation and the slew end
    realtime     op_apply_delay;
    realtime     op_done_delay;

    // grace period and rollback, in clk_ref ticks
    bit          grace_running;
    longint      grace_start_tick;
    longint      grace_end_tick;
    bit          rollback_pending;
    longint      rollback_tick;
    longint      rollback_request_tick;
    longint      last_rollback_tick;
    bit          rollback_unknown;
    int          rollback_requests;
    int          rollbacks;
    int          lkg_updates;
    int          commit_loads;
    judgement_e  last_judgement;
    int          judgements;
    bit          last_rollback_met_commit;
    // +rollback_trace prints every commit, load and judgement of the grace period
    bit          trace;

    // Loads announced while clk_sys is stopped. Later loads wait for a slot boundary after
    // clk_sys has taken them and returned the generation.
    bit          sys_stopped;
    realtime     sys_stop_time;
    bit          load_untaken;
    longint      load_taken_tick;
    int          deferred_loads;
    load_wait_e  last_wait;
    // a rollback announced at the edge just before a clk_ref reset, which clk_sys may miss
    bit          rollback_at_reset;

    // Confirmations the model predicts, by the clk_ref tick of their status edge
    logic [63:0] confirm_due[longint];
    logic [63:0] confirmed_now;
    longint      confirmed_tick;
    // Faults the model does not predict, to which a rising reaction pin is attributed
    logic [63:0] told_causes;
    logic [3:0]  pins_before;
    int          unexplained_rises;
    int          ambiguous_rises;

    // clk_ref state as clk_sys sees it
    longint      tick;
    bit          ref_in_reset;
    bit          ref_stopped;
    // commit timeout: clk_sys counts the cycles in which clk_ref is declared lost or in reset
    bit          ref_declared;
    bit          timeout_counting;
    realtime     timeout_due;
    realtime     timeout_margin;
    // sticky clk_ref lost flag, read as STATUS bit 7 and SYS_FAULT bit 0, known when
    // sys_fault_known[SF_REF_LOST] is set
    bit          ref_lost;
    realtime     declaration_end_by;
    bit          sys_in_reset;
    logic [31:0] ref_scratch;
    logic [31:0] servo_trim;
    logic [3:0]  log_index;
    realtime     ref_unknown_until;

    // fault unit, external inputs only are predicted exactly
    logic [31:0] fault_in_level;
    logic [31:0] fault_in_sync[3];
    logic [63:0] fault_status;
    logic [63:0] fault_status_care;
    log_entry_t  log_entries[$];
    int          log_overflow;
    logic [7:0]  log_sequence;
    bit          log_exact;

    // values a write under an unknown lock may have changed
    bit          value_unknown[logic [11:0]];

    // Step and slew applied, for the checker
    longint      step_total_ns;
    // every accepted operation, for the output time model, and the ticks its apply tick may be
    int          op_serial;
    logic [1:0]  op_last_kind;
    longint      op_last_amount;
    longint      op_apply_first;
    longint      op_apply_last;

    wtb_det_model det;

    // Expected ref-window NET registers from NET_STATUS to VOTE_NET. Until the vote has been
    // enabled only the fields that stay zero in the off state are checked here; a network
    // model attached to the testbench takes over these words.
    logic [31:0] net_expect_data[9];
    logic [31:0] net_expect_care[9];
    bit          net_touched;
    bit          net_model_attached;
    // loads of the active set and W1C writes of FAULT_STATUS_LO, for the network model
    int          load_serial;
    int          fault_lo_clears;
    logic [31:0] fault_lo_last_clear;

    function new(bit fresh = 1'b1, bit selftest = 1'b1, bit lockstep = 1'b1, bit net = 1'b1);
      en_fresh = fresh;
      en_selftest = selftest;
      en_lockstep = lockstep;
      en_net = net;
      trace = $test$plusargs("rollback_trace");
      det = new();
      step_total_ns = 0;
      op_serial = 0;
      ref_in_reset = 1'b0;
      ref_stopped = 1'b0;
      ref_declared = 1'b0;
      ref_lost = 1'b0;
      declaration_end_by = 0;
      ref_unknown_until = 0;
      rollback_requests = 0;
      rollbacks = 0;
      lkg_updates = 0;
      commit_loads = 0;
      judgements = 0;
      unexplained_rises = 0;
      ambiguous_rises = 0;
      pins_before = 4'h0;
      told_causes = UNMODELLED_FAULTS;
      last_rollback_tick = -100;
      confirmed_tick = -1;
      confirmed_now = '0;
      sys_stopped = 1'b0;
      sys_stop_time = 0;
      deferred_loads = 0;
      rollback_at_reset = 1'b0;
      net_touched = 1'b0;
      net_model_attached = 1'b0;
      load_serial = 0;
      fault_lo_clears = 0;
      reset_sys();
      reset_ref();
      sys_in_reset = 1'b0;
    endfunction

    function void reset_cfg_sets();
      bit          mapped;
      logic [31:0] mask;
      logic [31:0] value;
      for (int i = 0; i < CFG_WORDS; i++) begin
        cfg_word_info(i, mapped, mask, value, en_fresh, en_net);
        // without the self-test its control word reads as zero and is not stored
        if (!en_selftest && i == cfg_index(A_SELFTEST_CTRL)) value = 32'h0;
        shadow[i] = value;
        active[i] = value;
        lkg[i]    = value;
      end
    endfunction

    function void reset_sys();
      reset_cfg_sets();
      unlocked = 1'b0;
      key1_seen = 1'b0;
      lock_known = 1'b1;
      commit_status = CS_OK;
      commit_pending = 1'b0;
      timeout_applied = 1'b0;
      timeout_applied_known = 1'b1;
      sys_fault = 32'h0;
      sys_fault_known = 32'hFFFF_FFFF;
      sys_irq_enable = SYS_IRQ_EN_RESET;
      commit_timeout = 32'h400;
      timeout_counting = 1'b0;
      op_amount = 64'h0;
      ref_timeout = 32'h40;
      op_busy = 1'b0;
      op_refused = 1'b0;
      op_applied = 1'b0;
      op_aborted = 1'b0;
      op_kind = 2'd0;
      op_known = 4'hF;
      op_apply_time = 0;
      op_done_time = 0;
      op_margin = 0;
      op_apply_delay = 0;
      op_done_delay = 0;
      requested_secondary = 1'b0;
      // clk_ref sees the reset and drops a running grace period with its request
      grace_running = 1'b0;
      rollback_pending = 1'b0;
      rollback_unknown = 1'b0;
      // the clk_ref lost flag lives in clk_sys
      ref_lost = 1'b0;
      // both load generations return to zero
      load_untaken = 1'b0;
      value_unknown.delete();
      det.load_config(active);
    endfunction

    function void reset_ref();
      tick = 0;
      ref_scratch = 32'h0;
      servo_trim = 32'h0;
      log_index = 4'h0;
      fault_in_sync[0] = 32'h0;
      fault_in_sync[1] = 32'h0;
      fault_in_sync[2] = 32'h0;
      fault_status = 64'h0;
      fault_status_care = 64'hFFFF_FFFF_0000_0000;
      log_entries.delete();
      log_overflow = 0;
      log_sequence = 8'h0;
      log_exact = 1'b0;
      confirm_due.delete();
      // clk_sys takes the zero generation of clk_ref without a load
      load_untaken = 1'b0;
      det.reset();
      det.load_config(active);
      net_touched = net_enabled();
      net_expect_default();
    endfunction

    function bit net_enabled();
      return en_net && active[cfg_index(A_NET_CTRL)][0];
    endfunction

    function void net_expect_default();
      if (net_model_attached) return;
      foreach (net_expect_data[i]) begin
        net_expect_data[i] = 32'h0;
        net_expect_care[i] = net_touched ? 32'h0 : 32'hFFFF_FFFF;
      end
      // the synchronized pins and the episodes of the detector and the band show in any state,
      // and primary blames are counted in any state
      net_expect_care[0] = net_touched ? 32'hFFC0_0000 : 32'hFFFF_00E3;
      net_expect_care[(A_VOTE_BLAMES - A_NET_STATUS) >> 2] = net_touched ? 32'h0 : 32'hFFFF_0000;
    endfunction

    // Register lookup
    function reg_info_t lookup(logic [11:0] address);
      reg_info_t info;
      logic [11:0] offset;
      bit mapped;
      logic [31:0] mask;
      logic [31:0] value;
      offset = {address[11:2], 2'b00};
      info.mapped = (address[1:0] == 2'b00);
      info.region = REG_SYS;
      info.access = ACC_RO;
      // every write is protected except LOCK, SYS_FAULT and HEARTBEAT
      info.protect = 1'b1;
      info.command = 1'b0;
      info.mask = 32'hFFFF_FFFF;
      info.reset_value = 32'h0;
      info.set_index = -1;
      if (!info.mapped) return info;
      case (offset)
        A_ID: info.reset_value = ID_VALUE;
        A_BUILD:
        info.reset_value = VERSION_VALUE | {12'h0, en_net, en_lockstep, en_selftest, en_fresh, 16'h0};
        A_LOCK: begin
          info.access  = ACC_RW;
          info.command = 1'b1;
          info.protect = 1'b0;
        end
        A_CTRL: begin
          info.access  = ACC_WO;
          info.command = 1'b1;
        end
        A_STATUS: ;
        A_SYS_FAULT: begin
          info.access  = ACC_W1C;
          info.command = 1'b1;
          info.protect = 1'b0;
          info.mask    = SYS_FAULT_MASK;
        end
        A_SYS_IRQ_EN: begin
          info.access = ACC_RW;
          info.mask = SYS_FAULT_MASK;
          info.reset_value = SYS_IRQ_EN_RESET;
        end
        A_COMMIT_TIMEOUT: begin
          info.access = ACC_RW;
          info.mask = 32'hFFFF;
          info.reset_value = 32'h400;
        end
        A_OP_AMOUNT_LO, A_OP_AMOUNT_HI: info.access = ACC_RW;
        A_OP_CTRL: begin
          info.access  = ACC_WO;
          info.command = 1'b1;
        end
        A_OP_STATUS, A_TIME_LO, A_TIME_MID, A_TIME_HI, A_OUT_STATUS: ;
        A_REF_TIMEOUT: begin
          info.access = ACC_RW;
          info.mask = 32'hFFFF;
          info.reset_value = 32'h40;
        end
        A_HEARTBEAT: begin
          info.access = ACC_WO;
          info.command = 1'b1;
          info.protect = 1'b0;
        end
        default: begin
          if (offset >= 12'h100 && offset <= 12'h8FC) begin
            logic [11:0] base;
            if (offset < 12'h400) begin
              info.region = REG_SHADOW;
              base = offset;
            end else if (offset < 12'h700) begin
              info.region = REG_ACTIVE;
              base = offset - ACTIVE_OFFSET;
            end else begin
              info.region = REG_LKG;
              base = offset - LKG_OFFSET;
            end
            if (base < 12'h100 || base > 12'h2FC) info.mapped = 1'b0;
            else begin
              info.set_index = cfg_index(base);
              cfg_word_info(info.set_index, mapped, mask, value, en_fresh, en_net);
              if (!en_selftest && info.set_index == cfg_index(A_SELFTEST_CTRL)) begin
                mask  = 32'h0;
                value = 32'h0;
              end
              info.mapped = mapped;
              info.mask = mask;
              info.reset_value = value;
              info.access = (info.region == REG_SHADOW) ? ACC_RW : ACC_RO;
            end
          end else if (offset >= REF_WINDOW_FIRST && offset <= REF_WINDOW_LAST) begin
            info.region = REG_REF;
            info.command = 1'b1;
            case (offset)
              A_FAULT_STATUS_LO, A_FAULT_STATUS_HI: info.access = ACC_W1C;
              A_LOG_INDEX: begin
                info.access = ACC_RW;
                info.mask   = 32'hF;
              end
              A_LOG_RETIRE: info.access = ACC_WO;
              A_SERVO_TRIM, A_REF_SCRATCH: info.access = ACC_RW;
              A_FAULT_LIVE_LO, A_FAULT_LIVE_HI, A_FAULT_REACT, A_LOG_STATUS, A_LOG_VEC_LO,
              A_LOG_VEC_HI, A_LOG_TIME_LO, A_LOG_TIME_HI, A_LOG_SEQ, A_DET_STATUS,
              A_DET_FAST_VAL, A_DET_SLOW_VAL, A_DET_PHASE_VAL, A_DET_SLOT_DEV, A_XC_OFFSET_LO,
              A_XC_OFFSET_HI, A_XC_STATUS, A_SERVO_STATUS, A_SERVO_TRIM_ACT,
              A_SELFTEST_STATUS, A_SEC_TIME_LO, A_SEC_TIME_MID, A_SEC_TIME_HI, A_NET_STATUS,
              A_NET_NR_FAST, A_NET_NR_SLOW, A_NET_NR_PHASE, A_NET_PN_FAST, A_NET_PN_SLOW,
              A_NET_PN_PHASE, A_VOTE_BLAMES, A_VOTE_NET:
              info.access = ACC_RO;
              default: info.mapped = 1'b0;
            endcase
          end else if (offset == A_FRESH_STATUS || (offset >= A_FRESH_LAST && offset <= A_FRESH_LAST + 12'h1C)) begin
            info.region = REG_FRESH;
          end else begin
            info.mapped = 1'b0;
          end
        end
      endcase
      return info;
    endfunction

    // Static validation of the shadow set in the order of the commit codes
    function commit_status_e validate(logic [31:0] cfg[CFG_WORDS]);
      logic [39:0] pri_inc;
      logic [39:0] sec_inc;
      logic [63:0] slew_product;
      int windows[2];
      int n, m;
      pri_inc = {cfg[cfg_index(A_PRI_INC_HI)][7:0], cfg[cfg_index(A_PRI_INC_LO)]};
      sec_inc = {cfg[cfg_index(A_SEC_INC_HI)][7:0], cfg[cfg_index(A_SEC_INC_LO)]};
      if (pri_inc < 40'h02_B000_0000 || pri_inc > 40'h02_E000_0000) return CS_BAD_INC;
      if (sec_inc < 40'h13_0000_0000 || sec_inc > 40'h15_0000_0000) return CS_BAD_INC;

      windows[0] = int'(cfg[cfg_index(A_DET_WIN)][4:0]);
      windows[1] = int'(cfg[cfg_index(A_DET_WIN)][12:8]);
      foreach (windows[i]) if (windows[i] < 10 || windows[i] > 16) return CS_BAD_WINDOW;
      if (cfg[cfg_index(A_DET_EXPECT)] < 32'h1770_0000 || cfg[cfg_index(A_DET_EXPECT)] > 32'h2328_0000)
        return CS_BAD_WINDOW;

      for (int i = 0; i < 3; i++) begin
        logic [31:0] word;
        word = cfg[cfg_index(A_DET_FAST_THR)+i];
        if (word[15:0] == 16'h0 || word[31:16] >= word[15:0]) return CS_BAD_THRESH;
        word = cfg[cfg_index(A_NET_FAST_THR)+i];
        if (en_net && word[31:16] >= word[15:0]) return CS_BAD_THRESH;
      end
      if (cfg[cfg_index(A_XC_BAND)] == 32'h0) return CS_BAD_THRESH;
      if (cfg[cfg_index(A_FO_CTRL)][15:0] == 16'h0) return CS_BAD_THRESH;
      if (cfg[cfg_index(A_GRACE)][15:0] == 16'h0) return CS_BAD_THRESH;
      if (cfg[cfg_index(A_ERR_OUT)][15:0] < 16'd2) return CS_BAD_THRESH;
      if (en_selftest && cfg[cfg_index(A_SELFTEST_CTRL)][16] &&
          cfg[cfg_index(A_SELFTEST_CTRL)][15:0] == 16'h0)
        return CS_BAD_THRESH;

      for (int i = 0; i < 4; i++) begin
        if (i < 3) begin
          n = int'(cfg[cfg_index(A_DET_NOFM)][8*i+:4]);
          m = int'(cfg[cfg_index(A_DET_NOFM)][8*i+4+:4]);
        end else begin
          n = int'(cfg[cfg_index(A_XC_NOFM)][3:0]);
          m = int'(cfg[cfg_index(A_XC_NOFM)][7:4]);
        end
        if (n == 0 || n > m || m > 8) return CS_BAD_NOFM;
      end

      slew_product = 64'(pri_inc) * 64'(cfg[cfg_index(A_SLEW_RATE)][10:0]);
      if (cfg[cfg_index(A_SLEW_RATE)][10:0] == 11'h0 || cfg[cfg_index(A_SLEW_RATE)][10:0] > 11'd1048 ||
          slew_product < 64'h10_0000)
        return CS_BAD_SLEW;
      if (cfg[cfg_index(A_LOST_REF)][4:0] < 5'd10 || cfg[cfg_index(A_LOST_REF)][4:0] > 5'd24)
        return CS_BAD_LOST;
      if (en_fresh) begin
        for (int c = 0; c < 8; c++) begin
          int base;
          base = cfg_index(A_FRESH) + 3 * c;
          if (cfg[base+2][0] && (cfg[base] >= cfg[base+1] || cfg[base+2][15:8] == 8'h0))
            return CS_BAD_FRESH;
        end
      end
      if (cfg[cfg_index(A_SERVO_CLAMP)] == 32'h0 || cfg[cfg_index(A_SERVO_CLAMP)] > 32'd85_899_345)
        return CS_BAD_SERVO;
      if (cfg[cfg_index(A_FAULT_CFG) + FAULT_BOTH_BAD][FAULT_CFG_FAILOVER]) return CS_BAD_REACT;
      return CS_OK;
    endfunction

    // Values for the timers and checker
    function logic [39:0] pri_inc();
      return {active[cfg_index(A_PRI_INC_HI)][7:0], active[cfg_index(A_PRI_INC_LO)]};
    endfunction

    function logic [39:0] sec_inc();
      return {active[cfg_index(A_SEC_INC_HI)][7:0], active[cfg_index(A_SEC_INC_LO)]};
    endfunction

    function logic [95:0] pri_slew_step();
      return slew_step_of(pri_inc(), active[cfg_index(A_SLEW_RATE)][10:0]);
    endfunction

    function logic [95:0] latency_lsb();
      return 96'(active[cfg_index(A_XC_LATENCY)]) << 16;
    endfunction

    function real band_ns();
      return real'(active[cfg_index(A_XC_BAND)]) / 65536.0;
    endfunction

    function logic [31:0] fault_cfg(int fault);
      return active[cfg_index(A_FAULT_CFG)+fault];
    endfunction

    function bit servo_gain_set();
      return active[cfg_index(A_SERVO_KP)][15:0] != 16'h0 || active[cfg_index(A_SERVO_KI)][15:0] != 16'h0;
    endfunction

    // Events from the testbench
    function void sys_reset_event();
      reset_sys();
      // clk_ref loads the reset set while it sees the reset
      load_serial++;
    endfunction

    function void ref_reset_event();
      bit rollback_announced;
      // clk_sys observes a tick 2 to 3 cycles after its edge, so a rollback announced at the last
      // edge may still load when the reset follows within that time. Its active set is known again
      // once the commit timeout has copied the shadow set over it.
      rollback_announced = rollback_pending && rollback_tick == tick;
      if (rollback_announced) begin
        note("rollback announced at the edge before the clk_ref reset");
        apply_rollback();
        rollback_at_reset = 1'b1;
        sys_fault_known[SF_ROLLBACK] = 1'b0;
      end
      reset_ref();
      ref_in_reset = 1'b1;
      grace_running = 1'b0;
      rollback_pending = 1'b0;
      // a pending commit loads at the first slot boundary after the reset
      if (commit_pending) commit_boundary = SLOT_TICKS;
      ref_unknown_until = $realtime + 200.0;
      timeout_condition();
      // An operation waiting for its apply tick is dropped and a running slew ends, so busy
      // clears either way. Whether the operation was applied or aborted depends on where the reset
      // met it.
      if (op_busy) begin
        op_busy = 1'b0;
        op_known = 4'h0;
      end
    endfunction

    function void ref_release_event();
      ref_in_reset = 1'b0;
      ref_unknown_until = $realtime + 200.0;
      timeout_condition();
    endfunction

    function void ref_state_unknown(realtime until_time);
      ref_unknown_until = until_time;
    endfunction

    // clk_ref stopped: clk_sys declares it lost within LOST_REF + 4 clk_sys cycles. A flag that
    // is clear rises at a moment the model does not know, and a set one stays set.
    function void ref_stop_event();
      ref_stopped = 1'b1;
      if (!ref_lost) sys_fault_known[SF_REF_LOST] = 1'b0;
    endfunction

    function void ref_declared_event();
      ref_declared = 1'b1;
      timeout_condition();
      set_lost_flag(1'b1, 1'b1);
    endfunction

    function void set_lost_flag(bit value, bit known);
      ref_lost = value;
      sys_fault[SF_REF_LOST] = value;
      sys_fault_known[SF_REF_LOST] = known;
    endfunction

    function bit lost_flag_known();
      return sys_fault_known[SF_REF_LOST] && $realtime >= ref_unknown_until;
    endfunction

    // The declaration wins over a clear in every cycle it lasts. It ends at the first observed
    // tick after the restart, which the model places no later than declaration_end_by.
    function void clear_lost_flag();
      if (ref_declared) return;
      if (ref_stopped || $realtime < declaration_end_by) sys_fault_known[SF_REF_LOST] = 1'b0;
      else set_lost_flag(1'b0, 1'b1);
    endfunction

    function logic [31:0] sys_fault_care();
      logic [31:0] care;
      care = ~SYS_FAULT_MASK | sys_fault_known;
      if (rollback_near()) care[SF_ROLLBACK] = 1'b0;
      if (timeout_near()) care[SF_TIMEOUT_APPLIED] = 1'b0;
      care[SF_REF_LOST] = lost_flag_known();
      return care;
    endfunction

    // sys_irq, not known while an enabled bit that is not known to be set is unknown
    function void sys_irq_expected(output bit value, output bit known);
      logic [31:0] enabled;
      logic [31:0] care;
      care = sys_fault_care();
      enabled = sys_irq_enable & SYS_FAULT_MASK;
      value = |(sys_fault & care & enabled);
      known = value || (enabled & ~care) == 32'h0;
    endfunction

    // clk_sys stopped and started again without a reset. It takes a load that it missed at the first
    // tick it observes, and clk_ref sees the returned generation about 3 clk_ref cycles later.
    function void sys_stop_event();
      update_op();
      sys_stopped = 1'b1;
      sys_stop_time = $realtime;
    endfunction

    function void sys_start_event();
      sys_stopped = 1'b0;
      if (load_untaken) load_taken_tick = tick + 5;
      op_restart();
    endfunction

    // A stopped clk_sys takes a skipped apply tick at the first tick it observes after the restart,
    // a few cycles later, and the primary counts no slew cycles while it stands still. Whatever was
    // still due when clk_sys stopped moves by the stop.
    function void op_restart();
      realtime delay;
      if (!op_busy) return;
      delay = $realtime - sys_stop_time + real'(OP_RESTART_CYCLES) * SYS_PERIOD_NS;
      if (sys_stop_time < op_apply_time + 5 * REF_PERIOD_NS + op_apply_delay) op_apply_delay += delay;
      if (sys_stop_time < op_done_time + op_margin + op_done_delay) op_done_delay += delay;
    endfunction

    // A load due at this boundary waits one slot, and a grace period whose end waits stays open
    function void defer_loads(longint boundary);
      if (grace_running && grace_end_tick == boundary) begin
        grace_end_tick += SLOT_TICKS;
        deferred_loads++;
        last_wait = WAIT_GRACE_END;
        note("end of the grace period waits for clk_sys");
      end
      if (rollback_pending && rollback_tick == boundary) begin
        rollback_tick += SLOT_TICKS;
        deferred_loads++;
        last_wait = WAIT_ROLLBACK;
        note("rollback waits for clk_sys");
      end
      if (commit_pending && commit_boundary == boundary) begin
        commit_boundary += SLOT_TICKS;
        deferred_loads++;
        last_wait = WAIT_COMMIT;
        note("commit load waits for clk_sys");
      end
    endfunction

    function void ref_start_event();
      ref_stopped = 1'b0;
      ref_declared = 1'b0;
      declaration_end_by = $realtime + REF_PERIOD_NS + 8 * SYS_PERIOD_NS;
      timeout_condition();
    endfunction

    // The count of the commit timeout starts when its condition begins and is dropped when it
    // ends. The margin covers the crossing of the condition and a clk_sys offset of 0.2%.
    function void timeout_condition();
      bit condition;
      condition = commit_pending && (ref_declared || ref_in_reset);
      // a condition that ends after the count has run out leaves the timeout applied
      if (!condition && timeout_counting) begin
        update_commit_timeout();
        if (timeout_near()) begin
          timeout_applied_known = 1'b0;
          sys_fault_known[SF_TIMEOUT_APPLIED] = 1'b0;
        end
      end
      if (condition && !timeout_counting) begin
        timeout_counting = 1'b1;
        timeout_due = $realtime + real'(commit_timeout) * SYS_PERIOD_NS;
        timeout_margin = 10.0 * SYS_PERIOD_NS + 0.002 * real'(commit_timeout) * SYS_PERIOD_NS;
      end
      if (!condition) timeout_counting = 1'b0;
    endfunction

    function void update_commit_timeout();
      if (timeout_counting && $realtime >= timeout_due + timeout_margin) begin
        timeout_counting = 1'b0;
        commit_timeout_event();
      end
    endfunction

    function bit timeout_near();
      return timeout_counting && $realtime >= timeout_due - timeout_margin;
    endfunction

    // The commit timeout copied the shadow set; the commit stays pending
    function void commit_timeout_event();
      active = shadow;
      timeout_applied = 1'b1;
      sys_fault[SF_TIMEOUT_APPLIED] = 1'b1;
      rollback_at_reset = 1'b0;
      note("commit timeout");
    endfunction

    // Called at every clk_ref rising edge outside the clk_ref reset, after the edge
    function void ref_edge(logic [31:0] fault_in_now);
      logic [63:0] live;
      logic [63:0] live_before;
      logic [63:0] rise;
      logic [63:0] enable;
      int          loads_before;
      tick++;
      if (load_untaken && !sys_stopped && tick - 1 >= load_taken_tick) load_untaken = 1'b0;
      if (load_untaken && (tick - 1) % SLOT_TICKS == 0) defer_loads(tick - 1);
      loads_before = lkg_updates + rollbacks + commit_loads;

      // Loads announced at the previous tick, which clk_sys has taken by now. A rollback that
      // meets the end of the grace period wins over the LKG update, and a grace period that ends
      // at the tick of a new commit load still updates the LKG set first, with the old set.
      if (grace_running && tick == grace_end_tick + 1) begin
        grace_running = 1'b0;
        if (!rollback_pending) begin
          lkg = active;
          lkg_updates++;
          note("LKG update");
        end
      end
      if (rollback_pending && tick == rollback_tick + 1) apply_rollback();
      if (commit_pending && tick == commit_boundary + 1) apply_commit();
      if (sys_stopped && lkg_updates + rollbacks + commit_loads != loads_before) load_untaken = 1'b1;

      live_before = {fault_in_sync[1], 32'h0};
      // two-stage synchronizer, the fault unit registers the edge one cycle later
      fault_in_sync[1] = fault_in_sync[0];
      fault_in_sync[0] = fault_in_now;
      live = {fault_in_sync[1], 32'h0};
      for (int f = 32; f < 64; f++) enable[f] = fault_cfg(f)[0];
      enable[31:0] = 32'h0;
      rise = live & ~live_before & enable;
      if (rise != 64'h0) begin
        fault_status |= rise;
        if (log_entries.size() < 16) begin
          log_entry_t entry;
          entry.vector = rise;
          entry.tick = tick;
          entry.sequence_number = log_sequence;
          log_sequence++;
          log_entries.push_back(entry);
        end else if (log_overflow < 255) log_overflow++;
        // the status bit is set at the second edge after the first sample
        schedule_confirmation(rise, tick + 1);
      end

      // Confirmations at this edge, judged by the set clk_ref used before it
      confirmed_now = '0;
      if (confirm_due.exists(tick)) begin
        for (int f = 0; f < 32; f++) if (!fault_cfg(f)[0]) confirm_due[tick][f] = 1'b0;
        confirmed_now = confirm_due[tick];
        confirmed_tick = tick;
        confirm_due.delete(tick);
        judge_confirmation(confirmed_now, tick);
      end
    endfunction

    function void note_judgement(judgement_e kind);
      last_judgement = kind;
      judgements++;
      note($sformatf("judged %s", kind.name()));
    endfunction

    function void note(string text);
      if (trace) $display("model: tick %0d: %s", tick, text);
    endfunction

    function void schedule_confirmation(logic [63:0] vector, longint at_tick);
      if (!confirm_due.exists(at_tick)) confirm_due[at_tick] = '0;
      confirm_due[at_tick] |= vector;
    endfunction

    // The detector model judged one slot at this tick; its new faults confirm at tick + 17
    function void evaluate_slot(int measured, bit excluded, int slot_number);
      int previous[3];
      logic [63:0] vector;
      for (int i = 0; i < 3; i++) previous[i] = det.confirmations[i];
      det.evaluate(measured, excluded, slot_number);
      vector = '0;
      for (int i = 0; i < 3; i++) if (det.confirmations[i] != previous[i]) vector[3+i] = 1'b1;
      if (vector != '0) begin
        schedule_confirmation(vector, tick + 17);
        note($sformatf("detector confirms %h at %0d, fast %0d (%0d/%0d), slow %0d (%0d/%0d), phase %0d (%0d/%0d)",
                       vector, tick + 17, det.fast_value, det.fast_on, det.fast_off, det.slow_value, det.slow_on,
                       det.slow_off, det.phase_sum >>> 8, det.phase_on, det.phase_off));
      end
    endfunction

    // Rule of the grace period: a sensitive confirmation after the load edge S and before the edge
    // of S + 1024 * G requests a rollback at the next slot boundary. A confirmation at the edge
    // of a boundary is in the first cycle of the new slot.
    function void judge_confirmation(logic [63:0] vector, longint at_tick);
      logic [63:0] sensitive_faults;
      longint slot_index;
      bit in_window;
      for (int f = 0; f < 64; f++) sensitive_faults[f] = vector[f] && fault_cfg(f)[CFG_SENSITIVE];
      if (vector == '0 || rollback_pending) return;
      // The commit announced at this edge loads only at the next one, so the load cycle is told
      // by the pending commit. Its confirmations are judged by the old set and request no
      // rollback, also where an earlier grace period is still running.
      if (commit_pending && at_tick == commit_boundary && !load_untaken) begin
        if (sensitive_faults != '0) note_judgement(JUDGE_LOAD_EDGE);
        return;
      end
      in_window = grace_running && at_tick > grace_start_tick && at_tick < grace_end_tick;
      if (!in_window) begin
        if (sensitive_faults != '0 && grace_end_tick > 0 && last_rollback_tick < grace_start_tick &&
            at_tick >= grace_end_tick && at_tick <= grace_end_tick + 4 * SLOT_TICKS)
          note_judgement(JUDGE_AFTER_GRACE);
        return;
      end
      note($sformatf("confirmation %h at %0d in the grace period %0d to %0d", vector, at_tick, grace_start_tick,
                     grace_end_tick));
      if (sensitive_faults == '0) begin
        note_judgement(JUDGE_NOT_SENSITIVE);
        return;
      end
      note_judgement((at_tick == grace_end_tick - 1) ? JUDGE_ROLLBACK_AT_END : JUDGE_ROLLBACK);
      slot_index = (at_tick - grace_start_tick) / SLOT_TICKS;
      rollback_pending = 1'b1;
      rollback_request_tick = at_tick;
      rollback_tick = grace_start_tick + longint'(SLOT_TICKS) * (slot_index + 1);
      rollback_requests++;
      // its input rises in the next cycle, so fault 9 confirms one edge later
      schedule_confirmation(64'h1 << FAULT_ROLLBACK, at_tick + 2);
      // a pending commit due at the same boundary loads one slot later
      if (commit_pending && commit_boundary <= rollback_tick)
        commit_boundary = rollback_tick + SLOT_TICKS;
    endfunction

    // Reaction pins after the previous clk_ref edge, sampled before this edge changes them. A rise
    // that no predicted confirmation explains is attributed to the faults of told_causes with that
    // reaction. Where these differ in sensitivity, the model cannot place a rollback.
    function void sample_pins(logic [3:0] pins);
      logic [3:0] rose;
      logic [63:0] candidates;
      logic [63:0] sensitive_faults;
      rose = pins & ~pins_before;
      pins_before = pins;
      if (rose == 4'h0 || tick == 0) return;
      if (confirmed_tick == tick && confirmed_now != '0) return;
      if (rollback_requests > 0 && tick >= rollback_request_tick + 1 &&
          tick <= rollback_request_tick + 3)
        return;
      candidates = '0;
      for (int f = 0; f < 64; f++) begin
        for (int p = 0; p < 4; p++)
          if (rose[p] && told_causes[f] && fault_cfg(f)[REACTION_BIT[p]]) candidates[f] = 1'b1;
      end
      note($sformatf("pins %b rose, candidates %h", rose, candidates));
      if (candidates == '0) begin
        unexplained_rises++;
        return;
      end
      for (int f = 0; f < 64; f++)
        sensitive_faults[f] = candidates[f] && fault_cfg(f)[CFG_SENSITIVE];
      if (sensitive_faults != '0 && sensitive_faults != candidates && grace_running &&
          !rollback_pending && tick > grace_start_tick && tick < grace_end_tick) begin
        ambiguous_rises++;
        rollback_unknown = 1'b1;
        return;
      end
      judge_confirmation(sensitive_faults, tick);
    endfunction

    // Both domains take a whole set at a load. A load that moves FO_CTRL.sel_secondary
    // requests that source.
    function void load_active(logic [31:0] words[CFG_WORDS]);
      bit select_before;
      select_before = active[cfg_index(A_FO_CTRL)][16];
      active = words;
      load_serial++;
      det.load_config(active);
      if (net_enabled() && !net_touched) begin
        net_touched = 1'b1;
        net_expect_default();
      end
      for (int c = 0; c < 8; c++)
        if (active[cfg_index(A_FRESH) + 3 * c + 2][0]) fresh_touched = 1'b1;
      if (active[cfg_index(A_FO_CTRL)][16] != select_before)
        requested_secondary = active[cfg_index(A_FO_CTRL)][16];
    endfunction

    function void apply_rollback();
      load_active(lkg);
      rollback_pending = 1'b0;
      grace_running = 1'b0;
      last_rollback_tick = rollback_tick;
      rollbacks++;
      sys_fault[SF_ROLLBACK] = 1'b1;
      sys_fault_known[SF_ROLLBACK] = 1'b1;
      last_rollback_met_commit = commit_pending;
      note($sformatf("rollback load of boundary %0d", rollback_tick));
      if (!commit_pending) commit_status = CS_ROLLED_BACK;
    endfunction

    function void apply_commit();
      longint grace_slots;
      load_active(shadow);
      commit_loads++;
      commit_pending = 1'b0;
      timeout_counting = 1'b0;
      commit_status = CS_OK;
      grace_running = 1'b1;
      rollback_unknown = 1'b0;
      grace_slots = longint'(active[cfg_index(A_GRACE)][15:0]);
      if (grace_slots == 0) grace_slots = 1;
      grace_start_tick = commit_boundary;
      grace_end_tick = commit_boundary + longint'(SLOT_TICKS) * grace_slots;
      note($sformatf("commit load of boundary %0d, grace period to %0d", commit_boundary, grace_end_tick));
    endfunction

    // Is a rollback load too close to be placed against a read
    function bit rollback_near();
      if (rollback_unknown || rollback_at_reset || load_pending_in_sys()) return 1'b1;
      if (rollback_pending && tick >= rollback_tick - 2) return 1'b1;
      return tick >= last_rollback_tick - 2 && tick <= last_rollback_tick + 2;
    endfunction

    // Is the commit boundary too close to the tick of the write to be predicted
    function bit commit_uncertain();
      return commit_pending && (tick >= commit_boundary - 2) && (tick <= commit_boundary + 2);
    endfunction

    // A transfer observed on the bus; returns what was expected of it and updates the state
    function apb_expect_t transfer(logic [11:0] address, bit write, logic [31:0] wdata,
                                   logic [3:0] strobe, logic [2:0] prot);
      apb_expect_t expect_out;
      reg_info_t   info;
      logic [11:0] offset;
      bit          ref_unknown;
      offset = {address[11:2], 2'b00};
      info = lookup(address);
      expect_out.error_known = 1'b1;
      expect_out.error = 1'b0;
      expect_out.data = 32'h0;
      expect_out.care = 32'hFFFF_FFFF;
      ref_unknown = ($realtime < ref_unknown_until);
      update_commit_timeout();

      if (write) begin
        bit lock_write;
        lock_write = (offset == A_LOCK) && info.mapped;
        expect_out.care = 32'h0;
        // an unprivileged write raises the access violation whatever else applies
        if (!prot[0] && !lock_write) begin
          expect_out.error = 1'b1;
          sys_fault[SF_ACCESS] = 1'b1;
          lock_after_write(lock_write, 1'b0, wdata);
          return expect_out;
        end
        if (!info.mapped) begin
          expect_out.error = 1'b1;
          lock_after_write(lock_write, 1'b0, wdata);
          return expect_out;
        end
        // a locked write raises it only where the register could be written
        if (info.protect && !unlocked) begin
          expect_out.error = 1'b1;
          if (info.access != ACC_RO) begin
            if (!lock_known) begin
              // the design may have been unlocked and taken the write
              expect_out.error_known = 1'b0;
              value_unknown[offset] = 1'b1;
              sys_fault_known[SF_ACCESS] = 1'b0;
            end else begin
              sys_fault[SF_ACCESS] = 1'b1;
            end
          end
          lock_after_write(lock_write, 1'b0, wdata);
          return expect_out;
        end
        if (info.access == ACC_RO) begin
          expect_out.error = 1'b1;
          lock_after_write(lock_write, 1'b0, wdata);
          return expect_out;
        end
        if (info.command && strobe != 4'hF) begin
          expect_out.error = 1'b1;
          lock_after_write(lock_write, 1'b0, wdata);
          return expect_out;
        end
        lock_after_write(lock_write, 1'b1, wdata);
        if (strobe == 4'hF && value_unknown.exists(offset)) value_unknown.delete(offset);
        case (info.region)
          REG_SHADOW: begin
            if (commit_pending) begin
              expect_out.error = 1'b1;
              if (commit_uncertain()) expect_out.error_known = 1'b0;
            end else begin
              shadow[info.set_index] = merge_bytes(shadow[info.set_index], wdata, strobe) & info.mask;
            end
          end
          REG_REF: begin
            if (ref_timeout <= 32'd1) begin
              ref_short_timeout(expect_out, ref_unknown || !sys_fault_known[SF_REF_LOST]);
            end else if (ref_in_reset || ref_lost) expect_out.error = 1'b1;
            else if (ref_unknown || !sys_fault_known[SF_REF_LOST] || ref_timeout < 32'd48) begin
              expect_out.error_known = 1'b0;
              sys_fault_known[SF_REF_TIMEOUT] = 1'b0;
            end
            if (!expect_out.error) begin
              case (offset)
                A_REF_SCRATCH: ref_scratch = wdata;
                A_SERVO_TRIM: servo_trim = wdata;
                A_LOG_INDEX: log_index = wdata[3:0];
                A_LOG_RETIRE: if (wdata[0] && log_entries.size() > 0) void'(log_entries.pop_front());
                A_FAULT_STATUS_HI: begin
                  // ignored while the input is still high
                  fault_status[63:32] &= ~(wdata & ~fault_in_sync[1]);
                end
                A_FAULT_STATUS_LO: begin
                  fault_status[31:0] &= ~wdata;
                  fault_lo_clears++;
                  fault_lo_last_clear = wdata;
                end
                default: ;
              endcase
            end
          end
          default: write_sys(offset, info, wdata, strobe, expect_out);
        endcase
        return expect_out;
      end

      // reads
      if (value_unknown.exists(offset)) begin
        expect_out.care = 32'h0;
        if (info.region == REG_REF) expect_out.error_known = 1'b0;
        return expect_out;
      end
      if (!info.mapped) begin
        expect_out.error = 1'b1;
        expect_out.care  = 32'h0;
        return expect_out;
      end
      case (info.region)
        REG_SHADOW: expect_out.data = shadow[info.set_index];
        REG_ACTIVE: begin
          expect_out.data = active[info.set_index];
          if (commit_uncertain() || near_grace_edge() || rollback_near() || timeout_near() ||
              load_pending_in_sys())
            expect_out.care = 32'h0;
        end
        REG_LKG: begin
          expect_out.data = lkg[info.set_index];
          if (near_grace_edge() || rollback_unknown || load_pending_in_sys()) expect_out.care = 32'h0;
        end
        REG_REF: read_ref(offset, expect_out, ref_unknown);
        REG_FRESH: begin
          // no channel has been enabled, so the status words hold their reset value
          expect_out.data = 32'h0;
          if (en_fresh && fresh_touched) expect_out.care = 32'h0;
        end
        default: read_sys(offset, info, expect_out);
      endcase
      return expect_out;
    endfunction

    // clk_sys has restarted but may not have taken the load it missed
    function bit load_pending_in_sys();
      return load_untaken && !sys_stopped;
    endfunction

    function bit near_grace_edge();
      return grace_running && tick >= grace_end_tick - 2 && tick <= grace_end_tick + 2;
    endfunction

    function void lock_after_write(bit lock_write, bit accepted, logic [31:0] wdata);
      // the effect of an erroring LOCK write on an open sequence is not stated
      if (lock_write && !accepted && (unlocked || key1_seen || !lock_known)) begin
        lock_known = 1'b0;
        key1_seen = 1'b0;
        unlocked = 1'b0;
        return;
      end
      if (lock_write && accepted) begin
        if (wdata == UNLOCK_KEY1) begin
          key1_seen = 1'b1;
          unlocked  = 1'b0;
          lock_known = 1'b1;
        end else if (wdata == UNLOCK_KEY2 && key1_seen) begin
          key1_seen = 1'b0;
          unlocked  = 1'b1;
          lock_known = 1'b1;
        end else begin
          key1_seen = 1'b0;
          unlocked  = 1'b0;
          lock_known = 1'b1;
        end
      end else begin
        if (key1_seen) begin
          key1_seen = 1'b0;
          unlocked  = 1'b0;
        end
      end
    endfunction

    function void write_sys(logic [11:0] offset, reg_info_t info, logic [31:0] wdata,
                            logic [3:0] strobe, ref apb_expect_t expect_out);
      case (offset)
        A_CTRL: begin
          if (wdata[CTRL_SWITCH_SECONDARY] && wdata[CTRL_SWITCH_PRIMARY]) begin
            expect_out.error = 1'b1;
          end else begin
            if (wdata[CTRL_COMMIT]) commit_event(expect_out);
            // a switch written with a refused commit does not take effect
            if (!expect_out.error || !expect_out.error_known) begin
              if (wdata[CTRL_SWITCH_SECONDARY]) requested_secondary = 1'b1;
              if (wdata[CTRL_SWITCH_PRIMARY]) requested_secondary = 1'b0;
            end
          end
        end
        A_SYS_FAULT: begin
          for (int b = 0; b < 8; b++) begin
            if (!wdata[b]) continue;
            if (b == SF_REF_LOST) begin
              clear_lost_flag();
              continue;
            end
            sys_fault[b] = 1'b0;
            sys_fault_known[b] = 1'b1;
          end
          if (rollback_near()) sys_fault_known[SF_ROLLBACK] = 1'b0;
        end
        A_SYS_IRQ_EN: sys_irq_enable = merge_bytes(sys_irq_enable, wdata, strobe) & SYS_FAULT_MASK;
        A_COMMIT_TIMEOUT: commit_timeout = merge_bytes(commit_timeout, wdata, strobe) & 32'hFFFF;
        A_REF_TIMEOUT: ref_timeout = merge_bytes(ref_timeout, wdata, strobe) & 32'hFFFF;
        A_OP_AMOUNT_LO: op_amount[31:0] = merge_bytes(op_amount[31:0], wdata, strobe);
        A_OP_AMOUNT_HI: op_amount[63:32] = merge_bytes(op_amount[63:32], wdata, strobe);
        A_OP_CTRL: op_event(wdata[1:0], expect_out);
        default: ;
      endcase
    endfunction

    function void commit_event(ref apb_expect_t expect_out);
      commit_status_e code;
      if (commit_pending) begin
        expect_out.error = 1'b1;
        commit_status = CS_BUSY;
        sys_fault[SF_COMMIT_REFUSED] = 1'b1;
        if (commit_uncertain()) begin
          // the pending commit may have loaded just before, so this one may be accepted
          expect_out.error_known = 1'b0;
          lock_known = 1'b0;
          sys_fault_known[SF_COMMIT_REFUSED] = 1'b0;
        end
        return;
      end
      code = validate(shadow);
      if (code != CS_OK) begin
        expect_out.error = 1'b1;
        commit_status = code;
        sys_fault[SF_COMMIT_REFUSED] = 1'b1;
        return;
      end
      commit_status = CS_PENDING;
      commit_pending = 1'b1;
      // STATUS bit 5 describes the last commit, so a new one clears it
      timeout_applied = 1'b0;
      commit_tick = tick;
      // clk_ref sees the toggle two or three ticks later
      commit_boundary = ((tick + 3) / SLOT_TICKS + 1) * SLOT_TICKS;
      if (rollback_pending && commit_boundary <= rollback_tick)
        commit_boundary = rollback_tick + SLOT_TICKS;
      note($sformatf("commit accepted, loads at %0d", commit_boundary));
      timeout_condition();
      unlocked = 1'b0;
      key1_seen = 1'b0;
    endfunction

    function void op_event(logic [1:0] kind, ref apb_expect_t expect_out);
      longint amount;
      bit value_error;
      amount = longint'(op_amount);
      if (kind == 2'd0) return;
      update_op();
      value_error = (kind == 2'd3) || (kind == OP_KIND_STEP && amount < 0) ||
          (kind == OP_KIND_SLEW && (amount > 64'sh8000_0000 || amount < -64'sh8000_0000));
      if (value_error || ref_in_reset) begin
        expect_out.error = 1'b1;
        if (!value_error && $realtime < ref_unknown_until) expect_out.error_known = 1'b0;
        op_refused = 1'b1;
        if (kind == OP_KIND_STEP) sys_fault[SF_STEP_REFUSED] = 1'b1;
        return;
      end
      if (op_busy) begin
        expect_out.error = 1'b1;
        if (op_near_done() || op_known[OP_BUSY] == 1'b0) begin
          expect_out.error_known = 1'b0;
          op_known = 4'h0;
        end
        return;
      end
      op_busy = 1'b1;
      op_refused = 1'b0;
      op_applied = 1'b0;
      op_aborted = 1'b0;
      op_kind = kind;
      op_known = 4'hF;
      op_serial++;
      op_last_kind = kind;
      op_last_amount = amount;
      // clk_ref sees the request within 2 ticks and applies it 2 ticks later
      op_apply_time = $realtime + 5 * REF_PERIOD_NS;
      // By tick, clk_ref sees the request at its second edge after the write, or its third when
      // the write meets an edge, and the tick count can be read one edge late. A request written
      // while clk_ref stands still is seen at the second edge after the restart.
      op_apply_first = tick + (ref_stopped ? 4 : 3);
      op_apply_last = tick + (ref_stopped ? 4 : 5);
      op_apply_delay = 0;
      op_done_delay = 0;
      if (kind == OP_KIND_STEP) begin
        op_done_time = op_apply_time;
        op_margin = 5 * REF_PERIOD_NS;
        step_total_ns += amount;
      end else begin
        longint unsigned magnitude;
        longint unsigned cycles;
        logic [95:0] step;
        magnitude = (amount < 0) ? longint'(-amount) : longint'(amount);
        step = pri_slew_step();
        cycles = ((magnitude << 32) + longint'(step) - 1) / longint'(step);
        op_done_time = op_apply_time + real'(cycles + 1) * SYS_PERIOD_NS;
        op_margin = 300.0;
        step_total_ns += amount;
      end
      if (ref_stopped || ref_lost) op_known = 4'h0;
    endfunction

    function bit op_near_apply();
      return op_busy && $realtime > op_apply_time - 5 * REF_PERIOD_NS &&
          $realtime < op_apply_time + 5 * REF_PERIOD_NS + op_apply_delay;
    endfunction

    function bit op_near_done();
      return op_busy && $realtime > op_done_time - op_margin && $realtime < op_done_time + op_margin + op_done_delay;
    endfunction

    function void update_op();
      if (op_busy && $realtime >= op_apply_time + 5 * REF_PERIOD_NS + op_apply_delay) op_applied = 1'b1;
      if (op_busy && $realtime >= op_done_time + op_margin + op_done_delay) op_busy = 1'b0;
    endfunction

    function void read_sys(logic [11:0] offset, reg_info_t info, ref apb_expect_t expect_out);
      case (offset)
        A_ID, A_BUILD: expect_out.data = info.reset_value;
        A_LOCK: begin
          expect_out.data = {30'h0, key1_seen, unlocked};
          if (!lock_known) expect_out.care = 32'h0;
        end
        A_CTRL, A_OP_CTRL, A_HEARTBEAT: expect_out.data = 32'h0;
        A_STATUS: begin
          expect_out.data = {23'h0, unlocked, ref_lost, ref_in_reset, timeout_applied, commit_pending,
                             4'(commit_status)};
          expect_out.care = 32'hFFFF_FE1F;
          // clk_ref state is known only away from its transitions
          if ($realtime >= ref_unknown_until && !(ref_stopped && !ref_lost))
            expect_out.care[STATUS_REF_RESET] = 1'b1;
          expect_out.care[STATUS_REF_LOST] = lost_flag_known();
          if (timeout_applied_known && !timeout_near()) expect_out.care |= 32'h020;
          if (commit_uncertain() || load_pending_in_sys()) expect_out.care &= ~32'h1F;
          if (rollback_near()) expect_out.care &= ~32'h0F;
          if (lock_known) expect_out.care |= 32'h100;
        end
        A_SYS_FAULT: begin
          expect_out.data = sys_fault & SYS_FAULT_MASK;
          expect_out.care = sys_fault_care();
        end
        A_SYS_IRQ_EN: expect_out.data = sys_irq_enable;
        A_COMMIT_TIMEOUT: expect_out.data = commit_timeout;
        A_REF_TIMEOUT: expect_out.data = ref_timeout;
        A_OP_AMOUNT_LO: expect_out.data = op_amount[31:0];
        A_OP_AMOUNT_HI: expect_out.data = op_amount[63:32];
        A_OP_STATUS: begin
          update_op();
          expect_out.data = {26'h0, op_kind, op_aborted, op_applied, op_refused, op_busy};
          expect_out.care = {26'h3FF_FFFF, op_known[OP_BUSY] ? 2'b11 : 2'b00, op_known[OP_ABORTED],
                             op_known[OP_APPLIED], op_known[OP_REFUSED], op_known[OP_BUSY]};
          if (op_near_apply()) expect_out.care[OP_APPLIED] = 1'b0;
          if (op_near_done() || (op_kind == OP_KIND_STEP && op_near_apply()))
            expect_out.care[OP_BUSY] = 1'b0;
        end
        A_TIME_LO, A_TIME_MID, A_TIME_HI: expect_out.care = 32'h0;
        // tb_status and tb_valid are compared with the pins by the tests
        A_OUT_STATUS: expect_out.care = 32'hFFFF_FEC0;
        default: ;
      endcase
    endfunction

    // A REF_TIMEOUT of 0 or 1 ends a ref-window access with PSLVERR after one wait state, and no
    // request reaches clk_ref. A clk_ref reset or the lost flag ends it at once without bit 6.
    function void ref_short_timeout(ref apb_expect_t expect_out, input bit ref_unknown);
      expect_out.error = 1'b1;
      if (ref_unknown || (ref_stopped && !ref_lost)) sys_fault_known[SF_REF_TIMEOUT] = 1'b0;
      else if (!ref_in_reset && !ref_lost) sys_fault[SF_REF_TIMEOUT] = 1'b1;
    endfunction

    function void read_ref(logic [11:0] offset, ref apb_expect_t expect_out, input bit ref_unknown);
      expect_out.care = 32'h0;
      if (ref_timeout <= 32'd1) begin
        ref_short_timeout(expect_out, ref_unknown);
        expect_out.data = 32'h0;
        expect_out.care = 32'hFFFF_FFFF;
        return;
      end
      if (ref_timeout < 32'd48) ref_unknown = 1'b1;
      if (!sys_fault_known[SF_REF_LOST]) ref_unknown = 1'b1;
      if (ref_in_reset || ref_lost) begin
        expect_out.error = 1'b1;
        expect_out.care = 32'hFFFF_FFFF;
        expect_out.data = 32'h0;
        if (ref_unknown) begin
          expect_out.error_known = 1'b0;
          expect_out.care = 32'h0;
        end
        return;
      end
      if (ref_unknown) begin
        expect_out.error_known = 1'b0;
        sys_fault_known[SF_REF_TIMEOUT] = 1'b0;
        return;
      end
      case (offset)
        A_REF_SCRATCH: begin
          expect_out.data = ref_scratch;
          expect_out.care = 32'hFFFF_FFFF;
        end
        A_SERVO_TRIM: begin
          expect_out.data = servo_trim;
          expect_out.care = 32'hFFFF_FFFF;
        end
        A_LOG_INDEX: begin
          expect_out.data = {28'h0, log_index};
          expect_out.care = 32'hFFFF_FFFF;
        end
        A_LOG_RETIRE: begin
          expect_out.data = 32'h0;
          expect_out.care = 32'hFFFF_FFFF;
        end
        A_FAULT_STATUS_HI: begin
          expect_out.data = fault_status[63:32];
          expect_out.care = fault_status_care[63:32];
        end
        A_SERVO_STATUS: begin
          // bit 2: a gain is non-zero, in the set clk_ref uses
          expect_out.data = {29'h0, servo_gain_set(), 2'b00};
          expect_out.care = 32'hFFFF_FF80;
          if (!commit_uncertain() && !rollback_near()) expect_out.care[2] = 1'b1;
        end
        A_SELFTEST_STATUS: begin
          expect_out.data = 32'h0;
          expect_out.care = en_selftest ? 32'hFFFC_0000 : 32'hFFFF_FFFF;
        end
        A_NET_STATUS, A_NET_NR_FAST, A_NET_NR_SLOW, A_NET_NR_PHASE, A_NET_PN_FAST, A_NET_PN_SLOW,
        A_NET_PN_PHASE, A_VOTE_BLAMES, A_VOTE_NET: begin
          expect_out.data = en_net ? net_expect_data[(offset - A_NET_STATUS) >> 2] : 32'h0;
          expect_out.care = en_net ? net_expect_care[(offset - A_NET_STATUS) >> 2] : 32'hFFFF_FFFF;
        end
        default: begin
          // reserved bits of the status words read as zero
          case (offset)
            A_DET_STATUS, A_XC_STATUS, A_LOG_SEQ: expect_out.care = 32'hFFFF_FF00;
            A_FAULT_REACT: expect_out.care = 32'hFFFF_FFE0;
            A_LOG_STATUS: expect_out.care = 32'hFF00_00E0;
            default: ;
          endcase
        end
      endcase
    endfunction
  endclass

endpackage
