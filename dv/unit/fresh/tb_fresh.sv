// Unit testbench of the freshness monitors, one scenario per +test=NAME
module tb_fresh;
  import wtb_pkg::*;
  import fresh_model_pkg::*;
  import wtb_seed_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400_000;
  localparam int unsigned HISTORY = 12;
  // History index k holds the model state of k + 1 cycles before the cycle being checked
  localparam int unsigned WINDOW_FIRST = 3;
  localparam int unsigned WINDOW_LAST = 7;
  localparam int unsigned EVENT_LATENCY_MIN = 5;
  localparam int unsigned EVENT_LATENCY_MAX = 8;
  localparam int unsigned LATE_LATENCY_MIN = 4;
  localparam int unsigned LATE_LATENCY_MAX = 7;
  localparam int unsigned STEP_HOLD = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // Time is counted in cycles, so the clock period is arbitrary
  always #1 clk = ~clk;

  // DUT
  wtb_cfg_if cfg_if ();

  cfg_t                          cfg;
  cfg_t                          cfg_next;
  logic                          rst_next = 1'b0;
  logic                          valid_next = 1'b1;
  logic                          step_next = 1'b0;
  logic [     FRESH_N-1:0]       alarm_prev = '0;
  // Alarms seen high in any cycle since a test cleared this
  logic [     FRESH_N-1:0]       alarm_seen = '0;
  logic [            63:0]       now = '0;
  logic [            63:0]       now_jump = '0;
  logic                          tb_valid = 1'b1;
  logic                          step_apply = 1'b0;
  logic [     FRESH_N-1:0]       heartbeat = '0;
  logic [     FRESH_N-1:0]       evt_tgl = '0;
  logic [ (FRESH_N*8)-1:0]       evt_seq = '0;
  logic [(FRESH_N*32)-1:0]       evt_crc = '0;
  logic [     FRESH_N-1:0]       alarm;
  logic [            31:0]       status;
  logic [     FRESH_N-1:0][31:0] last;

  assign cfg_if.active = cfg;
  assign cfg_if.load   = 1'b0;

  wtb_fresh dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg_if),
      .now       (now),
      .tb_valid  (tb_valid),
      .step_apply(step_apply),
      .heartbeat (heartbeat),
      .evt_tgl   (evt_tgl),
      .evt_seq   (evt_seq),
      .evt_crc   (evt_crc),
      .alarm     (alarm),
      .status    (status),
      .last      (last)
  );

  // Visits of the checker lanes: the model reopens an interval after a suspension at the
  // channel's next visit, as the unit does
  logic [FRESH_N-1:0] visits;

  for (genvar g = 0; g < FRESH_N; g++) begin : g_visit
    assign visits[g] = dut.g_chan[g].u_chan.take;
  end

  // Model and scoreboard state
  chan_model          models                [FRESH_N];
  chan_view_t         expect_hist           [FRESH_N] [HISTORY];
  chan_view_t         pre_hist              [FRESH_N] [HISTORY];
  bit                 restart_hist          [FRESH_N] [HISTORY];
  bit                 watch                 [FRESH_N];
  logic               pin_meta              [FRESH_N];
  logic               pin_sync              [FRESH_N];
  logic               pin_prev              [FRESH_N];
  int unsigned        cycle = 0;
  int unsigned        since_reset = 0;
  int unsigned        hold_left = 0;
  int unsigned        checks = 0;
  int unsigned        errors = 0;
  int unsigned        compares = 0;
  // Cycles in which a channel showed the alarm of an interval that its closing event ended
  int unsigned        pulses_seen = 0;

  // Alarm latency bookkeeping
  int                 model_rise            [FRESH_N];
  bit                 model_rise_late       [FRESH_N];
  int unsigned        latency_seen = 0;
  int unsigned        latency_max_event = 0;
  int unsigned        latency_max_late = 0;
  int unsigned        cause_count           [      5];

  // Stimulus of the coming cycle
  bit                 hb_next               [FRESH_N];
  bit                 tgl_next              [FRESH_N];
  logic        [ 7:0] seq_next              [FRESH_N];
  logic        [31:0] crc_next              [FRESH_N];
  bit                 overrun_next          [FRESH_N];

  string              test;
  int unsigned        seed;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("[%0d] ERROR: %s", cycle, what);
    end
  endfunction

  function automatic chan_view_t dut_view(int c);
    chan_view_t v;
    v.alarm = status[c];
    v.armed = status[FRESH_N+c];
    v.cause = last[c][20:16];
    v.repeats = last[c][15:8];
    v.last_seq = last[c][7:0];
    return v;
  endfunction

  // The DUT must show one of the model states of 4 to 8 cycles ago
  function automatic void compare_channel(int c);
    chan_view_t v;
    bit found;
    int unsigned first_k;
    int unsigned last_k;
    v = dut_view(c);
    check(alarm[c] == status[c], $sformatf("ch%0d fault level differs from FRESH_STATUS", c));
    check(last[c][31:21] == '0 && status[31:16] == '0, "reserved bits set");
    last_k  = WINDOW_LAST;
    // A restart clears the channel in the cycle after the load
    first_k = WINDOW_FIRST;
    for (int k = 0; k <= last_k; k++) if (restart_hist[c][k]) first_k = 0;
    found = 0;
    for (int k = first_k; k <= last_k; k++) begin
      found |= (expect_hist[c][k] == v) || (pre_hist[c][k] == v);
    end
    compares++;
    check(found, $sformatf(
          "ch%0d DUT alarm %0b armed %0b cause %05b repeats %0d seq %0d, model 4 cycles ago alarm %0b armed %0b cause %05b repeats %0d seq %0d",
          c,
          v.alarm,
          v.armed,
          v.cause,
          v.repeats,
          v.last_seq,
          expect_hist[c][WINDOW_FIRST].alarm,
          expect_hist[c][WINDOW_FIRST].armed,
          expect_hist[c][WINDOW_FIRST].cause,
          expect_hist[c][WINDOW_FIRST].repeats,
          expect_hist[c][WINDOW_FIRST].last_seq
          ));
  endfunction

  function automatic void latency_check(int c);
    int unsigned latency;
    if (model_rise[c] >= 0 && alarm[c] && !alarm_prev[c]) begin
      latency = cycle - model_rise[c];
      latency_seen++;
      if (model_rise_late[c]) begin
        if (latency > latency_max_late) latency_max_late = latency;
        check(latency >= LATE_LATENCY_MIN && latency <= LATE_LATENCY_MAX, $sformatf(
              "ch%0d late alarm after %0d cycles", c, latency));
      end else begin
        if (latency > latency_max_event) latency_max_event = latency;
        check(latency >= EVENT_LATENCY_MIN && latency <= EVENT_LATENCY_MAX, $sformatf(
              "ch%0d event alarm after %0d cycles", c, latency));
      end
      model_rise[c] = -1;
    end
  endfunction

  function automatic void clear_history(int c);
    for (int k = 0; k < HISTORY; k++) begin
      expect_hist[c][k] = '0;
      pre_hist[c][k] = '0;
      restart_hist[c][k] = 0;
    end
    model_rise[c] = -1;
  endfunction

  // Model of one cycle, with the inputs driven for it
  function automatic void model_cycle();
    bit suspended;
    bit seen;
    bit was_alarm;
    bit event_in;
    chan_event_t evt;
    suspended = !tb_valid || step_apply || hold_left != 0;
    for (int c = 0; c < FRESH_N; c++) begin
      seen = pin_sync[c] != pin_prev[c];
      pin_prev[c] = pin_sync[c];
      pin_sync[c] = pin_meta[c];
      pin_meta[c] = evt_tgl[c];
      event_in = cfg.fresh[c].heartbeat ? heartbeat[c] : seen;
      evt.heartbeat = cfg.fresh[c].heartbeat;
      evt.seq = evt_seq[8*c+:8];
      evt.crc = evt_crc[32*c+:32];
      evt.overrun = overrun_next[c];
      was_alarm = models[c].alarm;
      models[c].step(cfg.fresh[c], now, suspended, event_in, evt, visits[c]);
      if (!was_alarm && models[c].alarm) begin
        model_rise[c] = cycle;
        model_rise_late[c] = models[c].cause[1];
        for (int b = 0; b < 5; b++) if (models[c].cause[b]) cause_count[b]++;
      end else if (!models[c].alarm) begin
        model_rise[c] = -1;
      end
      for (int k = HISTORY - 1; k > 0; k--) begin
        expect_hist[c][k] = expect_hist[c][k-1];
        pre_hist[c][k] = pre_hist[c][k-1];
        restart_hist[c][k] = restart_hist[c][k-1];
      end
      expect_hist[c][0] = models[c].view();
      pre_hist[c][0] = models[c].pre_event;
      restart_hist[c][0] = models[c].restarted;
    end
    if (step_apply) hold_left = STEP_HOLD - 1;
    else if (hold_left != 0) hold_left--;
  endfunction

  // +trace=C +trace_from=N +trace_to=M prints the model of channel C and the DUT view in each
  // cycle of that range
  int trace_ch = -1;
  int unsigned trace_from = 0;
  int unsigned trace_to = 0;

  // Channel internals for the trace
  logic        [FRESH_N-1:0] dbg_late;
  logic        [FRESH_N-1:0] dbg_slot_valid;
  logic        [FRESH_N-1:0] dbg_slot_late;
  logic        [FRESH_N-1:0] dbg_open;
  logic        [FRESH_N-1:0] dbg_broken;
  logic        [FRESH_N-1:0] dbg_pulse;
  logic [63:0]               dbg_open_stamp [FRESH_N];
  logic [63:0]               dbg_iv_stamp   [FRESH_N];

  for (genvar g = 0; g < FRESH_N; g++) begin : g_dbg
    assign dbg_late[g] = dut.g_chan[g].u_chan.late;
    assign dbg_slot_valid[g] = dut.g_chan[g].u_chan.slot_q.evt.valid;
    assign dbg_slot_late[g] = dut.g_chan[g].u_chan.slot_q.evt.late;
    assign dbg_open[g] = dut.g_chan[g].u_chan.state_q.open;
    assign dbg_broken[g] = dut.g_chan[g].u_chan.broken_q;
    assign dbg_pulse[g] = dut.g_chan[g].u_chan.pulse_q;
    assign dbg_open_stamp[g] = dut.g_chan[g].u_chan.state_q.open_stamp;
    assign dbg_iv_stamp[g] = dut.g_chan[g].u_chan.iv_stamp_q;
  end

  function automatic void trace_cycle();
    chan_view_t v;
    if (trace_ch < 0 || cycle < trace_from || cycle > trace_to) return;
    v = dut_view(trace_ch);
    $write("[%0d] ch%0d now %0d min %0d max %0d en %0b | ", cycle, trace_ch, now,
           cfg.fresh[trace_ch].min_interval, cfg.fresh[trace_ch].max_interval,
           cfg.fresh[trace_ch].enable);
    $display("unit take %0b late %0b slot %0b/%0b open %0b stamp %0d iv %0d broken %0b pulse %0b",
             visits[trace_ch], dbg_late[trace_ch], dbg_slot_valid[trace_ch],
             dbg_slot_late[trace_ch], dbg_open[trace_ch], dbg_open_stamp[trace_ch],
             dbg_iv_stamp[trace_ch], dbg_broken[trace_ch], dbg_pulse[trace_ch]);
    $write("[%0d] ch%0d model open %0b stamp %0d limits %0d/%0d broken %0b event %0b ", cycle,
           trace_ch, models[trace_ch].open, models[trace_ch].open_stamp,
           models[trace_ch].min_limit, models[trace_ch].max_limit, models[trace_ch].broken,
           models[trace_ch].evt_seen);
    $display("suspended %0b alarm %0b cause %05b seq %0d repeats %0d | unit alarm %0b cause %05b seq %0d repeats %0d",
             models[trace_ch].susp_seen, models[trace_ch].alarm, models[trace_ch].cause,
             models[trace_ch].last_seq, models[trace_ch].repeats, v.alarm, v.cause, v.last_seq,
             v.repeats);
  endfunction

  // One clk_sys cycle: check what the DUT shows, then drive and model the next inputs
  task automatic next_cycle(int unsigned ns_advance = 3);
    @(negedge clk);
    cycle++;
    rst_n = rst_next;
    cfg = cfg_next;
    tb_valid = valid_next;
    step_apply = step_next;
    step_next = 1'b0;
    if (rst_n) since_reset++;
    if (rst_n && since_reset > HISTORY) begin
      for (int c = 0; c < FRESH_N; c++) begin
        if (watch[c]) begin
          compare_channel(c);
          latency_check(c);
        end
      end
    end
    alarm_prev = alarm;
    alarm_seen |= alarm;
    for (int c = 0; c < FRESH_N; c++) if (dbg_pulse[c]) pulses_seen++;
    for (int c = 0; c < FRESH_N; c++) begin
      heartbeat[c] = hb_next[c];
      if (tgl_next[c]) evt_tgl[c] = ~evt_tgl[c];
      evt_seq[8*c+:8] = seq_next[c];
      evt_crc[32*c+:32] = crc_next[c];
      hb_next[c] = 0;
      tgl_next[c] = 0;
    end
    // Jumps are added here, ahead of the model, because the model has already taken the time
    // of the cycle when a test writes one
    if (tb_valid) now = now + 64'(ns_advance);
    now = now + now_jump;
    now_jump = '0;
    if (rst_n) begin
      model_cycle();
      trace_cycle();
    end else begin
      for (int c = 0; c < FRESH_N; c++) begin
        models[c].reset();
        clear_history(c);
        pin_meta[c] = 0;
        pin_sync[c] = 0;
        pin_prev[c] = 0;
      end
      hold_left = 0;
    end
    for (int c = 0; c < FRESH_N; c++) overrun_next[c] = 0;
  endtask

  // An event of channel c: a heartbeat in the coming cycle, or the bus now and the toggle two
  // cycles later, so that the bus is stable around the toggle
  task automatic send(int c, logic [7:0] seq, logic [31:0] crc);
    if (cfg_next.fresh[c].heartbeat) begin
      hb_next[c] = 1;
    end else begin
      seq_next[c] = seq;
      crc_next[c] = crc;
    end
  endtask

  // Channel scripts: gaps in cycles between events, with sequence and CRC steps
  typedef struct {
    int unsigned gap;
    int unsigned seq_step;
    bit          crc_same;
  } script_item_t;

  script_item_t        scripts   [FRESH_N] [$];
  int unsigned         wait_left [FRESH_N];
  int unsigned         tgl_delay [FRESH_N];
  logic         [ 7:0] script_seq[FRESH_N];
  logic         [31:0] script_crc[FRESH_N];
  event_source         sources   [FRESH_N];
  bit                  use_source[FRESH_N];
  int unsigned         park_left [FRESH_N];

  // Advance the scripts and sources by one cycle
  task automatic run_sources();
    logic [ 7:0] seq;
    logic [31:0] crc;
    for (int c = 0; c < FRESH_N; c++) begin
      if (tgl_delay[c] != 0) begin
        tgl_delay[c]--;
        if (tgl_delay[c] == 0) tgl_next[c] = 1;
      end
      if (use_source[c]) begin
        if (sources[c].tick(seq, crc)) begin
          send(c, seq, crc);
          if (!cfg_next.fresh[c].heartbeat) tgl_delay[c] = 2;
        end
      end else if (scripts[c].size() != 0) begin
        if (wait_left[c] == 0) wait_left[c] = scripts[c][0].gap;
        wait_left[c]--;
        if (wait_left[c] == 0) begin
          script_seq[c] += 8'(scripts[c][0].seq_step);
          if (!scripts[c][0].crc_same) script_crc[c] = $urandom();
          send(c, script_seq[c], script_crc[c]);
          if (!cfg_next.fresh[c].heartbeat) tgl_delay[c] = 2;
          void'(scripts[c].pop_front());
          if (scripts[c].size() == 0) park_left[c] = 12;
        end
      end
      // A finished script disables its channel before the deadline of the last interval
      if (park_left[c] != 0) begin
        park_left[c]--;
        if (park_left[c] == 0) cfg_next.fresh[c].enable = 1'b0;
      end
    end
  endtask

  task automatic run(int unsigned cycles, int unsigned ns_advance = 3);
    repeat (cycles) begin
      run_sources();
      next_cycle(ns_advance);
    end
  endtask

  function automatic void add_gaps(int c, int unsigned gap, int unsigned count,
                                   int unsigned seq_step = 1, bit crc_same = 0);
    repeat (count) scripts[c].push_back('{gap, seq_step, crc_same});
  endfunction

  function automatic void set_chan(int c, bit enable, bit hb, bit seq_check,
                                   logic [31:0] min_interval, logic [31:0] max_interval,
                                   logic [7:0] crc_limit);
    cfg_next.fresh[c].enable = enable;
    cfg_next.fresh[c].heartbeat = hb;
    cfg_next.fresh[c].seq_check = seq_check;
    cfg_next.fresh[c].min_interval = min_interval;
    cfg_next.fresh[c].max_interval = max_interval;
    cfg_next.fresh[c].crc_limit = crc_limit;
  endfunction

  // The pins return low in reset. A pin left high would give an edge as the reset ends, and a
  // source event right behind it would break the port rule.
  task automatic reset_dut(int unsigned cycles);
    rst_next = 1'b0;
    since_reset = 0;
    repeat (cycles) run(1);
    evt_tgl = '0;
    rst_next = 1'b1;
  endtask

  function automatic void expect_cause(int b, string what);
    check(cause_count[b] != 0, $sformatf("no %s alarm was raised", what));
  endfunction

  `include "tb_fresh_tests.svh"

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "limits";
    if ($value$plusargs("trace=%d", trace_ch)) begin
      if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = 0;
      if (!$value$plusargs("trace_to=%d", trace_to)) trace_to = trace_from + 100;
    end
    seed = reseed_process("test");
    cfg = cfg_reset();
    cfg_next = cfg;
    for (int c = 0; c < FRESH_N; c++) begin
      models[c] = new();
      sources[c] = new();
      watch[c] = 1;
      use_source[c] = 0;
      wait_left[c] = 0;
      tgl_delay[c] = 0;
      park_left[c] = 0;
      script_seq[c] = '0;
      script_crc[c] = '0;
      hb_next[c] = 0;
      tgl_next[c] = 0;
      seq_next[c] = '0;
      crc_next[c] = '0;
      overrun_next[c] = 0;
      pin_meta[c] = 0;
      pin_sync[c] = 0;
      pin_prev[c] = 0;
      clear_history(c);
    end
    foreach (cause_count[b]) cause_count[b] = 0;
    reset_dut(4);
    case (test)
      "limits":      test_limits();
      "reconfig":    test_reconfig();
      "timebase":    test_timebase();
      "resets":      test_resets();
      "overrun":     test_overrun();
      "random":      test_random();
      "late_loosen": test_late_loosen();
      default:       check(0, $sformatf("unknown test %s", test));
    endcase
    run(HISTORY + 4);
    check(compares > 1000, $sformatf("only %0d compares", compares));
    if (errors == 0) begin
      $write("TEST PASSED: %s, %0d checks, %0d alarm latencies (event max %0d, late max %0d)", test,
             checks, latency_seen, latency_max_event, latency_max_late);
      $display(", %0d one-cycle alarms", pulses_seen);
    end else begin
      $display("TEST FAILED: %s, %0d of %0d checks failed", test, errors, checks);
    end
    $finish;
  end

  // Cycle watchdog
  int unsigned edges = 0;

  always @(posedge clk) begin
    edges++;
    if (edges > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", edges);
      $fatal(1, "watchdog");
    end
  end

endmodule
