// Lost clk_sys check through the bridges and the detector, under clk_ref gaps and clk_sys stops
module tb_lost_sys;
  timeunit 1ns; timeprecision 1ps;

  import wtb_pkg::*;

  localparam real REF_PERIOD_NS = 20.0;
  localparam real SYS_PERIOD_NS = 1000.0 / 360.0;
  localparam int unsigned LOST_SYS_BOUND_EDGES = 4;
  localparam int unsigned RELOAD_BOUND_EDGES = 8;
  localparam int unsigned STOP_WINDOW_EDGES = 5;
  localparam longint unsigned WATCHDOG_REF_CYCLES = 400_000;
  localparam int unsigned SLOT_IDX_W = 16;
  localparam int unsigned TICK_LOW_W = SLOT_TICKS_LOG2 + SLOT_IDX_W;

  // Clocks and resets
  logic clk_sys;
  logic clk_ref;
  logic rst_ref_pin_n;
  logic rst_sys_pin_n;
  logic rst_ref_n;
  logic rst_sys_n;

  wtb_osc #(
      .PERIOD_NS(SYS_PERIOD_NS),
      .SALT     (5)
  ) u_osc_sys (
      .clk(clk_sys)
  );

  wtb_reset_sync u_ref_reset (
      .clk      (clk_ref),
      .rst_pin_n(rst_ref_pin_n),
      .rst_n    (rst_ref_n)
  );

  wtb_reset_sync u_sys_reset (
      .clk      (clk_sys),
      .rst_pin_n(rst_sys_pin_n),
      .rst_n    (rst_sys_n)
  );

  // Own random stream
  longint unsigned rng_state;

  function automatic longint unsigned rand64();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic real uniform();
    return real'(rand64() >> 11) / 9007199254740992.0;
  endfunction

  // clk_ref runs at its period, except that a requested gap places the next rising edge after
  // exactly that many clk_sys rising edges. Both edges of a gap sit between clk_sys edges, so
  // the count is not blurred by a sample that catches the code as it moves.
  int unsigned gap_request = 0;
  bit          gap_ending = 1'b0;
  event        gap_done;

  initial begin
    int unsigned edges;
    clk_ref = 1'b0;
    #(7.3);
    forever begin
      clk_ref = 1'b1;
      if (gap_ending) begin
        gap_ending  = 1'b0;
        gap_request = 0;
        ->gap_done;
      end
      #(REF_PERIOD_NS / 2.0);
      clk_ref = 1'b0;
      if (gap_request != 0) begin
        edges = gap_request;
        #(REF_PERIOD_NS / 2.0 - SYS_PERIOD_NS);
        @(posedge clk_sys);
        #((0.2 + 0.6 * uniform()) * SYS_PERIOD_NS);
        clk_ref = 1'b1;
        for (int i = 0; i < edges; i++) begin
          @(posedge clk_sys);
          if (i == edges / 2) clk_ref = 1'b0;
        end
        #((0.2 + 0.6 * uniform()) * SYS_PERIOD_NS);
        gap_ending = 1'b1;
      end else begin
        #(REF_PERIOD_NS / 2.0);
      end
    end
  end

  // Reference tick numbers as the secondary would give them
  tick_bundle_t          bundle_next;
  tick_num_t             tick_num_next;
  logic [TICK_LOW_W-1:0] tick_count;

  always_ff @(posedge clk_ref) begin
    if (!rst_ref_n) begin
      tick_num_next <= tick_num_t'(1);
      tick_count    <= '0;
    end else begin
      tick_num_next <= tick_num_next + 1'b1;
      tick_count    <= tick_count + 1'b1;
    end
  end

  assign bundle_next = '0;

  // Units, connected as in the top
  wtb_tick_if     tick_if ();
  wtb_snap_if     snap_if ();
  wtb_cfg_if      sys_cfg ();
  wtb_cfg_if      ref_cfg ();
  wtb_ref_stat_if stat_if ();

  logic lost_sys;
  logic lost_ref;
  logic ref_stalled;
  logic sys_reset;
  logic sys_reload;
  logic inj_ready;
  logic inj_done;
  logic inj_over;
  logic inj_under;

  wtb_tick_bridge u_tick_bridge (
      .clk_ref      (clk_ref),
      .rst_ref_n    (rst_ref_n),
      .clk_sys      (clk_sys),
      .rst_sys_n    (rst_sys_n),
      .rst_sys_pin_n(rst_sys_pin_n),
      .rst_ref_pin_n(rst_ref_pin_n),
      .bundle_next  (bundle_next),
      .tick_num_next(tick_num_next),
      .sys_lost     (lost_sys),
      .tick_out     (tick_if)
  );

  wtb_lost_ref u_lost_ref (
      .clk        (clk_sys),
      .rst_n      (rst_sys_n),
      .cfg        (sys_cfg),
      .tick       (tick_if),
      .clear      (1'b0),
      .lost_ref   (lost_ref),
      .ref_stalled(ref_stalled)
  );

  wtb_snap_bridge u_snap_bridge (
      .clk_sys      (clk_sys),
      .rst_sys_n    (rst_sys_n),
      .clk_ref      (clk_ref),
      .rst_ref_n    (rst_ref_n),
      .rst_sys_pin_n(rst_sys_pin_n),
      .tick_in      (tick_if),
      .pri_time     ('0),
      .src_time     ('0),
      .on_secondary (1'b0),
      .span         (1'b0),
      .ref_lost     (ref_stalled),
      .src_valid    (1'b1),
      .src_stale    (1'b0),
      .sys_faults   ('0),
      .snap_out     (snap_if)
  );

  wtb_detector u_detector (
      .clk             (clk_ref),
      .rst_n           (rst_ref_n),
      .cfg             (ref_cfg),
      .snap            (snap_if),
      .tick_count      (tick_count),
      .set_reload      (1'b0),
      .stat            (stat_if),
      .fault_fast      (),
      .fault_slow      (),
      .fault_phase     (),
      .lost_sys        (lost_sys),
      .sys_reset       (sys_reset),
      .sys_reload      (sys_reload),
      .eval            (),
      .first_fast_slot (),
      .first_slow_slot (),
      .first_phase_slot(),
      .inj_valid       (1'b0),
      .inj_ready       (inj_ready),
      .inj_check       (2'd0),
      .inj_above       (1'b0),
      .inj_negative    (1'b0),
      .inj_done        (inj_done),
      .inj_over        (inj_over),
      .inj_under       (inj_under),
      .inj_off_zero    ()
  );

  // Bookkeeping
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned false_faults = 0;
  int unsigned stops_checked = 0;
  int unsigned reloads_checked = 0;
  int unsigned gaps_run = 0;
  int unsigned worst_lost_edge = 0;
  string       phase_name = "start";

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("%0t ERROR: %s (%s)", $realtime, message, phase_name);
  endtask

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) fail(message);
  endtask

  // clk_ref edges since the last clk_sys edge, 1 while clk_sys runs
  realtime         last_sys_edge = 0.0;
  realtime         last_ref_edge = 0.0;
  int unsigned     still_edges = 0;
  int unsigned     since_stop = 1000;
  int unsigned     ref_run_edges = 0;
  int unsigned     reload_wait = 0;
  bit              reload_armed = 1'b0;
  bit              lost_seen = 1'b0;
  longint unsigned ref_cycles = 0;

  always @(posedge clk_sys) last_sys_edge = $realtime;

  always @(posedge clk_ref) begin
    ref_cycles++;
    if (ref_cycles > WATCHDOG_REF_CYCLES) begin
      $display("TEST FAILED: watchdog");
      $fatal(1, "watchdog after %0d clk_ref cycles", ref_cycles);
    end
    still_edges   = (last_sys_edge > last_ref_edge) ? 1 : still_edges + 1;
    last_ref_edge = $realtime;
    since_stop    = (still_edges >= 2) ? 0 : since_stop + 1;
    ref_run_edges = rst_ref_n ? ref_run_edges + 1 : 0;
  end

  // Fault 0 as it stands after each rising edge of clk_ref
  always @(negedge clk_ref) begin
    if (ref_run_edges > 8 && rst_sys_pin_n) begin
      if (still_edges >= LOST_SYS_BOUND_EDGES) begin
        check(lost_sys, $sformatf("no fault 0 at clk_ref edge %0d after clk_sys stopped",
                                  still_edges));
      end
      if (lost_sys && still_edges >= 2 && !lost_seen) begin
        lost_seen = 1'b1;
        if (still_edges > worst_lost_edge) worst_lost_edge = still_edges;
      end
      if (still_edges == 1) lost_seen = 1'b0;
      if (lost_sys && since_stop > STOP_WINDOW_EDGES) begin
        false_faults++;
        fail("fault 0 while clk_sys runs");
      end

      // Two or more still samples ask clk_sys for a reload once the code moves again
      if (still_edges >= LOST_SYS_BOUND_EDGES) begin
        reload_armed = 1'b1;
        reload_wait  = 0;
      end else if (reload_armed && still_edges == 1) begin
        reload_wait++;
        if (sys_reload) begin
          reload_armed = 1'b0;
          reloads_checked++;
        end else if (reload_wait > RELOAD_BOUND_EDGES) begin
          reload_armed = 1'b0;
          fail("no sys_reload after clk_sys returned");
        end
      end
    end
  end

  // Steps
  task automatic ref_cycles_wait(input int unsigned count);
    repeat (count) @(posedge clk_ref);
  endtask

  task automatic set_lost_ref_limit(input int unsigned limit);
    cfg_t c;
    c = cfg_reset();
    c.lost_ref_limit = LOST_REF_LIMIT_W'(limit);
    sys_cfg.active = c;
  endtask

  task automatic ref_gap(input int unsigned edges);
    @(posedge clk_ref);
    gap_request = edges;
    @(gap_done);
    gaps_run++;
  endtask

  task automatic sys_stop(input real duration_ns);
    @(negedge clk_sys);
    u_osc_sys.stop();
    #(duration_ns);
    u_osc_sys.start();
    stops_checked++;
  endtask

  initial begin
    int unsigned seed;
    int unsigned limits[3];
    int unsigned false_before;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    limits = '{10, 16, 24};
    rng_state = 64'hD1B5_4A32_D192_ED03 ^ (longint'(seed) << 24) ^ 64'd1;
    ref_cfg.active = cfg_reset();
    ref_cfg.load   = 1'b0;
    sys_cfg.load   = 1'b0;
    set_lost_ref_limit(16);
    rst_ref_pin_n = 1'b0;
    rst_sys_pin_n = 1'b0;
    #(200.0);
    rst_sys_pin_n = 1'b1;
    #(100.0);
    rst_ref_pin_n = 1'b1;
    ref_cycles_wait(100);

    // A gap of exactly 16 clk_sys edges is shorter than the reset LOST_REF
    phase_name   = "gap of 16 edges";
    false_before = false_faults;
    repeat (20) begin
      ref_gap(16);
      ref_cycles_wait(8 + int'(rand64() % 5));
    end
    $display("RESULT gap of 16 clk_sys edges: %0d false fault 0 in 20 gaps",
             false_faults - false_before);

    // Gaps of multiples of 16 edges at every LOST_REF
    foreach (limits[l]) begin
      set_lost_ref_limit(limits[l]);
      phase_name   = $sformatf("gaps of 16k edges, LOST_REF %0d", limits[l]);
      false_before = false_faults;
      for (int k = 1; k <= 8; k++) begin
        repeat (4) begin
          ref_gap(16 * k);
          ref_cycles_wait(8 + int'(rand64() % 5));
        end
      end
      $display("RESULT gaps of 16k edges at LOST_REF %0d: %0d false fault 0 in 32 gaps",
               limits[l], false_faults - false_before);
    end

    // Sweep of gap lengths
    foreach (limits[l]) begin
      set_lost_ref_limit(limits[l]);
      phase_name   = $sformatf("gap sweep, LOST_REF %0d", limits[l]);
      false_before = false_faults;
      for (int edges = 4; edges <= 130; edges++) begin
        ref_gap(edges);
        ref_cycles_wait(8 + int'(rand64() % 5));
      end
      $display("RESULT gaps of 4 to 130 edges at LOST_REF %0d: %0d false fault 0",
               limits[l], false_faults - false_before);
    end
    set_lost_ref_limit(16);

    // Real clk_sys stops, at random phase
    phase_name = "clk_sys stops";
    for (int length = 3; length <= 12; length++) begin
      repeat (6) begin
        #(uniform() * REF_PERIOD_NS);
        sys_stop(real'(length) * REF_PERIOD_NS + uniform() * REF_PERIOD_NS);
        ref_cycles_wait(16);
      end
    end
    sys_stop(2_000.0);
    ref_cycles_wait(16);

    // clk_sys stops as clk_ref restarts after a declared gap, before clk_sys sees the tick
    phase_name = "clk_sys stop at the end of a gap";
    for (int edges = 32; edges <= 96; edges += 16) begin
      repeat (3) begin
        @(posedge clk_ref);
        gap_request = edges;
        @(gap_done);
        u_osc_sys.stop();
        #(10.0 * REF_PERIOD_NS);
        u_osc_sys.start();
        stops_checked++;
        ref_cycles_wait(16);
      end
    end

    // A declared gap right after clk_sys returns from a stop
    phase_name = "gap after a clk_sys stop";
    for (int edges = 32; edges <= 96; edges += 32) begin
      for (int delay = 0; delay < 3; delay++) begin
        sys_stop(8.0 * REF_PERIOD_NS);
        ref_cycles_wait(delay);
        ref_gap(edges);
        ref_cycles_wait(16);
      end
    end

    ref_cycles_wait(20);
    $display("RESULT %0d gaps, %0d clk_sys stops, %0d reloads after a stop", gaps_run,
             stops_checked, reloads_checked);
    $display("RESULT fault 0 at the latest at clk_ref edge %0d after a stop (bound %0d)",
             worst_lost_edge, LOST_SYS_BOUND_EDGES);
    check(stops_checked > 0 && reloads_checked > 0, "no stop was checked");
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED: %0d checks", checks);
    end else begin
      $display("TEST FAILED: %0d errors, %0d false fault 0, %0d checks", errors, false_faults,
               checks);
    end
    $finish;
  end

endmodule
