// Proof harness of the commit controller: the sets are loaded only at a commit, a rollback
// or an LKG update, or with TIMEOUT_BOUND set, the commit timeout loads the shadow set in time
module wtb_commit_ctrl_prop
  import wtb_pkg::*;
#(
    parameter int unsigned TIMEOUT_W = 16,
    parameter bit TIMEOUT_BOUND = 1'b0
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 commit_start,
    input logic                 commit_refuse,
    input commit_status_e       refuse_code,
    input logic [TIMEOUT_W-1:0] timeout_limit,
    input logic                 tick,
    input logic                 tick_load_gen,
    input logic                 tick_cfg_load,
    input logic                 tick_lkg_load,
    input logic                 tick_lkg_update,
    input logic                 ref_in_reset,
    input logic                 ref_stalled
);

  logic active_we;
  logic active_from_lkg;
  logic lkg_we;
  logic pending;
  logic timeout_event;

  wtb_commit_ctrl #(
      .TIMEOUT_W(TIMEOUT_W)
  ) u_ctrl (
      .clk               (clk),
      .rst_n             (rst_n),
      .commit_start      (commit_start),
      .commit_refuse     (commit_refuse),
      .refuse_code       (refuse_code),
      .timeout_limit     (timeout_limit),
      .tick              (tick),
      .tick_load_gen     (tick_load_gen),
      .tick_cfg_load     (tick_cfg_load),
      .tick_lkg_load     (tick_lkg_load),
      .tick_lkg_update   (tick_lkg_update),
      .ref_in_reset      (ref_in_reset),
      .ref_stalled       (ref_stalled),
      .active_we         (active_we),
      .active_from_lkg   (active_from_lkg),
      .lkg_we            (lkg_we),
      .load_pulse        (),
      .commit_tgl        (),
      .load_ack          (),
      .pending           (pending),
      .applied_by_timeout(),
      .status_code       (),
      .timeout_event     (timeout_event),
      .rollback_event    ()
  );

  // The proof starts in reset
  logic started_q;

  wtb_prop_start u_start (
      .clk    (clk),
      .rst_n  (rst_n),
      .started(started_q)
  );

  // Commit requests of the last cycle
  logic requested_q;
  logic pending_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      requested_q <= 1'b0;
      pending_q   <= 1'b0;
    end else begin
      requested_q <= commit_start;
      pending_q   <= pending;
    end
  end

  // COMMIT_TIMEOUT is a register, so it holds while the proof counts against it
  logic [TIMEOUT_W-1:0] timeout_limit_q;

  always_ff @(posedge clk) begin
    timeout_limit_q <= timeout_limit;
  end

  always_comb begin
    if (started_q && TIMEOUT_BOUND) assume (timeout_limit == timeout_limit_q);
  end

  // A bundle announces a commit load or a rollback, never both
  always_comb begin
    if (TIMEOUT_BOUND) assume (!(tick_cfg_load && tick_lkg_load));
  end

  // Ticks come at most every TICK_GAP cycles and never while clk_ref is in reset. clk_ref is
  // declared lost only after LOST_QUIET cycles without a tick out of a clk_sys reset, and the
  // declaration ends after the next tick.
  localparam int unsigned TICK_GAP = 6;
  localparam int unsigned LOST_QUIET = 10;

  logic [3:0] quiet_q;
  logic       tick_q;
  logic       ref_stalled_q;

  always_ff @(posedge clk) begin
    tick_q        <= tick;
    ref_stalled_q <= rst_n && ref_stalled;
    if (!rst_n || tick) quiet_q <= '0;
    else if (quiet_q != '1) quiet_q <= quiet_q + 1'b1;
  end

  always_comb begin
    if (started_q && TIMEOUT_BOUND) begin
      assume (!tick || quiet_q >= TICK_GAP - 1);
      assume (!ref_stalled || ref_stalled_q || quiet_q >= LOST_QUIET);
      assume (!ref_stalled || rst_n);
      assume (!(ref_stalled && tick_q));
      assume (!(ref_in_reset && tick));
    end
  end

  // Cycles of a pending commit with clk_ref away, until the shadow set is loaded
  logic [TIMEOUT_W:0] away_q;
  logic               loaded_q;

  wtb_commit_away #(
      .TIMEOUT_W(TIMEOUT_W)
  ) u_away (
      .clk            (clk),
      .rst_n          (rst_n),
      .pending        (pending),
      .tick           (tick),
      .ref_in_reset   (ref_in_reset),
      .ref_stalled    (ref_stalled),
      .active_we      (active_we),
      .active_from_lkg(active_from_lkg),
      .away           (away_q),
      .loaded         (loaded_q)
  );

  // Properties, each one expression per clock
  always_ff @(posedge clk) begin
    if (started_q && rst_n && !TIMEOUT_BOUND) begin
      // a load of the shadow set needs a pending commit, at its tick or at the timeout
      assert (!(active_we && !active_from_lkg) || pending);
      assert (!(active_we && !active_from_lkg) || (tick && tick_cfg_load) || timeout_event);
      // a load of the LKG set is a rollback announced by the tick
      assert (!(active_we && active_from_lkg) || (tick && tick_lkg_load));
      // the LKG set takes the active set only at an announced update
      assert (!lkg_we || (tick && tick_lkg_update));
      // a commit becomes pending only when software asked for one
      assert (!(pending && !pending_q) || requested_q);
    end
    if (started_q && rst_n && TIMEOUT_BOUND) begin
      // the commit timeout loads the shadow set within COMMIT_TIMEOUT cycles
      assert (loaded_q || away_q <= (TIMEOUT_W + 1)'(timeout_limit));
      // the bound is reached, and the timeout loads the set
      cover (!loaded_q && away_q == (TIMEOUT_W + 1)'(timeout_limit) && timeout_limit == 6);
      cover (timeout_event && active_we && !active_from_lkg && timeout_limit == 6);
    end
  end

endmodule
