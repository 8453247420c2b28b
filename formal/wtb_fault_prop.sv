// Proof harness of the whole fault unit: from its input pins to the reactions and the log.
// The fault levels are checked against the pins, and the rest counts from the levels, which
// proves faster than one chain from the pins. REACTIONS selects the reactions alone, as for the
// fault core, and LOG_CONTENT the read-back of a logged entry alone. LOCKSTEP_QUIET, with
// EN_LOCKSTEP set, proves alone that the lagging copy never disagrees.
module wtb_fault_prop
  import wtb_pkg::*;
#(
    parameter bit EN_LOCKSTEP = 1'b0,
    parameter bit REACTIONS = 1'b0,
    parameter bit LOG_CONTENT = 1'b0,
    parameter bit LOCKSTEP_QUIET = 1'b0
) (
    input logic                               clk,
    input logic                               rst_n,
    input fault_vec_t                         ref_faults,
    input logic             [FAULT_EXT_N-1:0] fault_in,
    input time_t                              sec_time,
    input logic                               snap_valid,
    input snap_t                              snap,
    input logic             [ ACT_CODE_W-1:0] act_code,
    input logic                               ref_gap,
    input logic                               sys_in_reset,
    input fault_vec_t                         sys_faults,
    input cfg_t                               cfg_active,
    input logic                               cfg_load,
    input logic             [  LOG_IDX_W-1:0] log_index,
    input fault_vec_t                         fault_clear,
    input logic                               log_retire,
    input logic                               track_pick
);

  localparam logic [LOG_IDX_W:0] LOG_FULL = (LOG_IDX_W + 1)'(LOG_DEPTH);
  localparam int unsigned SYNC_STAGES = 2;

  // Unit under proof, its interfaces driven by the free inputs
  wtb_snap_if snap_if ();
  wtb_cfg_if cfg_if ();
  wtb_ref_stat_if stat_if ();

  assign snap_if.snap_valid   = snap_valid;
  assign snap_if.snap         = snap;
  assign snap_if.act_code     = act_code;
  assign snap_if.ref_gap      = ref_gap;
  assign snap_if.sys_in_reset = sys_in_reset;
  assign snap_if.sys_faults   = sys_faults;
  assign cfg_if.active        = cfg_active;
  assign cfg_if.load          = cfg_load;
  assign stat_if.log_index    = log_index;
  assign stat_if.fault_clear  = fault_clear;
  assign stat_if.log_retire   = log_retire;

  fault_vec_t fault_levels;
  fault_vec_t confirm;
  logic       irq;
  logic       nmi;
  logic       reset_req;
  logic       safe_state;
  logic       failover_req;
  logic       lockstep_mismatch;

  wtb_fault #(
      .EN_LOCKSTEP(EN_LOCKSTEP)
  ) u_fault (
      .clk               (clk),
      .rst_n             (rst_n),
      .ref_faults        (ref_faults),
      .fault_in          (fault_in),
      .sec_time          (sec_time),
      .snap_if           (snap_if),
      .cfg_if            (cfg_if),
      .stat_if           (stat_if),
      .fault_levels      (fault_levels),
      .confirm           (confirm),
      .confirm_sensitive (),
      .irq               (irq),
      .nmi               (nmi),
      .reset_req         (reset_req),
      .safe_state        (safe_state),
      .error_out         (),
      .failover_req      (failover_req),
      .failover_req_other(),
      .lockstep_mismatch (lockstep_mismatch)
  );

  // The proof starts in reset
  logic started_q;

  wtb_prop_start u_start (
      .clk    (clk),
      .rst_n  (rst_n),
      .started(started_q)
  );

  // Fault levels as the specification builds them from the pins
  logic       [SYNC_STAGES-1:0][FAULT_EXT_N-1:0] ext_sync_q;
  fault_vec_t                                    level;
  fault_vec_t                                    armed;

  always_ff @(posedge clk) begin
    if (!rst_n) ext_sync_q <= '0;
    else ext_sync_q <= {ext_sync_q[SYNC_STAGES-2:0], fault_in};
  end

  always_comb begin
    level = (ref_faults & ~SYS_FAULT_MASK) | (sys_faults & SYS_FAULT_MASK);
    level[F_REG_INTEGRITY] = ref_faults[F_REG_INTEGRITY] | sys_faults[F_REG_INTEGRITY];
    level[FAULT_N-1:F_EXT0] = ext_sync_q[SYNC_STAGES-1];
    for (int unsigned i = 0; i < FAULT_N; i++) begin
      armed[i] = fault_levels[i] & cfg_active.fault[i].enable;
    end
  end

  // Confirmations and reactions expected after the last edge
  fault_vec_t               armed_q;
  fault_vec_t               rise_q;
  fault_cfg_t [FAULT_N-1:0] fault_cfg_q;
  logic                     failover_want_q;
  logic                     checking_q;
  logic                     safe_q;
  logic                     cfg_stable;
  react_t                   react_want;
  fault_vec_t               status;

  assign status     = stat_if.fault_status;
  assign cfg_stable = cfg_active.fault == fault_cfg_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_q    <= '0;
      rise_q     <= '0;
      checking_q <= 1'b0;
      safe_q     <= 1'b0;
    end else begin
      armed_q    <= armed;
      rise_q     <= armed & ~armed_q;
      checking_q <= 1'b1;
      safe_q     <= safe_state;
    end
  end

  always_ff @(posedge clk) begin
    fault_cfg_q     <= cfg_active.fault;
    failover_want_q <= 1'b0;
    for (int unsigned i = 0; i < FAULT_N; i++) begin
      if (armed[i] && cfg_active.fault[i].react.failover) failover_want_q <= 1'b1;
    end
  end

  always_comb begin
    react_want = '0;
    for (int unsigned i = 0; i < FAULT_N; i++) begin
      react_want.irq   |= status[i] & cfg_active.fault[i].react.irq;
      react_want.nmi   |= status[i] & cfg_active.fault[i].react.nmi;
      react_want.reset |= status[i] & cfg_active.fault[i].react.reset;
      react_want.safe  |= status[i] & cfg_active.fault[i].react.safe;
    end
  end

  // Log counters expected after the last edge
  logic                 log_any;
  logic                 log_retire_take;
  logic                 log_room;
  logic [LOG_IDX_W:0]   count_q;
  logic [LOG_OVF_W-1:0] overflow_q;
  logic [LOG_SEQ_W-1:0] seq_q;

  assign log_any         = |confirm;
  assign log_retire_take = log_retire && stat_if.log_count != '0;
  assign log_room        = stat_if.log_count != LOG_FULL || log_retire_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q    <= '0;
      overflow_q <= '0;
      seq_q      <= '0;
    end else begin
      count_q <= stat_if.log_count + (LOG_IDX_W + 1)'(log_any && log_room)
          - (LOG_IDX_W + 1)'(log_retire_take);
      seq_q <= stat_if.log_next_seq + LOG_SEQ_W'(log_any && log_room);
      overflow_q <= stat_if.log_overflow;
      if (log_any && !log_room && stat_if.log_overflow != '1) begin
        overflow_q <= stat_if.log_overflow + 1'b1;
      end
    end
  end

  // One entry, picked freely among the confirmations that are stored, followed through the
  // retires until it leaves the log
  logic                 track_q;
  logic [LOG_IDX_W-1:0] track_pos_q;
  fault_vec_t           track_vec_q;
  logic [NS_W-1:0]      track_time_q;
  logic [LOG_SEQ_W-1:0] track_seq_q;
  logic [LOG_IDX_W:0]   store_pos;

  assign store_pos = stat_if.log_count - (LOG_IDX_W + 1)'(log_retire_take);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_q <= 1'b0;
    end else if (!track_q && track_pick && log_any && log_room) begin
      track_q      <= 1'b1;
      track_pos_q  <= LOG_IDX_W'(store_pos);
      track_vec_q  <= confirm;
      track_time_q <= sec_time[TIME_W-1-:NS_W];
      track_seq_q  <= stat_if.log_next_seq;
    end else if (track_q && log_retire_take) begin
      if (track_pos_q == '0) track_q <= 1'b0;
      else track_pos_q <= track_pos_q - 1'b1;
    end
  end

  // Properties, each one expression per clock
  always_ff @(posedge clk) begin
    if (started_q && rst_n && REACTIONS) begin
      // a confirmed fault has its status bit set in the same cycle
      if (checking_q) assert ((rise_q & ~status) == '0);
      // the reactions follow the status bits with no delay
      if (checking_q && cfg_stable) assert (irq == react_want.irq);
      if (checking_q && cfg_stable) assert (nmi == react_want.nmi);
      if (checking_q && cfg_stable) assert (reset_req == react_want.reset);
      if (checking_q && cfg_stable) assert (!react_want.safe || safe_state);
      // safe_state holds until reset
      if (checking_q) assert (!safe_q || safe_state);
      // the failover request follows the enabled live inputs one edge later
      if (checking_q && cfg_stable) assert (failover_req == failover_want_q);
    end
    if (started_q && rst_n && !REACTIONS && !LOG_CONTENT && !LOCKSTEP_QUIET) begin
      // the fault levels are the pins, fault_in two edges late
      assert (fault_levels == level);
      // a confirmation is the rising edge of the enabled level
      assert (confirm == rise_q);
      // each cycle with a confirmation stores one entry at the next edge, or counts one
      // overflow when the log is full
      assert (stat_if.log_count <= LOG_FULL);
      if (checking_q) assert (stat_if.log_count == count_q);
      if (checking_q) assert (stat_if.log_next_seq == seq_q);
      if (checking_q) assert (stat_if.log_overflow == overflow_q);
    end
    if (started_q && LOCKSTEP_QUIET) begin
      // the copy never disagrees with the main core, in reset too
      assert (!lockstep_mismatch);
    end
    if (started_q && rst_n && LOG_CONTENT) begin
      // the picked entry reads back with its vector, time and sequence number
      if (track_q && log_index == track_pos_q) assert (stat_if.log_vec == track_vec_q);
      if (track_q && log_index == track_pos_q) assert (stat_if.log_time == track_time_q);
      if (track_q && log_index == track_pos_q) assert (stat_if.log_seq == track_seq_q);
    end
  end

  // Scenes the proof must be able to reach
  always_ff @(posedge clk) begin
    if (started_q && rst_n && checking_q && !LOCKSTEP_QUIET) begin
      cover (confirm[F_EXT0+3] && confirm[F_ACCESS]);
      cover (cfg_stable && irq && nmi && reset_req && safe_state && failover_req);
      cover (track_q && log_index == track_pos_q && track_pos_q == 2 && stat_if.log_seq == 3);
      cover (stat_if.log_overflow == 1);
    end
  end

  // With the copy comparing, and again after a reset in mid-run
  if (LOCKSTEP_QUIET) begin : g_quiet_scenes
    logic comparing;
    logic rerun_q;

    assign comparing = u_fault.g_lockstep.u_lockstep_ref.u_cmp.compare;

    wtb_prop_rerun u_rerun (
        .clk      (clk),
        .rst_n    (rst_n),
        .started  (started_q),
        .comparing(comparing),
        .rerun    (rerun_q)
    );

    always_ff @(posedge clk) begin
      if (started_q && rst_n) begin
        cover (comparing && irq && safe_state && stat_if.log_count == 2);
        cover (comparing && rerun_q && stat_if.log_count == 1);
      end
    end
  end

endmodule
