// Unit test of the cross-check against its own offset and confirmation model
module tb_xcheck;
  import wtb_pkg::*;
  import wtb_seed_pkg::*;

  localparam longint unsigned WATCHDOG_CYCLES = 64'd200_000;
  localparam time_t NS = time_t'(1) << FRAC_W;
  localparam int unsigned PAIR_DELAY = 3;

  int checks = 0;
  int errors = 0;
  longint unsigned cycle = 0;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 40) $display("ERROR: %s (cycle %0d)", what, cycle);
    end
  endtask

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #10000 clk = !clk;

  wtb_cfg_if cfg_if ();
  wtb_snap_if snap_if ();
  wtb_ref_stat_if stat_if ();

  cfg_t cfg;
  time_t sec_time;
  tick_num_t tick_count;
  longint unsigned tick_full = 0;
  logic sec_valid = 1'b1;
  logic restart_tgl = 1'b0;
  logic selftest_valid = 1'b0;
  logic selftest_ready;
  logic selftest_above = 1'b0;
  logic selftest_negative = 1'b0;
  logic selftest_done;
  logic selftest_over;
  logic band_fault;
  logic missing_fault;
  logic excursion_tgl;
  offset_t offset;
  logic offset_valid;
  tick_num_t offset_tick;
  logic offset_on_secondary;

  wtb_xcheck dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg                (cfg_if.dst),
      .snap_in            (snap_if.sink),
      .sec_time           (sec_time),
      .tick_count         (tick_count),
      .sec_valid          (sec_valid),
      .restart_tgl        (restart_tgl),
      .selftest_valid     (selftest_valid),
      .selftest_ready     (selftest_ready),
      .selftest_above     (selftest_above),
      .selftest_negative  (selftest_negative),
      .selftest_done      (selftest_done),
      .selftest_over      (selftest_over),
      .band_fault         (band_fault),
      .missing_fault      (missing_fault),
      .excursion_tgl      (excursion_tgl),
      .offset             (offset),
      .offset_valid       (offset_valid),
      .offset_tick        (offset_tick),
      .offset_on_secondary(offset_on_secondary),
      .stat               (stat_if.xc)
  );

  // Secondary model: 20 ns per tick from a large base
  time_t sec_base = time_t'(64'd5_000_000_000) * NS;

  function automatic time_t sec_at(longint unsigned k);
    return sec_base + time_t'(k) * time_t'(20) * NS;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) tick_full <= 0;
    else tick_full <= tick_full + 1;
  end
  assign tick_count = tick_num_t'(tick_full);
  assign sec_time   = sec_at(tick_full);

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog");
      $fatal(1, "watchdog");
    end
  end

  initial begin
    cfg = cfg_reset();
    cfg_if.active = cfg;
    cfg_if.load = 1'b0;
    snap_if.snap_valid = 1'b0;
    snap_if.snap = '0;
    snap_if.act_code = '0;
    snap_if.ref_gap = 1'b0;
    snap_if.sys_in_reset = 1'b0;
    snap_if.sys_faults = '0;
  end

  // Model
  typedef logic signed [TIME_W-1:0] wide_t;
  bit history[$];
  bit fault_model = 1'b0;
  bit last_over_model = 1'b0;
  bit last_over_known = 1'b1;

  function automatic offset_t model_offset(time_t pri, time_t sec, logic [31:0] latency);
    wide_t exact;
    wide_t floor_q16;
    exact = wide_t'(pri) - wide_t'(sec) - (wide_t'(latency) <<< 16);
    floor_q16 = exact >>> 16;
    if (floor_q16 > wide_t'(64'sh7FFF_FFFF_FFFF)) return offset_t'(48'sh7FFF_FFFF_FFFF);
    if (floor_q16 < -wide_t'(64'sh8000_0000_0000)) return offset_t'(-48'sh8000_0000_0000);
    return offset_t'(floor_q16);
  endfunction

  function automatic bit model_over(offset_t value, logic [31:0] band);
    longint magnitude;
    magnitude = value < 0 ? -longint'(value) : longint'(value);
    return magnitude > longint'(band);
  endfunction

  function automatic void model_pair(bit over);
    int count;
    int window;
    history.push_front(over);
    while (history.size() > 8) void'(history.pop_back());
    count  = 0;
    window = int'(cfg.xc_m);
    for (int i = 0; i < window && i < history.size(); i++) count += history[i];
    if (count >= int'(cfg.xc_n)) fault_model = 1'b1;
    else if (count == 0 && history.size() >= window) fault_model = 1'b0;
  endfunction

  // Self-test injections in every free cycle while a stream runs. An above injection is one
  // LSB outside the band in force and must be outside, a below one one LSB inside.
  bit st_stream = 1'b0;
  bit st_stuck = 1'b0;
  bit st_expected[$];
  int st_taken = 0;
  int st_outside = 0;
  int st_delayed = 0;

  initial begin
    void'(reseed_process("injections", 1));
    forever begin
      @(negedge clk);
      if (st_stream) begin
        selftest_valid    <= 1'b1;
        selftest_above    <= $urandom_range(0, 1) == 1;
        selftest_negative <= $urandom_range(0, 1) == 1;
      end else begin
        selftest_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (selftest_done) begin
        check(st_expected.size() > 0, "self-test answer without an injection");
        if (st_expected.size() > 0) begin
          check(selftest_over == st_expected[0], $sformatf(
                "self-test answer %b, expected %b", selftest_over, st_expected[0]));
          void'(st_expected.pop_front());
        end
      end
      if (selftest_valid && selftest_ready) begin
        st_expected.push_back(selftest_above && !st_stuck);
        st_taken++;
        st_outside += selftest_above;
      end
      if (selftest_valid && !selftest_ready) st_delayed++;
      check(selftest_ready == !dut.pair_q, "self-test waits only for a pair compare");
    end
  end

  // Send a pair for the next snapshot tick with primary = secondary + latency + gap
  longint unsigned last_pair_cycle = 0;
  bit              restart_with_pair = 1'b0;

  task automatic send_pair(input wide_t gap, input bit span, input bit usable,
                           output offset_t expected);
    longint unsigned k;
    time_t pri;
    @(posedge clk);
    while (tick_full[3:0] != 0) @(posedge clk);
    k = tick_full;
    pri = time_t'(wide_t'(sec_at(k)) + (wide_t'(cfg.xc_latency) <<< 16) + gap);
    expected = model_offset(pri, sec_at(k), cfg.xc_latency);
    repeat (PAIR_DELAY) @(posedge clk);
    #1;
    snap_if.snap.tick = tick_num_t'(k);
    snap_if.snap.pri_time = pri;
    snap_if.snap.span = span;
    snap_if.snap.on_secondary = 1'b0;
    snap_if.snap_valid = 1'b1;
    if (restart_with_pair) begin
      restart_tgl = !restart_tgl;
      history.delete();
      fault_model = 1'b0;
      last_over_known = 1'b0;
    end
    last_pair_cycle = cycle;
    @(posedge clk);
    #1;
    snap_if.snap_valid = 1'b0;
    if (usable && !span) model_pair(model_over(expected, cfg.xc_band));
    // result two cycles later
    @(posedge clk);
    #1;
    if (usable && !span) begin
      check(offset_valid, "offset valid for a usable pair");
      check(offset == expected, $sformatf("offset %0d, model %0d", offset, expected));
      check(offset_tick == tick_num_t'(k), "offset tick");
      last_over_model = model_over(expected, cfg.xc_band);
      last_over_known = 1'b1;
    end else begin
      check(!offset_valid, "no offset for an ignored pair");
    end
    // status bit 2 follows the last usable pair and ignores the others
    if (last_over_known) begin
      check(stat_if.xc_status[2] == last_over_model, $sformatf(
            "last pair over the band %b, model %b", stat_if.xc_status[2], last_over_model));
    end
    @(posedge clk);
    #1;
    check(band_fault == fault_model, $sformatf("band fault %b, model %b", band_fault, fault_model));
  endtask

  // gap in offset LSBs (2^-16 ns) and in whole ns
  function automatic wide_t q16(longint value);
    return wide_t'(value) <<< 16;
  endfunction

  function automatic wide_t ns(longint value);
    return wide_t'(value) <<< FRAC_W;
  endfunction

  offset_t expected;
  bit      tgl_before;

  initial begin
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // status out of reset: no pair seen, pairs being ignored, no fault
    check(stat_if.xc_status == 8'h08, $sformatf("status %h after the reset", stat_if.xc_status));

    // Everything below runs with an injection in every cycle without a pair, so the pair
    // checks also show that injections stay out of the history, the fault and the outputs
    st_stream = 1'b1;

    // the first two pairs after the reset are ignored
    send_pair('0, 1'b0, 1'b0, expected);
    send_pair('0, 1'b0, 1'b0, expected);

    // band edges: exactly at the band, one LSB over, on both sides
    cfg.xc_n = 4'd1;
    cfg.xc_m = 4'd1;
    cfg_if.active = cfg;
    send_pair(q16(longint'(cfg.xc_band)), 1'b0, 1'b1, expected);
    check(!band_fault, "offset exactly at the band is in band");
    send_pair(q16(longint'(cfg.xc_band) + 1), 1'b0, 1'b1, expected);
    check(band_fault, "one LSB over the band confirms with 1 of 1");
    send_pair(ns(0), 1'b0, 1'b1, expected);
    send_pair(-q16(longint'(cfg.xc_band)), 1'b0, 1'b1, expected);
    check(!band_fault, "offset exactly at minus the band is in band");
    send_pair(-q16(longint'(cfg.xc_band) + 1), 1'b0, 1'b1, expected);
    check(band_fault, "one LSB under minus the band");
    // fraction below the offset LSB rounds toward minus infinity
    send_pair(ns(5) + 123, 1'b0, 1'b1, expected);
    send_pair(-ns(5) - 123, 1'b0, 1'b1, expected);

    // 2 of 3 with hysteresis
    cfg.xc_n = 4'd2;
    cfg.xc_m = 4'd3;
    cfg_if.active = cfg;
    for (int i = 0; i < 4; i++) send_pair(ns(0), 1'b0, 1'b1, expected);
    check(!band_fault, "clear after three in-band pairs");
    send_pair(ns(600), 1'b0, 1'b1, expected);
    check(!band_fault, "one of three is not confirmed");
    send_pair(ns(0), 1'b0, 1'b1, expected);
    send_pair(ns(-600), 1'b0, 1'b1, expected);
    check(band_fault, "two of three confirm");
    send_pair(ns(0), 1'b0, 1'b1, expected);
    send_pair(ns(0), 1'b0, 1'b1, expected);
    check(band_fault, "held until three pairs in band");
    send_pair(ns(0), 1'b0, 1'b1, expected);
    check(!band_fault, "cleared after three pairs in band");

    // span pairs stay out of the history
    send_pair(ns(900), 1'b1, 1'b0, expected);
    send_pair(ns(900), 1'b1, 1'b0, expected);
    check(!band_fault, "span pairs are ignored");

    // saturation both ways
    send_pair(wide_t'(1) <<< 80, 1'b0, 1'b1, expected);
    check(offset == offset_t'(48'sh7FFF_FFFF_FFFF), "positive saturation");
    send_pair(-(wide_t'(1) <<< 80), 1'b0, 1'b1, expected);
    check(offset == offset_t'(-48'sh8000_0000_0000), "negative saturation");

    // A restart clears the history and the fault, and the next pair is ignored. The pair of
    // a re-phase tick has no span and can also arrive in the restart's own cycle. It stays out
    // of the history then, and so does the pair after it.
    for (int with_pair = 0; with_pair < 2; with_pair++) begin
      if (with_pair != 0) begin
        send_pair(ns(900), 1'b0, 1'b1, expected);
        send_pair(ns(-900), 1'b0, 1'b1, expected);
      end
      check(band_fault, "fault set before the restart");
      tgl_before = excursion_tgl;
      if (with_pair != 0) begin
        restart_with_pair = 1'b1;
        send_pair(ns(900), 1'b0, 1'b0, expected);
        restart_with_pair = 1'b0;
        check(excursion_tgl == tgl_before, "no excursion from the pair in the restart cycle");
      end else begin
        @(negedge clk);
        restart_tgl = !restart_tgl;
        repeat (2) @(posedge clk);
        #1;
        history.delete();
        fault_model = 1'b0;
        last_over_known = 1'b0;
      end
      check(!band_fault, "restart clears the band fault");
      send_pair(ns(900), 1'b0, 1'b0, expected);
      check(excursion_tgl == tgl_before, "no excursion from the pair after a restart");
      send_pair(ns(900), 1'b0, 1'b1, expected);
      check(excursion_tgl != tgl_before, "excursion toggles on a pair outside the band");
      send_pair(ns(0), 1'b0, 1'b1, expected);
      send_pair(ns(0), 1'b0, 1'b1, expected);
      send_pair(ns(0), 1'b0, 1'b1, expected);
    end

    // A new band applies to the injections of the next cycle
    cfg.xc_band = 32'h0000_0001;
    cfg_if.active = cfg;
    repeat (20) @(posedge clk);
    #1;
    cfg.xc_band = 32'hFFFF_FFFF;
    cfg_if.active = cfg;
    repeat (20) @(posedge clk);
    #1;
    cfg = cfg_reset();
    cfg_if.active = cfg;
    repeat (3) @(posedge clk);

    // A stuck band compare answers the injections wrongly, and real pairs see it too
    #1;
    force dut.over_band = 1'b0;
    st_stuck = 1'b1;
    repeat (10) @(posedge clk);
    #1;
    st_stream = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    st_stuck = 1'b0;
    release dut.over_band;
    $display("self-test: %0d injections taken, %0d outside, %0d held for a pair", st_taken,
             st_outside, st_delayed);
    check(st_taken > 300 && st_outside > 100 && st_delayed > 10,
          "injections of both kinds, some held behind a pair");
    check(st_expected.size() == 0, "every injection answered");
    send_pair(ns(0), 1'b0, 1'b1, expected);

    // missing pair: none within 20 ticks of the previous one
    begin
      longint unsigned rise;
      rise = 0;
      for (int i = 0; i < 40 && rise == 0; i++) begin
        @(posedge clk);
        #1;
        if (missing_fault) rise = cycle;
      end
      $display("missing pair fault %0d ticks after the last pair", rise - last_pair_cycle);
      check(rise - last_pair_cycle == 21, "missing pair raised 21 ticks after the last pair");
      send_pair(ns(0), 1'b0, 1'b1, expected);
      check(!missing_fault, "missing pair cleared by a pair");
    end

    $display("%0d checks, %0d errors", checks, errors);
    if (checks == 0 || errors != 0) begin
      $display("TEST FAILED: xcheck");
      $fatal(1, "failed");
    end
    $display("TEST PASSED: xcheck");
    $finish;
  end

endmodule
