// Network bridge under clock offsets, jitter, clk_net stops and resets of either side
module tb_net_bridge;
  timeunit 1ns; timeprecision 1ps;

  import wtb_pkg::*;

  localparam real REF_PERIOD_NS = 20.0;
  localparam real REF_PERIOD_MAX_NS = REF_PERIOD_NS * 1.04;
  localparam longint unsigned WATCHDOG_REF_CYCLES = 2_000_000;
  localparam int unsigned CAPTURE_EDGE_FIRST = 3;
  localparam int unsigned CAPTURE_EDGE_LAST = 4;
  localparam int unsigned LATENCY_MAX_TICKS = 8;
  localparam int unsigned LOST_MAX_EDGES = 4;
  localparam int unsigned NET_EDGES_KEPT = 4096;
  localparam int unsigned HIST_BINS = 10;

  // Clocks and resets
  logic clk_ref;
  logic clk_net;
  logic rst_ref_pin_n;
  logic rst_net_pin_n;
  logic rst_ref_n;
  logic rst_net_n;

  wtb_osc #(
      .PERIOD_NS(REF_PERIOD_NS),
      .SALT     (11)
  ) u_osc_ref (
      .clk(clk_ref)
  );

  wtb_osc #(
      .PERIOD_NS(8.0),
      .SALT     (12)
  ) u_osc_net (
      .clk(clk_net)
  );

  wtb_reset_sync u_ref_reset (
      .clk      (clk_ref),
      .rst_pin_n(rst_ref_pin_n),
      .rst_n    (rst_ref_n)
  );

  wtb_reset_sync u_net_reset (
      .clk      (clk_net),
      .rst_pin_n(rst_net_pin_n),
      .rst_n    (rst_net_n)
  );

  // Bridge
  logic      [ NET_SEC_W-1:0] net_sec;
  logic      [NET_NSEC_W-1:0] net_nsec;
  logic                       net_valid;
  tick_num_t                  tick_gray;

  wtb_net_if net_if ();

  wtb_net_bridge u_net_bridge (
      .clk_net      (clk_net),
      .rst_net_n    (rst_net_n),
      .rst_net_pin_n(rst_net_pin_n),
      .net_sec      (net_sec),
      .net_nsec     (net_nsec),
      .net_valid    (net_valid),
      .clk_ref      (clk_ref),
      .rst_ref_n    (rst_ref_n),
      .tick_gray    (tick_gray),
      .net_out      (net_if)
  );

  // Bookkeeping
  int unsigned errors = 0;
  int unsigned checks = 0;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("%0t ERROR: %s", $realtime, message);
  endtask

  task automatic check(input bit condition, input string message);
    checks++;
    if (!condition) fail(message);
  endtask

  // The scenario draws from its own reseeded process, net_valid from a linear congruential
  // stream of the clk_net process
  longint unsigned net_valid_stream;

  function automatic real rand_range(input real low, input real high);
    return low + (high - low) * real'($urandom) / 4294967296.0;
  endfunction

  // Network time model. Every clk_net edge moves the time by one nominal period, and each
  // edge is recorded with the inputs that the bridge's flops sample at it.
  typedef struct {
    realtime   t;
    net_time_t value;
    logic      valid;
  } net_edge_t;

  net_edge_t       net_edges               [$];
  int unsigned     net_step_ns = 8;
  real             net_period_ns = 8.0;
  bit              net_valid_random = 1'b0;
  bit              net_stopped = 1'b0;
  realtime         net_last_edge = 0.0;
  realtime         net_valid_change = 0.0;
  longint unsigned net_edge_count = 0;

  always @(posedge clk_net) begin
    net_edge_t                  entry;
    logic      [NET_NSEC_W : 0] nsec_next;
    entry.t     = $realtime;
    entry.value = '{sec: net_sec, nsec: net_nsec};
    entry.valid = net_valid;
    net_edges.push_back(entry);
    if (net_edges.size() > NET_EDGES_KEPT) void'(net_edges.pop_front());
    net_last_edge = $realtime;
    net_edge_count++;

    nsec_next = {1'b0, net_nsec} + (NET_NSEC_W + 1)'(net_step_ns);
    if (nsec_next >= {1'b0, NS_PER_SEC}) begin
      net_nsec <= NET_NSEC_W'(nsec_next - {1'b0, NS_PER_SEC});
      net_sec  <= net_sec + 1'b1;
    end else begin
      net_nsec <= NET_NSEC_W'(nsec_next);
    end
    net_valid_stream = net_valid_stream * 64'd6364136223846793005 + 64'd1442695040888963407;
    if (net_valid_random && net_valid_stream[63:57] == '0) begin
      net_valid        <= !net_valid;
      net_valid_change <= $realtime;
    end
  end

  // First recorded edge strictly after a time
  function automatic int first_net_edge_after(realtime t);
    int index = -1;
    for (int i = net_edges.size() - 1; i >= 0; i--) begin
      if (net_edges[i].t <= t) break;
      index = i;
    end
    return index;
  endfunction

  // Tick model, as the tick bridge counts: zero in reset, then one step per clk_ref edge
  typedef struct {
    longint unsigned k;
    realtime         t;
    bit              may_drop;
    bit              must_drop;
  } snap_tick_t;

  snap_tick_t      expected            [$];
  longint unsigned ref_k = 0;
  longint unsigned ref_cycles = 0;
  realtime         ref_last_edge = 0.0;

  function automatic tick_num_t to_gray(tick_num_t value);
    return value ^ (value >> 1);
  endfunction

  // Windows in which a sample may or must be dropped, kept as lists of time intervals
  typedef struct {
    realtime from_t;
    realtime to_t;
  } window_t;

  window_t may_drop_windows [$];
  window_t must_drop_windows[$];

  function automatic bit in_windows(ref window_t windows[$], input realtime t);
    foreach (windows[i]) begin
      if (t >= windows[i].from_t && t <= windows[i].to_t) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Sample checks
  int unsigned samples_checked = 0;
  int unsigned samples_dropped = 0;
  int unsigned must_drop_kept = 0;
  int unsigned latency_hist[HIST_BINS];
  int unsigned capture_edge_hist[CAPTURE_EDGE_LAST + 1];
  int unsigned latency_min = 99;
  int unsigned latency_max = 0;

  task automatic check_sample(input snap_tick_t entry);
    int          first;
    bit          matched;
    net_edge_t   edge_entry;
    int unsigned latency;
    matched = 1'b0;
    first   = first_net_edge_after(entry.t);
    check(first >= 0, $sformatf("no clk_net edge recorded after tick %0d", entry.k));
    if (first < 0) return;
    for (int n = CAPTURE_EDGE_FIRST; n <= CAPTURE_EDGE_LAST; n++) begin
      if (first + n - 1 < net_edges.size()) begin
        edge_entry = net_edges[first+n-1];
        if (!matched && edge_entry.value == net_if.sample_time &&
            edge_entry.valid == net_if.sample_net_valid) begin
          matched = 1'b1;
          capture_edge_hist[n]++;
        end
      end
    end
    check(matched, $sformatf(
          "sample of tick %0d has time %0d.%09d valid %0b, not the clk_net input of edge 3 or 4 after it",
          entry.k,
          net_if.sample_time.sec,
          net_if.sample_time.nsec,
          net_if.sample_net_valid
          ));
    latency = int'(ref_k - entry.k);
    check(latency <= LATENCY_MAX_TICKS, $sformatf(
          "sample of tick %0d shown %0d ticks after it", entry.k, latency));
    if (latency < latency_min) latency_min = latency;
    if (latency > latency_max) latency_max = latency;
    latency_hist[latency<HIST_BINS?latency : HIST_BINS-1]++;
  endtask

  // Level checks
  int unsigned     level_checks = 0;
  int unsigned     lost_checks = 0;
  int unsigned     lost_measured = 0;
  int unsigned     lost_edges_max = 0;
  realtime         ref_pin_change = 0.0;
  realtime         net_pin_change = 0.0;
  realtime         net_start_time = 0.0;
  realtime         ref_start_time = 0.0;
  int              ref_edges_since_stop = 0;
  longint unsigned net_edges_at_ref = 0;
  bit              lost_reported = 1'b0;
  int              ref_run_edges = 0;
  int              ref_reset_edges = 0;

  always @(posedge clk_ref) begin
    snap_tick_t entry;
    bit         found;
    realtime    now;
    now = $realtime;
    ref_cycles++;
    if (ref_cycles > WATCHDOG_REF_CYCLES) begin
      $display("TEST FAILED: watchdog");
      $fatal(1, "watchdog after %0d clk_ref cycles", ref_cycles);
    end

    foreach (expected[i]) begin
      if (in_windows(may_drop_windows, expected[i].t)) expected[i].may_drop = 1'b1;
      if (in_windows(must_drop_windows, expected[i].t)) expected[i].must_drop = 1'b1;
    end

    // Samples, read as registered at the previous edge
    if (rst_ref_n && net_if.sample_valid) begin
      samples_checked++;
      found = 1'b0;
      while (expected.size() > 0) begin
        entry = expected.pop_front();
        if (tick_num_t'(entry.k) == net_if.sample_tick) begin
          found = 1'b1;
          if (entry.must_drop) begin
            fail($sformatf("tick %0d should have been dropped, but was sampled", entry.k));
          end
          check_sample(entry);
          break;
        end else if (entry.may_drop || entry.must_drop) begin
          samples_dropped++;
          if (entry.must_drop) must_drop_kept++;
        end else begin
          fail($sformatf("sample of tick %0d missing, got tick %0d", entry.k, net_if.sample_tick));
        end
      end
      check(found || errors > 0, $sformatf(
            "sample of tick %0d was never expected", net_if.sample_tick));
    end
    ref_reset_edges = rst_ref_n ? 0 : ref_reset_edges + 1;
    check(ref_reset_edges <= 1 || !net_if.sample_valid, "sample shown while clk_ref is in reset");

    // Owed samples
    while (expected.size() > 0 && rst_ref_n &&
           ref_k >= expected[0].k + longint'(LATENCY_MAX_TICKS + 2)) begin
      entry = expected.pop_front();
      if (entry.must_drop) must_drop_kept++;
      if (entry.may_drop || entry.must_drop) begin
        samples_dropped++;
      end else begin
        fail($sformatf(
             "sample of tick %0d not shown within %0d ticks", entry.k, LATENCY_MAX_TICKS + 1));
      end
    end

    // Levels, once their synchronizers have settled
    ref_run_edges = rst_ref_n ? ref_run_edges + 1 : 0;
    if (ref_run_edges > 4 && now - ref_start_time > 4.0 * REF_PERIOD_MAX_NS) begin
      if (now - net_valid_change > 3.0 * REF_PERIOD_MAX_NS) begin
        level_checks++;
        check(net_if.net_valid == net_valid, "net_valid not followed in clk_ref");
      end
      if (!rst_net_pin_n && now - net_pin_change > 3.0 * REF_PERIOD_MAX_NS) begin
        level_checks++;
        check(net_if.in_reset, "clk_net reset not seen in clk_ref");
      end
      if (rst_net_pin_n && !net_stopped &&
          now - net_pin_change > 3.0 * net_period_ns * 1.04 + 3.0 * REF_PERIOD_MAX_NS &&
          now - net_start_time > 3.0 * REF_PERIOD_MAX_NS) begin
        level_checks++;
        check(!net_if.in_reset, "in_reset high while clk_net runs out of reset");
      end
      if (rst_net_pin_n && !net_stopped && now - net_start_time > 4.0 * REF_PERIOD_MAX_NS &&
          now - net_pin_change > 6.0 * REF_PERIOD_MAX_NS) begin
        lost_checks++;
        check(!net_if.lost, $sformatf("clk_net lost while it runs at %0.3f ns", net_period_ns));
      end
    end

    // Loss latency: edges of clk_ref after the last clk_net edge until lost is seen
    if (net_edge_count != net_edges_at_ref) ref_edges_since_stop = 0;
    net_edges_at_ref = net_edge_count;
    ref_edges_since_stop++;
    if (net_stopped && rst_ref_n && ref_run_edges > 4) begin
      if (net_if.lost && !lost_reported) begin
        lost_reported = 1'b1;
        lost_measured++;
        $display("%0t clk_net stopped at %0t, lost after %0d clk_ref edges", now, net_last_edge,
                 ref_edges_since_stop - 1);
        check(ref_edges_since_stop - 1 <= int'(LOST_MAX_EDGES), $sformatf(
              "lost after %0d clk_ref edges", ref_edges_since_stop - 1));
        if (ref_edges_since_stop - 1 > int'(lost_edges_max))
          lost_edges_max = ref_edges_since_stop - 1;
      end
      if (!lost_reported) begin
        check(ref_edges_since_stop - 1 < int'(LOST_MAX_EDGES), $sformatf(
              "clk_net stopped %0d clk_ref edges ago and not lost", ref_edges_since_stop));
      end
    end

    // Next tick
    if (rst_ref_n) begin
      ref_k++;
      if (ref_k % (1 << SNAP_TICKS_LOG2) == 0) begin
        entry.k         = ref_k;
        entry.t         = now;
        entry.may_drop  = 1'b0;
        entry.must_drop = 1'b0;
        expected.push_back(entry);
      end
    end else begin
      // Samples owed before a clk_ref reset are dropped with it
      while (expected.size() > 0) begin
        void'(expected.pop_front());
        samples_dropped++;
      end
      ref_k = 0;
    end
    tick_gray <= to_gray(tick_num_t'(rst_ref_n ? ref_k : 0));
    ref_last_edge = now;
  end

  // Scenario steps
  task automatic run_ns(input real duration_ns);
    #(duration_ns);
  endtask

  task automatic set_net_clock(input int unsigned step_ns);
    net_step_ns   = step_ns;
    net_period_ns = real'(step_ns);
    u_osc_net.set_period(net_period_ns);
  endtask

  // Windows open at the start of a disturbance and close when its effect is over
  localparam realtime OPEN_END = 1.0e15;

  function automatic int open_window(ref window_t windows[$], input realtime from_t);
    window_t window;
    window.from_t = from_t;
    window.to_t   = OPEN_END;
    windows.push_back(window);
    return windows.size() - 1;
  endfunction

  // Ticks near a clk_net stop lose their sample if the capture falls in the stop
  task automatic net_stop(input real duration_ns);
    int may_index;
    @(negedge clk_net);
    may_index = open_window(may_drop_windows, $realtime - 5.0 * net_period_ns);
    u_osc_net.stop();
    net_stopped   = 1'b1;
    lost_reported = 1'b0;
    #(duration_ns);
    may_drop_windows[may_index].to_t = $realtime + 3.0 * REF_PERIOD_MAX_NS;
    u_osc_net.start();
    net_stopped    = 1'b0;
    net_start_time = $realtime;
  endtask

  // A tick after the fall of the pin is never captured, nor one less than two tick steps after
  // the release, because clk_net needs two steps of the count before it captures again. From
  // three clk_net cycles and three ticks after the release every tick is captured.
  int net_may_index;
  int net_must_index;

  task automatic net_reset_start();
    net_may_index =
        open_window(may_drop_windows, $realtime - 5.0 * net_period_ns - 3.0 * REF_PERIOD_MAX_NS);
    net_must_index = open_window(must_drop_windows, $realtime + 0.001);
    rst_net_pin_n = 1'b0;
    net_pin_change = $realtime;
  endtask

  task automatic net_reset_end();
    rst_net_pin_n = 1'b1;
    net_pin_change = $realtime;
    must_drop_windows[net_must_index].to_t = $realtime + 2.0 * REF_PERIOD_NS * 0.95;
    may_drop_windows[net_may_index].to_t =
        $realtime + 3.0 * net_period_ns * 1.04 + 3.0 * REF_PERIOD_MAX_NS;
  endtask

  task automatic net_reset_pulse(input real duration_ns);
    net_reset_start();
    #(duration_ns);
    net_reset_end();
  endtask

  task automatic ref_reset_pulse(input real duration_ns);
    rst_ref_pin_n  = 1'b0;
    ref_pin_change = $realtime;
    #(duration_ns);
    rst_ref_pin_n  = 1'b1;
    ref_pin_change = $realtime;
    ref_start_time = $realtime;
  endtask

  task automatic ref_stall(input real duration_ns);
    @(negedge clk_ref);
    u_osc_ref.stop();
    #(duration_ns);
    u_osc_ref.start();
    ref_start_time = $realtime;
  endtask

  // Waits for the falling clk_ref edge that comes ticks_before ticks ahead of a snapshot tick
  task automatic wait_snapshot_tick(input int unsigned ticks_before);
    @(negedge clk_ref);
    while ((ref_k + longint'(ticks_before)) % (1 << SNAP_TICKS_LOG2) != 0) @(negedge clk_ref);
  endtask

  // Traffic phases
  task automatic traffic(input real ref_ppm, input real duration_ns);
    u_osc_ref.set_ppm(ref_ppm);
    run_ns(duration_ns);
  endtask

  initial begin
    string         scenario;
    int unsigned   seed;
    int unsigned   net_mhz;
    real           offset_ns;
    automatic real stop_lengths[6] = '{15.0, 45.0, 100.0, 330.0, 1_000.0, 5_000.0};
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "nominal";
    if (!$value$plusargs("net_mhz=%d", net_mhz)) net_mhz = 125;
    seed             = wtb_seed_pkg::reseed_process("scenario");
    net_valid_stream = 64'hA076_1D64_78BD_642F ^ longint'(seed);
    for (int i = 0; i < HIST_BINS; i++) latency_hist[i] = 0;
    for (int i = 0; i <= CAPTURE_EDGE_LAST; i++) capture_edge_hist[i] = 0;
    set_net_clock(1000 / net_mhz);
    net_sec       = NET_SEC_W'({$urandom, $urandom});
    net_nsec      = NS_PER_SEC - 1'b1 - NET_NSEC_W'($urandom % 40_000);
    net_valid     = 1'b1;
    tick_gray     = '0;
    rst_ref_pin_n = 1'b0;
    rst_net_pin_n = 1'b0;
    $display("scenario %s seed %0d clk_net %0d MHz", scenario, seed, net_mhz);

    // The two resets end in random order
    offset_ns = rand_range(-200.0, 200.0);
    #(300.0);
    if (offset_ns < 0.0) begin
      rst_net_pin_n  = 1'b1;
      net_pin_change = $realtime;
      #(-offset_ns);
      rst_ref_pin_n = 1'b1;
    end else begin
      rst_ref_pin_n = 1'b1;
      #(offset_ns);
      rst_net_pin_n  = 1'b1;
      net_pin_change = $realtime;
    end
    ref_start_time = $realtime;

    case (scenario)
      "nominal": begin
        traffic(0.0, 40_000.0);
        traffic(30_000.0, 30_000.0);
        traffic(-30_000.0, 30_000.0);
      end
      "jitter": begin
        u_osc_ref.set_jitter_bound(250.0);
        u_osc_net.set_jitter_bound(net_period_ns * 25.0);
        traffic(30_000.0, 30_000.0);
        traffic(-30_000.0, 30_000.0);
        u_osc_ref.set_jitter_rms(40.0);
        u_osc_net.set_jitter_rms(net_period_ns * 4.0);
        traffic(30_000.0, 30_000.0);
        u_osc_net.set_ppm(20_000.0);
        traffic(30_000.0, 30_000.0);
      end
      "stop": begin
        u_osc_ref.set_jitter_bound(100.0);
        u_osc_net.set_jitter_bound(net_period_ns * 10.0);
        traffic(30_000.0, 5_000.0);
        foreach (stop_lengths[i]) begin
          net_stop(stop_lengths[i]);
          run_ns(rand_range(2_000.0, 5_000.0));
          net_stop(rand_range(60.0, 3_000.0));
          run_ns(rand_range(2_000.0, 5_000.0));
        end
        traffic(-30_000.0, 5_000.0);
        for (int i = 0; i < 4; i++) begin
          net_stop(rand_range(60.0, 3_000.0));
          run_ns(rand_range(2_000.0, 5_000.0));
        end
        check(lost_measured >= 12, $sformatf("loss measured %0d times", lost_measured));
      end
      "net_reset": begin
        u_osc_ref.set_jitter_bound(100.0);
        traffic(20_000.0, 5_000.0);
        for (int i = 0; i < 12; i++) begin
          run_ns(rand_range(1_000.0, 4_000.0));
          net_reset_pulse(rand_range(3.2 * REF_PERIOD_MAX_NS, 500.0));
        end
        // The pin rises so that clk_net leaves reset in the cycle before a snapshot tick edge
        for (int i = 0; i < 8; i++) begin
          net_reset_start();
          run_ns(200.0);
          wait_snapshot_tick(2);
          run_ns(1.5 * REF_PERIOD_NS - 2.0 * net_period_ns - rand_range(0.0, net_period_ns));
          net_reset_end();
          run_ns(rand_range(1_000.0, 2_000.0));
        end
        traffic(-30_000.0, 5_000.0);
        $display("ticks that had to be dropped after a clk_net reset: %0d", must_drop_kept);
        check(must_drop_kept >= 8, "too few snapshot ticks right after a clk_net reset");
      end
      "ref_reset": begin
        u_osc_ref.set_jitter_bound(100.0);
        for (int i = 0; i < 12; i++) begin
          run_ns(rand_range(1_000.0, 4_000.0));
          ref_reset_pulse(rand_range(3.2 * REF_PERIOD_MAX_NS, 400.0));
        end
        // Resets that start 0 to 7 ticks after a snapshot tick, with its sample in flight
        for (int i = 0; i < 8; i++) begin
          wait_snapshot_tick(0);
          repeat (i) @(negedge clk_ref);
          #(rand_range(0.0, REF_PERIOD_NS));
          ref_reset_pulse(rand_range(3.2 * REF_PERIOD_MAX_NS, 200.0));
          run_ns(rand_range(1_000.0, 2_000.0));
        end
        // Stalls of clk_ref with a sample in flight
        for (int i = 0; i < 8; i++) begin
          wait_snapshot_tick(0);
          repeat (i % 4) @(negedge clk_ref);
          ref_stall(rand_range(10.0, 2_000.0));
          run_ns(rand_range(1_000.0, 2_000.0));
        end
        traffic(30_000.0, 5_000.0);
      end
      "valid": begin
        net_valid_random = 1'b1;
        u_osc_ref.set_jitter_bound(100.0);
        traffic(30_000.0, 30_000.0);
        traffic(-30_000.0, 30_000.0);
      end
      default: begin
        fail($sformatf("unknown scenario %s", scenario));
      end
    endcase
    run_ns(1_000.0);

    $display("samples checked %0d, dropped in disturbances %0d, level checks %0d, lost checks %0d",
             samples_checked, samples_dropped, level_checks, lost_checks);
    $display("capture at clk_net edge 3: %0d, edge 4: %0d after the tick edge",
             capture_edge_hist[3], capture_edge_hist[4]);
    $display("latency in ticks: min %0d max %0d", latency_min, latency_max);
    for (int i = 0; i < HIST_BINS; i++) begin
      if (latency_hist[i] > 0) $display("  %0d ticks: %0d", i, latency_hist[i]);
    end
    if (lost_measured > 0) begin
      $display(
          "clk_net loss measured %0d times, at most %0d clk_ref edges after the last clk_net edge",
          lost_measured, lost_edges_max);
    end
    check(samples_checked > 150, $sformatf("only %0d samples checked", samples_checked));
    check(level_checks > 1000, "too few level checks");

    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED: %0d checks", checks);
    end else begin
      $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
