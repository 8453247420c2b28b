// Functional coverage of the top-level testbench
package wtb_top_cov_pkg;
  import wtb_model_pkg::*;
  import wtb_model_net_pkg::*;

  // Register groups
  localparam int GROUP_SYS = 0;
  localparam int GROUP_SHADOW = 1;
  localparam int GROUP_SET_COPY = 2;
  localparam int GROUP_REF = 3;
  localparam int GROUP_FRESH = 4;
  localparam int GROUP_UNMAPPED = 5;

  // PSLVERR causes
  localparam int CAUSE_UNMAPPED = 0;
  localparam int CAUSE_UNPRIVILEGED = 1;
  localparam int CAUSE_READ_ONLY = 2;
  localparam int CAUSE_LOCKED = 3;
  localparam int CAUSE_PARTIAL_STROBE = 4;
  localparam int CAUSE_SHADOW_PENDING = 5;
  localparam int CAUSE_COMMIT_REFUSED = 6;
  localparam int CAUSE_COMMIT_BUSY = 7;
  localparam int CAUSE_BOTH_SWITCHES = 8;
  localparam int CAUSE_OP_VALUE = 9;
  localparam int CAUSE_OP_REF_RESET = 10;
  localparam int CAUSE_OP_BUSY = 11;
  localparam int CAUSE_REF_DOWN = 12;
  localparam int CAUSE_REF_TIMEOUT = 13;
  localparam int CAUSE_REF_ANSWER = 14;
  localparam int CAUSE_UNEXPLAINED = 15;

  // Output source states, as far as tb_status shows them
  localparam int SOURCE_PRIMARY = 0;
  localparam int SOURCE_DECAYING = 1;
  localparam int SOURCE_HOLDOVER = 2;
  localparam int SOURCE_LOCKOUT = 3;
  localparam int SOURCE_READY = 4;
  localparam int SOURCE_BOTH_BAD = 5;

  // Reasons of a source change
  localparam int MOVE_BY_FAULT = 0;
  localparam int MOVE_BY_MANUAL = 1;
  localparam int MOVE_FAILBACK = 2;
  localparam int MOVE_BOTH_BAD = 3;
  localparam int MOVE_BOTH_BAD_ENDS = 4;

  // Clock and reset events
  localparam int CLOCK_REF_STALL = 0;
  localparam int CLOCK_SYS_STALL = 1;
  localparam int CLOCK_SYS_RESET = 2;
  localparam int CLOCK_REF_RESET = 3;
  localparam int CLOCK_BOTH_RESET = 4;

  // Timebase operation outcomes
  localparam int OP_ACCEPTED = 0;
  localparam int OP_REFUSED_VALUE = 1;
  localparam int OP_REFUSED_RESET = 2;
  localparam int OP_REJECTED_BUSY = 3;
  localparam int OP_NO_ACTION = 4;

  // Pin reactions
  localparam int REACT_IRQ = 0;
  localparam int REACT_NMI = 1;
  localparam int REACT_RESET_REQ = 2;
  localparam int REACT_SAFE_STATE = 3;
  localparam int REACT_ERROR_FROZEN = 4;
  localparam int REACT_ERROR_TOGGLE = 5;

  // Detector checks and slot levels
  localparam int LEVEL_CALM = 0;
  localparam int LEVEL_BETWEEN = 1;
  localparam int LEVEL_OVER = 2;

  localparam int CHANGE_NONE = 0;
  localparam int CHANGE_SET = 1;
  localparam int CHANGE_CLEARED = 2;

  // Vote: blame outcomes, events a blame is held through, entries to qualify, network events
  localparam int BLAME_ON_PRIMARY = 0;
  localparam int BLAME_ON_REFERENCE = 1;

  localparam int HOLD_EXCLUSION = 0;
  localparam int HOLD_DISABLE = 1;
  localparam int HOLD_NET_RESET = 2;
  localparam int HOLD_REF_RESET = 3;
  localparam int HOLD_SYS_RESET = 4;
  localparam int HOLD_EVENTS = 5;

  localparam int ENTRY_ENABLE = 0;
  localparam int ENTRY_EVENT_ADMITTED = 1;
  localparam int ENTRY_EVENT_QUALIFY = 2;
  localparam int ENTRY_REARM = 3;
  localparam int ENTRY_VALID_CYCLE = 4;

  localparam int DISTRUST_REFUSED = 0;
  localparam int DISTRUST_FAULT_13 = 1;
  localparam int DISTRUST_FAILBACK_HOLDOVER = 2;
  localparam int DISTRUST_FAILBACK_LOCKOUT = 3;

  // A clk_ref gap this long, seen from clk_sys, counts as a stall
  localparam real REF_STALL_NS = 200.0;
  localparam real SYS_STALL_NS = 100.0;

  class top_coverage;
    wtb_model model;

    // state taken before a transfer is given to the model
    int          group;
    int          cause;
    bit          key1_before;
    bit          pending_before;
    bit          op_busy_before;
    logic [1:0]  op_kind_before;
    bit          merging_partial;
    bit          interrupted_unlock;
    int          setup_after_sys_reset;
    int          setup_after_ref_reset;
    logic [31:0] log_vector_low;

    // pin history
    int          source_state = SOURCE_PRIMARY;
    bit          decaying = 1'b0;
    logic [95:0] previous_time = '0;
    bit          previous_irq = 1'b0;
    bit          previous_nmi = 1'b0;
    bit          previous_reset_req = 1'b0;
    bit          previous_safe = 1'b0;
    bit          previous_error_out = 1'b0;
    int          edges_since_toggle = 0;
    bit          error_frozen = 1'b0;
    realtime     last_ref_edge = 0.0;
    realtime     last_sys_edge = 0.0;
    bit          ref_stall_seen = 1'b0;
    int          sys_edges_since_release = 0;
    int          ref_edges_since_release = 0;
    int          sys_edges_at_setup = -1;
    int          ref_edges_at_setup = -1;

    // model history between clk_ref edges
    bit          commit_pending_before_edge;
    bit          grace_before_edge;
    longint      grace_end_before_edge;
    int          judgements_before_edge;
    int          rollbacks_before_edge;
    int          lkg_updates_before_edge;
    int          deferred_before_edge;
    int          log_size_before_edge;
    int          fast_window_last = -1;
    int          slow_window_last = -1;
    bit          fault_before[3];

    // vote: model state and what the ref window and the pins last showed
    wtb_net_model net;
    admission_e  net_state_last = ADM_OFF;
    bit          net_restart_held_last = 1'b0;
    bit          net_reset_pin_last = 1'b0;
    int          net_resyncs_last = 0;
    int          net_loads_last = 0;
    bit          net_episode_last[3] = '{1'b0, 1'b0, 1'b0};
    bit          reference_blame_seen = 1'b0;
    bit          primary_blame_seen = 1'b0;
    // blames known when a hold event came, still to be seen again after it
    bit          hold_reference[HOLD_EVENTS];
    bit          hold_primary[HOLD_EVENTS];
    int          select_moves = 0;
    int          hold_select_moves[HOLD_EVENTS];
    bit          refused_now = 1'b0;
    bit          net_started = 1'b0;

    // APB transfers. The simulator takes no ignore_bins in a cross, so the unreachable crosses
    // here and in cg_clock are listed with their reasons in cov_exclusions.tsv.
    covergroup cg_transfer with function sample (bit write, int group, bit error, int waits);
      cp_direction : coverpoint write {bins read = {0}; bins write = {1};}
      cp_group : coverpoint group {
        bins sys = {GROUP_SYS};
        bins shadow = {GROUP_SHADOW};
        bins set_copy = {GROUP_SET_COPY};
        bins ref_window = {GROUP_REF};
        bins fresh = {GROUP_FRESH};
        bins unmapped = {GROUP_UNMAPPED};
      }
      cp_response : coverpoint error {bins okay = {0}; bins slverr = {1};}
      cp_waits : coverpoint waits {bins zero = {0}; bins one = {1}; bins more = {[2 : $]};}
      x_transfer : cross cp_direction, cp_group, cp_response, cp_waits;
    endgroup

    covergroup cg_access with function sample (bit write, bit privileged, bit merging_partial,
                                               bit interrupted_unlock, int sys_edge, int ref_edge);
      cp_privilege : coverpoint privileged {bins unprivileged = {0}; bins privileged = {1};}
      cp_direction : coverpoint write {bins read = {0}; bins write = {1};}
      x_privilege : cross cp_direction, cp_privilege;
      cp_merging_partial : coverpoint merging_partial {bins partial = {1};}
      cp_interrupted_unlock : coverpoint interrupted_unlock {bins interrupted = {1};}
      // setup phase sampled at this clk_sys edge after rst_sys_n rose
      cp_after_sys_reset : coverpoint sys_edge {
        bins held_in_reset = {[1 : 2]};
        bins first_cycle = {3};
      }
      // ref-window setup phase within a few clk_ref edges of rst_ref_n rising
      cp_after_ref_reset : coverpoint ref_edge {bins early = {[0 : 8]};}
    endgroup

    covergroup cg_slverr with function sample (int cause);
      cp_cause : coverpoint cause {
        bins unmapped = {CAUSE_UNMAPPED};
        bins unprivileged = {CAUSE_UNPRIVILEGED};
        bins read_only = {CAUSE_READ_ONLY};
        bins locked = {CAUSE_LOCKED};
        bins partial_strobe = {CAUSE_PARTIAL_STROBE};
        bins shadow_pending = {CAUSE_SHADOW_PENDING};
        bins commit_refused = {CAUSE_COMMIT_REFUSED};
        bins commit_busy = {CAUSE_COMMIT_BUSY};
        bins both_switches = {CAUSE_BOTH_SWITCHES};
        bins op_value = {CAUSE_OP_VALUE};
        bins op_ref_reset = {CAUSE_OP_REF_RESET};
        bins op_busy = {CAUSE_OP_BUSY};
        bins ref_down = {CAUSE_REF_DOWN};
        bins ref_timeout = {CAUSE_REF_TIMEOUT};
        bins ref_answer = {CAUSE_REF_ANSWER};
      }
    endgroup

    // Commit codes written by a commit, read back from STATUS, and the events around loads
    covergroup cg_commit_write with function sample (int code);
      cp_code : coverpoint code {
        bins accepted = {CS_PENDING};
        bins bad_inc = {CS_BAD_INC};
        bins bad_window = {CS_BAD_WINDOW};
        bins bad_thresh = {CS_BAD_THRESH};
        bins bad_nofm = {CS_BAD_NOFM};
        bins bad_slew = {CS_BAD_SLEW};
        bins bad_lost = {CS_BAD_LOST};
        bins bad_fresh = {CS_BAD_FRESH};
        bins bad_servo = {CS_BAD_SERVO};
        bins busy = {CS_BUSY};
      }
    endgroup

    covergroup cg_commit_status with function sample (int code, bit timeout_applied, bit rollback);
      cp_code : coverpoint code {
        bins ok = {CS_OK};
        bins pending = {CS_PENDING};
        bins bad_inc = {CS_BAD_INC};
        bins bad_window = {CS_BAD_WINDOW};
        bins bad_thresh = {CS_BAD_THRESH};
        bins bad_nofm = {CS_BAD_NOFM};
        bins bad_slew = {CS_BAD_SLEW};
        bins bad_lost = {CS_BAD_LOST};
        bins bad_fresh = {CS_BAD_FRESH};
        bins bad_servo = {CS_BAD_SERVO};
        bins busy = {CS_BUSY};
        bins rolled_back = {CS_ROLLED_BACK};
      }
      cp_timeout_applied : coverpoint timeout_applied {bins applied = {1};}
      cp_rollback : coverpoint rollback {bins rolled_back = {1};}
    endgroup

    covergroup cg_commit_load with function sample (bit load, bit lkg_update, bit confirmation,
                                                    bit grace_end_with_load);
      cp_load : coverpoint load {bins load = {1};}
      cp_lkg_update : coverpoint lkg_update {bins update = {1};}
      cp_confirmation : coverpoint confirmation {bins none = {0}; bins same_edge = {1};}
      x_load_confirmation : cross cp_load, cp_confirmation;
      cp_grace_end_with_load : coverpoint grace_end_with_load {bins same_tick = {1};}
    endgroup

    // Sensitive confirmations against the grace period: a rollback within it (in its last cycle
    // too), one in the load edge, one just after it, and a fault that is not sensitive within it
    covergroup cg_rollback with function sample (judgement_e kind, int slot, bit met_commit);
      cp_kind : coverpoint kind {
        bins load_edge = {JUDGE_LOAD_EDGE};
        bins rollback = {JUDGE_ROLLBACK};
        bins rollback_at_end = {JUDGE_ROLLBACK_AT_END};
        bins after_grace = {JUDGE_AFTER_GRACE};
        bins not_sensitive = {JUDGE_NOT_SENSITIVE};
      }
      cp_slot : coverpoint slot iff (kind == JUDGE_ROLLBACK) {
        bins first = {0};
        bins later = {[1 : $]};
      }
      cp_met_commit : coverpoint met_commit iff (kind == JUDGE_ROLLBACK || kind == JUDGE_ROLLBACK_AT_END) {
        bins pending_commit = {1};
      }
    endgroup

    // Loads that waited a slot because clk_sys had not taken the previous one
    covergroup cg_load_wait with function sample (load_wait_e kind);
      cp_kind : coverpoint kind {
        bins grace_end = {WAIT_GRACE_END};
        bins rollback = {WAIT_ROLLBACK};
        bins commit = {WAIT_COMMIT};
      }
    endgroup

    // Timebase operations, at every OP_CTRL write
    covergroup cg_op with function sample (int kind, int outcome, int sign, bit decaying);
      cp_kind_any : coverpoint kind {
        bins none = {0};
        bins step = {OP_KIND_STEP};
        bins slew = {OP_KIND_SLEW};
        bins reserved = {3};
      }
      cp_kind : coverpoint kind {bins step = {OP_KIND_STEP}; bins slew = {OP_KIND_SLEW};}
      cp_outcome : coverpoint outcome {
        bins accepted = {OP_ACCEPTED};
        bins refused_value = {OP_REFUSED_VALUE};
        bins refused_ref_reset = {OP_REFUSED_RESET};
        bins busy = {OP_REJECTED_BUSY};
      }
      cp_sign : coverpoint sign {bins negative = {-1}; bins zero = {0}; bins positive = {1};}
      cp_decaying : coverpoint decaying {bins steady = {0}; bins decaying = {1};}
      x_kind_outcome : cross cp_kind, cp_outcome;
      x_kind_sign : cross cp_kind, cp_sign;
      x_kind_decaying : cross cp_kind, cp_decaying;
    endgroup

    covergroup cg_op_busy with function sample (int running, int kind);
      cp_running : coverpoint running {bins step = {OP_KIND_STEP}; bins slew = {OP_KIND_SLEW};}
      cp_kind : coverpoint kind {bins step = {OP_KIND_STEP}; bins slew = {OP_KIND_SLEW};}
      x_busy : cross cp_running, cp_kind;
    endgroup

    // Output source, at every change of the state tb_status shows
    covergroup cg_source with function sample (int state, int move);
      cp_state : coverpoint state {
        bins primary = {SOURCE_PRIMARY};
        bins decaying = {SOURCE_DECAYING};
        bins holdover = {SOURCE_HOLDOVER};
        bins lockout = {SOURCE_LOCKOUT};
        bins ready = {SOURCE_READY};
        bins both_bad = {SOURCE_BOTH_BAD};
      }
      // Transition bins take literals only in this simulator, so the SOURCE_ values are written out
      cp_transition : coverpoint state {
        bins primary_to_holdover = (0 => 2);
        bins holdover_to_lockout = (2 => 3);
        bins holdover_to_ready = (2 => 4);
        bins lockout_to_ready = (3 => 4);
        bins lockout_to_holdover = (3 => 2);
        bins ready_to_holdover = (4 => 2);
        bins ready_to_decaying = (4 => 1);
        bins ready_to_primary = (4 => 0);
        bins decaying_to_primary = (1 => 0);
        bins decaying_to_holdover = (1 => 2);
        bins holdover_to_both_bad = (2 => 5);
        bins lockout_to_both_bad = (3 => 5);
        bins ready_to_both_bad = (4 => 5);
        bins both_bad_to_holdover = (5 => 2);
      }
      cp_move : coverpoint move {
        bins by_fault = {MOVE_BY_FAULT};
        bins by_manual = {MOVE_BY_MANUAL};
        bins failback = {MOVE_FAILBACK};
        bins both_bad = {MOVE_BOTH_BAD};
        bins both_bad_ends = {MOVE_BOTH_BAD_ENDS};
      }
    endgroup

    covergroup cg_decay with function sample (bit faster);
      cp_direction : coverpoint faster {bins negative_offset = {0}; bins positive_offset = {1};}
    endgroup

    // Reactions seen at the clk_ref pins
    covergroup cg_reaction with function sample (int reaction);
      cp_reaction : coverpoint reaction {
        bins irq = {REACT_IRQ};
        bins nmi = {REACT_NMI};
        bins reset_req = {REACT_RESET_REQ};
        bins safe_state = {REACT_SAFE_STATE};
        bins error_out_frozen = {REACT_ERROR_FROZEN};
        bins error_out_toggle = {REACT_ERROR_TOGGLE};
      }
    endgroup

    // Fault unit, from the reads of FAULT_STATUS, LOG_STATUS and LOG_VEC
    covergroup cg_fault with function sample (int number);
      cp_number : coverpoint number {
        bins internal[] = {[0 : 25]};
        bins external[] = {[32 : 63]};
      }
    endgroup

    covergroup cg_fault_log with function sample (bit full, bit overflow, bit several, bit w1c_high);
      cp_full : coverpoint full {bins full = {1};}
      cp_overflow : coverpoint overflow {bins overflow = {1};}
      cp_several : coverpoint several {bins several = {1};}
      cp_w1c_high : coverpoint w1c_high {bins ignored = {1};}
    endgroup

    // Clock and reset events, crossed with the source state they met
    covergroup cg_clock with function sample (int event_kind, int state);
      cp_event : coverpoint event_kind {
        bins ref_stall = {CLOCK_REF_STALL};
        bins sys_stall = {CLOCK_SYS_STALL};
        bins sys_reset = {CLOCK_SYS_RESET};
        bins ref_reset = {CLOCK_REF_RESET};
        bins both_reset = {CLOCK_BOTH_RESET};
      }
      cp_state : coverpoint state {
        bins primary = {SOURCE_PRIMARY};
        bins decaying = {SOURCE_DECAYING};
        bins holdover = {SOURCE_HOLDOVER};
        bins lockout = {SOURCE_LOCKOUT};
        bins ready = {SOURCE_READY};
        bins both_bad = {SOURCE_BOTH_BAD};
      }
      x_event_state : cross cp_event, cp_state;
    endgroup

    // Detector, per check at every evaluated slot of the model
    covergroup cg_detector with function sample (int check, int level, int change, bit one_short);
      cp_check : coverpoint check {bins fast = {0}; bins slow = {1}; bins phase = {2};}
      cp_level : coverpoint level {
        bins calm = {LEVEL_CALM};
        bins between = {LEVEL_BETWEEN};
        bins over = {LEVEL_OVER};
      }
      cp_change : coverpoint change {bins set = {CHANGE_SET}; bins cleared = {CHANGE_CLEARED};}
      cp_one_short : coverpoint one_short {bins n_minus_one = {1};}
      x_check_level : cross cp_check, cp_level;
      x_check_change : cross cp_check, cp_change;
      x_check_one_short : cross cp_check, cp_one_short;
    endgroup

    covergroup cg_detector_config with function sample (int fast_window, int slow_window,
                                                        bit window_changed, int excluded_kind);
      cp_fast_window : coverpoint fast_window {bins size[] = {[10 : 16]};}
      cp_slow_window : coverpoint slow_window {bins size[] = {[10 : 16]};}
      cp_window_changed : coverpoint window_changed {bins changed = {1};}
      cp_excluded : coverpoint excluded_kind {bins after_reset = {1}; bins disturbed = {2};}
    endgroup

    // Cross-check, from XC_STATUS reads
    covergroup cg_cross_check with function sample (logic [7:0] status);
      cp_band_fault : coverpoint status[0] {bins clear = {0}; bins set = {1};}
      cp_missing_pair : coverpoint status[1] {bins set = {1};}
      cp_outside_band : coverpoint status[2] {bins in_band = {0}; bins out_of_band = {1};}
      cp_ignoring : coverpoint status[3] {bins ignoring = {1};}
    endgroup

    // Admission of the network source, from the network model at every clk_ref edge
    covergroup cg_net_state with function sample (int state);
      cp_state : coverpoint state {
        bins off = {ADM_OFF};
        bins qualify = {ADM_QUALIFY};
        bins admitted = {ADM_ADMITTED};
        bins excluded = {ADM_EXCLUDED};
      }
      cp_transition : coverpoint state {
        bins off_to_qualify = (0 => 1);
        bins qualify_to_admitted = (1 => 2);
        bins qualify_to_off = (1 => 0);
        bins admitted_to_qualify = (2 => 1);
        bins admitted_to_excluded = (2 => 3);
        bins admitted_to_off = (2 => 0);
        bins excluded_to_qualify = (3 => 1);
        bins excluded_to_off = (3 => 0);
      }
    endgroup

    covergroup cg_net_entry with function sample (int entry);
      cp_entry : coverpoint entry {
        bins enable = {ENTRY_ENABLE};
        bins event_admitted = {ENTRY_EVENT_ADMITTED};
        bins event_qualify = {ENTRY_EVENT_QUALIFY};
        bins rearm = {ENTRY_REARM};
        bins valid_cycle = {ENTRY_VALID_CYCLE};
      }
    endgroup

    // NET_STATUS reads: the state the design shows, and the network events it shows while not off
    covergroup cg_net_status with function sample (int state, bit valid_low, bit lost, bit in_reset,
                                                   bit missing);
      cp_state : coverpoint state {
        bins off = {ADM_OFF};
        bins qualify = {ADM_QUALIFY};
        bins admitted = {ADM_ADMITTED};
        bins excluded = {ADM_EXCLUDED};
      }
      cp_valid_low : coverpoint valid_low iff (state != ADM_OFF) {bins seen = {1};}
      cp_lost : coverpoint lost iff (state != ADM_OFF) {bins seen = {1};}
      cp_in_reset : coverpoint in_reset iff (state != ADM_OFF) {bins seen = {1};}
      // fault 28 with valid high, clk_net running and out of reset
      cp_missing : coverpoint missing iff (state != ADM_OFF) {bins seen = {1};}
    endgroup

    // Blame of each check kind, from NET_STATUS and FAULT_LIVE_LO reads and the model's decisions
    covergroup cg_blame with function sample (int kind, int outcome);
      cp_kind : coverpoint kind {bins fast = {0}; bins slow = {1}; bins phase = {2}; bins band = {KIND_BAND};}
      cp_outcome : coverpoint outcome {
        bins primary = {BLAME_ON_PRIMARY};
        bins reference = {BLAME_ON_REFERENCE};
      }
      x_kind_outcome : cross cp_kind, cp_outcome;
    endgroup

    // Kind whose NR and PN checks both confirmed at an exclusion, from the network model
    covergroup cg_exclusion with function sample (int kind);
      cp_kind : coverpoint kind {bins fast = {0}; bins slow = {1}; bins phase = {2};}
    endgroup

    // A blame seen before an event and seen again after it, with the select not moved onto the
    // blamed source in between
    covergroup cg_blame_held with function sample (int hold_event, int outcome);
      cp_event : coverpoint hold_event {
        bins exclusion = {HOLD_EXCLUSION};
        bins disabling_commit = {HOLD_DISABLE};
        bins net_reset = {HOLD_NET_RESET};
        bins ref_reset = {HOLD_REF_RESET};
        bins sys_reset = {HOLD_SYS_RESET};
      }
      cp_outcome : coverpoint outcome {
        bins primary = {BLAME_ON_PRIMARY};
        bins reference = {BLAME_ON_REFERENCE};
      }
    endgroup

    // Failover against a distrusted secondary, from tb_status and the fault reads
    covergroup cg_distrust with function sample (int what);
      cp_what : coverpoint what {
        bins refused = {DISTRUST_REFUSED};
        bins fault_13 = {DISTRUST_FAULT_13};
        bins failback_from_holdover = {DISTRUST_FAILBACK_HOLDOVER};
        bins failback_from_lockout = {DISTRUST_FAILBACK_LOCKOUT};
      }
    endgroup

    covergroup cg_build with function sample (bit fresh, bit selftest, bit lockstep);
      cp_fresh : coverpoint fresh {bins absent = {0}; bins present = {1};}
      cp_selftest : coverpoint selftest {bins absent = {0}; bins present = {1};}
      cp_lockstep : coverpoint lockstep {bins absent = {0}; bins present = {1};}
    endgroup

    function new(wtb_model m, wtb_net_model n = null);
      model = m;
      net = n;
      cg_transfer = new();
      cg_access = new();
      cg_slverr = new();
      cg_commit_write = new();
      cg_commit_status = new();
      cg_commit_load = new();
      cg_rollback = new();
      cg_load_wait = new();
      cg_op = new();
      cg_op_busy = new();
      cg_source = new();
      cg_decay = new();
      cg_reaction = new();
      cg_fault = new();
      cg_fault_log = new();
      cg_clock = new();
      cg_detector = new();
      cg_detector_config = new();
      cg_cross_check = new();
      cg_net_state = new();
      cg_net_entry = new();
      cg_net_status = new();
      cg_blame = new();
      cg_exclusion = new();
      cg_blame_held = new();
      cg_distrust = new();
      cg_build = new();
      for (int e = 0; e < HOLD_EVENTS; e++) begin
        hold_reference[e] = 1'b0;
        hold_primary[e] = 1'b0;
        hold_select_moves[e] = 0;
      end
      cg_build.sample(m.en_fresh, m.en_selftest, m.en_lockstep);
    endfunction

    // Transfers: classified against the model state before the model takes them
    function void before_transfer(logic [11:0] address, bit write, logic [31:0] wdata,
                                  logic [3:0] strobe, logic [2:0] prot, bit error, int waits);
      reg_info_t   info;
      logic [11:0] offset;
      bit          lock_write;
      offset = {address[11:2], 2'b00};
      info = model.lookup(address);
      lock_write = (offset == A_LOCK) && info.mapped;

      if (info.region == REG_REF) group = GROUP_REF;
      else if (!info.mapped) group = GROUP_UNMAPPED;
      else if (info.region == REG_SHADOW) group = GROUP_SHADOW;
      else if (info.region == REG_ACTIVE || info.region == REG_LKG) group = GROUP_SET_COPY;
      else if (info.region == REG_FRESH) group = GROUP_FRESH;
      else group = GROUP_SYS;

      key1_before = model.key1_seen;
      pending_before = model.commit_pending;
      op_busy_before = model.op_busy;
      op_kind_before = model.op_kind;
      merging_partial = write && !error && strobe != 4'hF && strobe != 4'h0 && !info.command &&
          info.access == ACC_RW && (info.region == REG_SHADOW || info.region == REG_SYS);
      interrupted_unlock = write && model.key1_seen && !(lock_write && wdata == UNLOCK_KEY2);
      setup_after_sys_reset = sys_edges_at_setup;
      setup_after_ref_reset = (group == GROUP_REF) ? ref_edges_at_setup : -1;

      cause = CAUSE_UNEXPLAINED;
      if (!error) return;
      if (group == GROUP_REF && (!write || (prot[0] && (!info.protect || model.unlocked) &&
                                            strobe == 4'hF))) begin
        // the clk_sys rules passed, so clk_ref or the crossing ended it
        if (waits == 0) cause = CAUSE_REF_DOWN;
        else if (waits >= int'(model.ref_timeout)) cause = CAUSE_REF_TIMEOUT;
        else if (info.mapped && (!write || info.access != ACC_RO)) cause = CAUSE_REF_DOWN;
        else cause = CAUSE_REF_ANSWER;
      end else if (write && !prot[0] && !lock_write) cause = CAUSE_UNPRIVILEGED;
      else if (!info.mapped) cause = CAUSE_UNMAPPED;
      else if (!write) cause = CAUSE_UNEXPLAINED;
      else if (info.protect && !model.unlocked) cause = CAUSE_LOCKED;
      else if (info.access == ACC_RO) cause = CAUSE_READ_ONLY;
      else if (info.command && strobe != 4'hF) cause = CAUSE_PARTIAL_STROBE;
      else if (info.region == REG_SHADOW) cause = CAUSE_SHADOW_PENDING;
      else if (offset == A_CTRL) begin
        if (wdata[CTRL_SWITCH_SECONDARY] && wdata[CTRL_SWITCH_PRIMARY]) cause = CAUSE_BOTH_SWITCHES;
        else if (model.commit_pending) cause = CAUSE_COMMIT_BUSY;
        else cause = CAUSE_COMMIT_REFUSED;
      end else if (offset == A_OP_CTRL) begin
        longint amount;
        amount = longint'(model.op_amount);
        if (wdata[1:0] == 2'd3 || (wdata[1:0] == OP_KIND_STEP && amount < 0) ||
            (wdata[1:0] == OP_KIND_SLEW && (amount > 64'sh8000_0000 || amount < -64'sh8000_0000)))
          cause = CAUSE_OP_VALUE;
        else if (model.ref_in_reset) cause = CAUSE_OP_REF_RESET;
        else cause = CAUSE_OP_BUSY;
      end
    endfunction

    function void after_transfer(logic [11:0] address, bit write, logic [31:0] wdata,
                                 logic [31:0] rdata, logic [2:0] prot, bit error, int waits);
      logic [11:0] offset;
      offset = {address[11:2], 2'b00};
      cg_transfer.sample(write, group, error, waits);
      cg_access.sample(write, prot[0], merging_partial, interrupted_unlock, setup_after_sys_reset,
                       setup_after_ref_reset);
      if (error) cg_slverr.sample(cause);

      if (write && offset == A_CTRL && wdata[CTRL_COMMIT] &&
          !(wdata[CTRL_SWITCH_SECONDARY] && wdata[CTRL_SWITCH_PRIMARY]) && cause != CAUSE_LOCKED &&
          cause != CAUSE_UNPRIVILEGED && cause != CAUSE_PARTIAL_STROBE)
        cg_commit_write.sample(int'(model.commit_status));

      if (write && offset == A_OP_CTRL && (!error || cause == CAUSE_OP_VALUE ||
                                           cause == CAUSE_OP_REF_RESET || cause == CAUSE_OP_BUSY)) begin
        longint amount;
        int outcome;
        int sign;
        amount = longint'(model.op_amount);
        sign = (amount < 0) ? -1 : (amount == 0) ? 0 : 1;
        if (wdata[1:0] == 2'd0) outcome = OP_NO_ACTION;
        else if (!error) outcome = OP_ACCEPTED;
        else if (cause == CAUSE_OP_VALUE) outcome = OP_REFUSED_VALUE;
        else if (cause == CAUSE_OP_REF_RESET) outcome = OP_REFUSED_RESET;
        else outcome = OP_REJECTED_BUSY;
        cg_op.sample(int'(wdata[1:0]), outcome, sign, decaying);
        if (outcome == OP_REJECTED_BUSY) cg_op_busy.sample(int'(op_kind_before), int'(wdata[1:0]));
      end

      if (write || error) return;
      vote_read(offset, rdata);
      case (offset)
        A_STATUS: cg_commit_status.sample(int'(rdata[3:0]), rdata[STATUS_TIMEOUT_APPLIED],
                                          rdata[3:0] == 4'(CS_ROLLED_BACK));
        A_SYS_FAULT: cg_commit_status.sample(-1, rdata[SF_TIMEOUT_APPLIED], rdata[SF_ROLLBACK]);
        A_FAULT_STATUS_LO, A_FAULT_STATUS_HI: begin
          for (int b = 0; b < 32; b++)
            if (rdata[b]) cg_fault.sample(b + (offset == A_FAULT_STATUS_HI ? 32 : 0));
        end
        A_LOG_STATUS: cg_fault_log.sample(rdata[4:0] == 5'd16, rdata[15:8] != 8'h0, 1'b0, 1'b0);
        A_LOG_VEC_LO: log_vector_low = rdata;
        A_LOG_VEC_HI: cg_fault_log.sample(1'b0, 1'b0, $countones({rdata, log_vector_low}) > 1, 1'b0);
        A_XC_STATUS: cg_cross_check.sample(rdata[7:0]);
        default: ;
      endcase
    endfunction

    // Reads of NET_STATUS and of the vote's fault levels
    function void vote_read(logic [11:0] offset, logic [31:0] rdata);
      bit open_primary;
      if (net == null || !net.en_net) return;
      case (offset)
        A_NET_STATUS: begin
          cg_net_status.sample(int'(rdata[1:0]), !rdata[2], rdata[3], rdata[4],
                               rdata[7] && rdata[2] && !rdata[3] && !rdata[4]);
          open_primary = 1'b0;
          // a band episode still pending has no blame yet
          for (int k = 0; k < 4; k++) begin
            if (!rdata[8+k] || (k == KIND_BAND && rdata[6] && !rdata[12+k])) continue;
            cg_blame.sample(k, rdata[12+k] ? BLAME_ON_REFERENCE : BLAME_ON_PRIMARY);
            if (!rdata[12+k]) open_primary = 1'b1;
          end
          blames_seen(rdata[5], open_primary);
        end
        A_FAULT_LIVE_LO: begin
          for (int k = 0; k < 4; k++) if (rdata[3+k]) cg_blame.sample(k, BLAME_ON_PRIMARY);
          if (rdata[13] && refused_now) cg_distrust.sample(DISTRUST_FAULT_13);
          blames_seen(rdata[VOTE_FAULT_FIRST], rdata[6:3] != 4'h0);
        end
        A_FAULT_STATUS_LO: if (rdata[13] && refused_now) cg_distrust.sample(DISTRUST_FAULT_13);
        default: ;
      endcase
    endfunction

    // A read that shows the blames ends every hold that waits for a read. The clk_ref reset
    // restarts the vote, so its hold is judged at the pins instead.
    function void blames_seen(bit on_reference, bit primary);
      for (int e = 0; e < HOLD_EVENTS; e++) begin
        if (e == HOLD_REF_RESET) continue;
        if (hold_select_moves[e] == select_moves) begin
          if (hold_reference[e] && on_reference) cg_blame_held.sample(e, BLAME_ON_REFERENCE);
          if (hold_primary[e] && primary) cg_blame_held.sample(e, BLAME_ON_PRIMARY);
        end
        hold_reference[e] = 1'b0;
        hold_primary[e] = 1'b0;
      end
      reference_blame_seen = on_reference;
      primary_blame_seen = primary;
    endfunction

    function void hold_begin(int hold_event);
      if (net == null || !net.en_net) return;
      hold_reference[hold_event] = reference_blame_seen || net.ref_outlier();
      hold_primary[hold_event] = (primary_blame_seen || net.primary_blamed()) && hold_event != HOLD_REF_RESET;
      hold_select_moves[hold_event] = select_moves;
    endfunction

    // Network model after each clk_ref edge: admission, entries to qualify, exclusions, the
    // clk_net reset pin and the detector episodes it has decided
    function void net_edge();
      bit loaded;
      loaded = model.load_serial != net_loads_last;
      net_loads_last = model.load_serial;
      if (net.resyncs != net_resyncs_last || !net_started) begin
        // a state taken from a read is no transition
        net_resyncs_last = net.resyncs;
        net_started = 1'b1;
        cg_net_state.sample(int'(net.state));
      end else if (net.state != net_state_last) begin
        cg_net_state.sample(int'(net.state));
        if (net.state == ADM_QUALIFY) begin
          case (net_state_last)
            ADM_OFF: cg_net_entry.sample(ENTRY_ENABLE);
            ADM_ADMITTED: cg_net_entry.sample(ENTRY_EVENT_ADMITTED);
            default: cg_net_entry.sample(loaded ? ENTRY_REARM : ENTRY_VALID_CYCLE);
          endcase
        end
        if (net.state == ADM_EXCLUDED) begin
          hold_begin(HOLD_EXCLUSION);
          for (int k = 0; k < 3; k++)
            if (net.nr.confirmed(k) && net.pn.confirmed(k) && !net.det_level[k]) begin
              cg_exclusion.sample(k);
              break;
            end
        end
        if (net.state == ADM_OFF && loaded) hold_begin(HOLD_DISABLE);
      end else if (net.state == ADM_QUALIFY && net.restart_held && !net_restart_held_last) begin
        cg_net_entry.sample(ENTRY_EVENT_QUALIFY);
      end
      net_state_last = net.state;
      net_restart_held_last = net.restart_held;

      if (net.pin_reset && !net_reset_pin_last) hold_begin(HOLD_NET_RESET);
      net_reset_pin_last = net.pin_reset;

      for (int k = 0; k < 3; k++) begin
        if (net.episode_open[k] && !net_episode_last[k] && net.blame_sure[k])
          cg_blame.sample(k, net.blame[k] == BLAME_REFERENCE ? BLAME_ON_REFERENCE : BLAME_ON_PRIMARY);
        net_episode_last[k] = net.episode_open[k];
      end
    endfunction

    // A W1C of FAULT_STATUS_HI that meets a fault input still high is ignored
    function void fault_status_write(logic [11:0] address, logic [31:0] wdata, bit error);
      if (!error && address == A_FAULT_STATUS_HI && (wdata & model.fault_in_sync[1]) != 32'h0)
        cg_fault_log.sample(1'b0, 1'b0, 1'b0, 1'b1);
    endfunction

    // clk_sys edge: source state, decay direction, setup phases, clk_ref gaps
    function void sys_edge(bit reset_n, bit psel, bit penable, logic [95:0] time_value, bit valid,
                           logic [5:0] status, bit irq_now);
      int next_state;
      realtime now;
      now = $realtime;
      if (last_sys_edge > 0.0 && now - last_sys_edge > SYS_STALL_NS)
        cg_clock.sample(CLOCK_SYS_STALL, source_state);
      last_sys_edge = now;
      if (last_ref_edge > 0.0 && now - last_ref_edge > REF_STALL_NS && !ref_stall_seen) begin
        ref_stall_seen = 1'b1;
        cg_clock.sample(CLOCK_REF_STALL, source_state);
      end

      if (!reset_n) begin
        sys_edges_since_release = 0;
        return;
      end
      sys_edges_since_release++;
      if (psel && !penable) begin
        sys_edges_at_setup = sys_edges_since_release;
        ref_edges_at_setup = ref_edges_since_release;
      end

      if (!status[0]) next_state = status[3] ? SOURCE_DECAYING : SOURCE_PRIMARY;
      else if (status[1]) next_state = SOURCE_BOTH_BAD;
      else if (status[4]) next_state = SOURCE_LOCKOUT;
      else if (status[5]) next_state = SOURCE_HOLDOVER;
      else next_state = SOURCE_READY;
      if (sys_edges_since_release > 3) vote_sys_edge(status, next_state);
      if (next_state != source_state && sys_edges_since_release > 3) begin
        int move;
        move = -1;
        if (next_state == SOURCE_BOTH_BAD) move = MOVE_BOTH_BAD;
        else if (source_state == SOURCE_BOTH_BAD) move = MOVE_BOTH_BAD_ENDS;
        else if ((source_state == SOURCE_PRIMARY || source_state == SOURCE_DECAYING) && status[0])
          move = (model.requested_secondary && !irq_now) ? MOVE_BY_MANUAL : MOVE_BY_FAULT;
        else if (!status[0]) move = (source_state == SOURCE_DECAYING) ? -1 : MOVE_FAILBACK;
        cg_source.sample(next_state, move);
      end
      source_state = next_state;
      decaying = status[3];

      if (decaying && valid && sys_edges_since_release > 3 && time_value != previous_time &&
          time_value - previous_time != 96'(model.pri_inc()))
        cg_decay.sample(time_value - previous_time > 96'(model.pri_inc()));
      previous_time = time_value;
    endfunction

    // Select moves, refused failovers and failbacks from a distrusted secondary at tb_status
    function void vote_sys_edge(logic [5:0] status, int next_state);
      bit refused;
      if (net == null || !net.en_net) return;
      if ((next_state == SOURCE_PRIMARY || next_state == SOURCE_DECAYING) !=
          (source_state == SOURCE_PRIMARY || source_state == SOURCE_DECAYING))
        select_moves++;
      // both_bad on the primary is a failover request that met a distrusted secondary
      refused = !status[0] && status[1];
      if (refused && !refused_now) cg_distrust.sample(DISTRUST_REFUSED);
      refused_now = refused;
      if ((next_state == SOURCE_PRIMARY || next_state == SOURCE_DECAYING) &&
          (reference_blame_seen || net.ref_outlier())) begin
        if (source_state == SOURCE_HOLDOVER) cg_distrust.sample(DISTRUST_FAILBACK_HOLDOVER);
        if (source_state == SOURCE_LOCKOUT) cg_distrust.sample(DISTRUST_FAILBACK_LOCKOUT);
      end
      // the distrust still refuses the secondary well after clk_ref left its reset
      if (hold_reference[HOLD_REF_RESET] && refused && ref_edges_since_release > 64) begin
        if (hold_select_moves[HOLD_REF_RESET] == select_moves) cg_blame_held.sample(HOLD_REF_RESET, BLAME_ON_REFERENCE);
        hold_reference[HOLD_REF_RESET] = 1'b0;
      end
      if (hold_select_moves[HOLD_REF_RESET] != select_moves) hold_reference[HOLD_REF_RESET] = 1'b0;
    endfunction

    // clk_ref edge: reactions and error_out at the pins
    function void ref_edge(bit reset_n, bit irq, bit nmi, bit reset_req, bit safe_state, bit error_out);
      int period;
      last_ref_edge = $realtime;
      ref_stall_seen = 1'b0;
      if (!reset_n) begin
        ref_edges_since_release = 0;
        edges_since_toggle = 0;
        error_frozen = 1'b0;
        previous_error_out = 1'b0;
        return;
      end
      ref_edges_since_release++;
      if (net != null && net.en_net) net_edge();
      if (irq && !previous_irq) cg_reaction.sample(REACT_IRQ);
      if (nmi && !previous_nmi) cg_reaction.sample(REACT_NMI);
      if (reset_req && !previous_reset_req) cg_reaction.sample(REACT_RESET_REQ);
      if (safe_state && !previous_safe) cg_reaction.sample(REACT_SAFE_STATE);
      previous_irq = irq;
      previous_nmi = nmi;
      previous_reset_req = reset_req;
      previous_safe = safe_state;

      period = int'(model.active[cfg_index(A_ERR_OUT)][15:0]);
      if (error_out != previous_error_out) begin
        cg_reaction.sample(REACT_ERROR_TOGGLE);
        edges_since_toggle = 0;
        error_frozen = 1'b0;
      end else begin
        edges_since_toggle++;
        if (!error_frozen && ref_edges_since_release > 4 && edges_since_toggle > period + 2) begin
          error_frozen = 1'b1;
          cg_reaction.sample(REACT_ERROR_FROZEN);
        end
      end
      previous_error_out = error_out;
    endfunction

    function void reset_fell(bit sys_domain, bit other_reset_n);
      hold_begin(sys_domain ? HOLD_SYS_RESET : HOLD_REF_RESET);
      if (!other_reset_n) cg_clock.sample(CLOCK_BOTH_RESET, source_state);
      else cg_clock.sample(sys_domain ? CLOCK_SYS_RESET : CLOCK_REF_RESET, source_state);
    endfunction

    // Model state around one clk_ref edge
    function void model_edge_before();
      commit_pending_before_edge = model.commit_pending;
      grace_before_edge = model.grace_running;
      grace_end_before_edge = model.grace_end_tick;
      judgements_before_edge = model.judgements;
      rollbacks_before_edge = model.rollbacks;
      lkg_updates_before_edge = model.lkg_updates;
      deferred_before_edge = model.deferred_loads;
      log_size_before_edge = model.log_entries.size();
    endfunction

    function void model_edge_after();
      bit load;
      bit update;
      bit confirmation;
      load = commit_pending_before_edge && !model.commit_pending;
      update = model.lkg_updates != lkg_updates_before_edge;
      confirmation = model.log_entries.size() > log_size_before_edge;
      // the load starts a new grace period, so the end is taken from before the edge
      if (load || update) cg_commit_load.sample(load, update, confirmation, load && grace_before_edge &&
                                                model.tick == model.commit_boundary + 1 &&
                                                model.tick == grace_end_before_edge + 1);
      if (model.judgements != judgements_before_edge)
        cg_rollback.sample(model.last_judgement, int'((model.tick - model.grace_start_tick) / SLOT_TICKS), 1'b0);
      if (model.deferred_loads != deferred_before_edge) cg_load_wait.sample(model.last_wait);
      // the load itself, with no slot
      if (model.rollbacks != rollbacks_before_edge)
        cg_rollback.sample(JUDGE_ROLLBACK, -1, model.last_rollback_met_commit);
      if (model.log_entries.size() > log_size_before_edge &&
          $countones(model.log_entries[$].vector) > 1)
        cg_fault_log.sample(1'b0, 1'b0, 1'b1, 1'b0);
    endfunction

    // Detector model after each evaluated slot
    function void detector_slot(bit excluded, bit after_reset);
      int levels[3];
      int values[3];
      int on[3];
      int off[3];
      int n[3];
      int m[3];
      bit faults[3];
      int fast_window;
      int slow_window;
      values[0] = wtb_det_model::abs_of(model.det.fast_value);
      values[1] = wtb_det_model::abs_of(model.det.slow_value);
      on[0] = model.det.fast_on;
      on[1] = model.det.slow_on;
      off[0] = model.det.fast_off;
      off[1] = model.det.slow_off;
      n = '{model.det.fast_n, model.det.slow_n, model.det.phase_n};
      m = '{model.det.fast_m, model.det.slow_m, model.det.phase_m};
      faults = '{model.det.fast_fault, model.det.slow_fault, model.det.phase_fault};
      for (int c = 0; c < 2; c++)
        levels[c] = (values[c] > on[c]) ? LEVEL_OVER : (values[c] < off[c]) ? LEVEL_CALM : LEVEL_BETWEEN;
      begin
        longint phase;
        phase = wtb_det_model::labs_of(model.det.phase_sum);
        levels[2] = (phase > (longint'(model.det.phase_on) <<< 8)) ? LEVEL_OVER :
            (phase < (longint'(model.det.phase_off) <<< 8)) ? LEVEL_CALM : LEVEL_BETWEEN;
      end
      for (int c = 0; c < 3; c++) begin
        int change;
        int over_count;
        over_count = 0;
        case (c)
          0: for (int i = 0; i < m[c] && i < model.det.fast_history.size(); i++)
               over_count += model.det.fast_history[model.det.fast_history.size() - 1 - i];
          1: for (int i = 0; i < m[c] && i < model.det.slow_history.size(); i++)
               over_count += model.det.slow_history[model.det.slow_history.size() - 1 - i];
          default: for (int i = 0; i < m[c] && i < model.det.phase_history.size(); i++)
               over_count += model.det.phase_history[model.det.phase_history.size() - 1 - i];
        endcase
        change = (faults[c] && !fault_before[c]) ? CHANGE_SET :
            (!faults[c] && fault_before[c]) ? CHANGE_CLEARED : CHANGE_NONE;
        cg_detector.sample(c, levels[c], change, !faults[c] && n[c] > 1 && over_count == n[c] - 1);
        fault_before[c] = faults[c];
      end

      fast_window = model.det.fast_window;
      slow_window = model.det.slow_window;
      cg_detector_config.sample(fast_window, slow_window,
                                fast_window_last >= 0 && (fast_window != fast_window_last ||
                                                          slow_window != slow_window_last),
                                !excluded ? 0 : after_reset ? 1 : 2);
      fast_window_last = fast_window;
      slow_window_last = slow_window;
    endfunction
  endclass

endpackage
