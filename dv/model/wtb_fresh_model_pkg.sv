// Reference model of the freshness channels
package wtb_fresh_model_pkg;

  localparam int FRESH_CHANNELS = 8;

  // FRESH_CTRL fields
  localparam int FRESH_ENABLE = 0;
  localparam int FRESH_HEARTBEAT = 1;
  localparam int FRESH_SEQ_CHECK = 2;

  // Cause bits of FRESH_LAST
  localparam int CAUSE_EARLY = 0;
  localparam int CAUSE_LATE = 1;
  localparam int CAUSE_SEQUENCE = 2;
  localparam int CAUSE_FROZEN = 3;
  localparam int CAUSE_OVERRUN = 4;

  typedef struct {
    logic [31:0] min_ns;
    logic [31:0] max_ns;
    logic [31:0] ctrl;
  } fresh_cfg_t;

  // What one event does, as the model predicts it
  typedef struct {
    bit       timing_only;
    bit       alarm;
    bit [3:0] cause;
    // the interval lies within the model's tolerance of a limit, so the timing causes are open
    bit       interval_open;
  } fresh_verdict_t;

  function automatic fresh_cfg_t fresh_cfg_reset();
    fresh_cfg_t cfg;
    cfg.min_ns = 32'h0;
    cfg.max_ns = 32'hFFFF_FFFF;
    cfg.ctrl = 32'h0000_0400;
    return cfg;
  endfunction

  class fresh_channel_model;
    fresh_cfg_t cfg;
    // limits of the open interval, loosened by every load that falls into it
    longint     interval_min;
    longint     interval_max;
    bit         interval_running;
    bit         no_early;
    bit         no_timing;
    bit         suspended;
    bit         opened;
    bit         judged;
    longint     last_ns;
    logic [7:0] last_seq;
    logic [7:0] shown_seq;
    logic [31:0] last_crc;
    int         repeats;
    bit         alarm;
    bit [4:0]   cause;
    // the alarm, or the timing causes collected with it, are not predicted exactly
    bit         open;
    bit         causes_open;
    // output time of the last event, whose judgement lands a few cycles later
    longint     event_ns;
    // timestamps are whole ns of the output, so an interval is known to within one ns either way
    longint     tolerance_ns;
    // A load is seen in clk_sys a few cycles away from where the testbench places it, so an
    // interval with an end that close to the load may be judged by the old, the new or the
    // looser limits.
    longint     load_margin_ns;
    longint     load_ns;
    longint     old_min;
    longint     old_max;
    // set for an interval that contains a failover, whose discontinuity is up to 40 ns
    longint     extra_tolerance_ns;

    function new();
      tolerance_ns = 1;
      load_margin_ns = 60;
      load_ns = -1_000_000_000;
      extra_tolerance_ns = 0;
      cfg = fresh_cfg_reset();
      suspended = 1'b0;
      restart();
    endfunction

    function void restart();
      interval_running = 1'b0;
      no_early = 1'b0;
      no_timing = 1'b0;
      opened = 1'b0;
      judged = 1'b0;
      last_ns = 0;
      last_seq = 8'h0;
      shown_seq = 8'h0;
      last_crc = 32'h0;
      repeats = 0;
      alarm = 1'b0;
      cause = 5'h0;
      open = 1'b0;
      causes_open = 1'b0;
      event_ns = -1_000_000_000;
      interval_min = longint'(cfg.min_ns);
      interval_max = longint'(cfg.max_ns);
    endfunction

    function bit enabled();
      return cfg.ctrl[FRESH_ENABLE];
    endfunction

    function int crc_limit();
      return int'(cfg.ctrl[15:8]);
    endfunction

    // A configuration load. Enabling a channel or changing its heartbeat bit restarts it, and an
    // interval already running is judged against the looser of the limits it has seen.
    function void load(fresh_cfg_t next, longint now_ns);
      bit restart_needed;
      restart_needed = !enabled() || !next.ctrl[FRESH_ENABLE] ||
          (next.ctrl[FRESH_HEARTBEAT] != cfg.ctrl[FRESH_HEARTBEAT]);
      old_min = longint'(cfg.min_ns);
      old_max = longint'(cfg.max_ns);
      load_ns = now_ns;
      cfg = next;
      if (restart_needed) begin
        restart();
        return;
      end
      if (longint'(next.min_ns) < interval_min) interval_min = longint'(next.min_ns);
      if (longint'(next.max_ns) > interval_max) interval_max = longint'(next.max_ns);
    endfunction

    function void open_interval(longint now_ns);
      interval_running = 1'b1;
      last_ns = now_ns;
      interval_min = longint'(cfg.min_ns);
      interval_max = longint'(cfg.max_ns);
      no_early = 1'b0;
      no_timing = 1'b0;
      extra_tolerance_ns = 0;
    endfunction

    // An event seen at output time now_ns, from the toggle or from a heartbeat write
    function fresh_verdict_t event_seen(longint now_ns, logic [7:0] seq, logic [31:0] crc, bit heartbeat);
      fresh_verdict_t verdict;
      longint interval;
      longint tolerance;
      bit [4:0] failed;
      verdict = '{default: 0};
      if (!enabled() || heartbeat != cfg.ctrl[FRESH_HEARTBEAT]) return verdict;
      event_ns = now_ns;
      // the opening event is judged without a check, and it shows in the registers
      if (!opened) begin
        opened = 1'b1;
        judged = 1'b1;
        verdict.timing_only = 1'b1;
        last_seq = heartbeat ? last_seq + 8'd1 : seq;
        shown_seq = last_seq;
        last_crc = crc;
        repeats = 0;
        if (!suspended) open_interval(now_ns);
        verdict.alarm = alarm;
        verdict.interval_open = open;
        return verdict;
      end
      failed = 5'h0;
      if (interval_running && !no_timing && !suspended) begin
        interval = now_ns - last_ns;
        tolerance = tolerance_ns + extra_tolerance_ns;
        if (interval < interval_min && !no_early) failed[CAUSE_EARLY] = 1'b1;
        if (interval > interval_max) failed[CAUSE_LATE] = 1'b1;
        if ((!no_early && labs(interval - interval_min) <= tolerance) || labs(interval - interval_max) <= tolerance)
          verdict.interval_open = 1'b1;
        if (labs(last_ns - load_ns) <= load_margin_ns || labs(now_ns - load_ns) <= load_margin_ns) begin
          if (failed[1:0] != timing_causes(interval, longint'(cfg.min_ns), longint'(cfg.max_ns)) ||
              failed[1:0] != timing_causes(interval, old_min, old_max))
            verdict.interval_open = 1'b1;
        end
      end
      if (heartbeat) begin
        last_seq = last_seq + 8'd1;
        repeats = 0;
      end else begin
        if (cfg.ctrl[FRESH_SEQ_CHECK] && seq != last_seq + 8'd1) failed[CAUSE_SEQUENCE] = 1'b1;
        if (crc == last_crc) repeats = (repeats < 255) ? repeats + 1 : 255;
        else repeats = 0;
        if (repeats > crc_limit()) failed[CAUSE_FROZEN] = 1'b1;
        last_seq = seq;
        last_crc = crc;
      end
      judged = 1'b1;
      shown_seq = last_seq;
      if (failed != 5'h0) begin
        alarm = 1'b1;
        cause |= failed;
      end else begin
        alarm = 1'b0;
        cause = 5'h0;
      end
      // an event in the suspension opens no interval
      if (suspended) interval_running = 1'b0;
      else open_interval(now_ns);
      if (verdict.interval_open) begin
        open = (failed[4:2] == 3'b000);
        causes_open = 1'b1;
      end else begin
        open = 1'b0;
        if (!alarm) causes_open = 1'b0;
      end
      verdict.alarm = alarm;
      verdict.cause = cause[3:0];
      return verdict;
    endfunction

    function bit [1:0] timing_causes(longint interval, longint min_ns, longint max_ns);
      return {interval > max_ns, interval < min_ns};
    endfunction

    // Time passing without an event: the late check runs all the time
    function void advance(longint now_ns);
      if (!enabled() || !interval_running || suspended) return;
      if (now_ns - last_ns > interval_max) begin
        alarm = 1'b1;
        cause[CAUSE_LATE] = 1'b1;
      end
    endfunction

    // tb_valid low or a step stops the time; at the end every channel that has had an event
    // opens a new interval without a too-early check
    function void suspend();
      suspended = 1'b1;
      if (interval_running) no_timing = 1'b1;
    endfunction

    function void resume(longint now_ns);
      suspended = 1'b0;
      if (enabled() && opened) begin
        open_interval(now_ns);
        no_early = 1'b1;
      end
    endfunction

    // Time by which a late alarm is due, or -1 while none is running
    function longint late_due_ns();
      if (!enabled() || !interval_running || suspended || interval_max == longint'(32'hFFFF_FFFF)) return -1;
      return last_ns + interval_max;
    endfunction

    function bit late_near(longint now_ns, longint margin_ns);
      longint due;
      due = late_due_ns();
      return due >= 0 && labs(now_ns - due) <= margin_ns;
    endfunction

    function logic [31:0] last_word();
      if (!enabled()) return 32'h0;
      return {11'h0, cause, 8'(repeats), shown_seq};
    endfunction

    static function longint labs(longint value);
      return value < 0 ? -value : value;
    endfunction
  endclass

  // The eight channels and the registers they show
  class fresh_model;
    fresh_channel_model channel[FRESH_CHANNELS];
    bit                 present;
    // The late alarm rises up to 7 cycles after the limit is passed, a judgement lands up to 11
    // cycles after the edge that samples the toggle, and a read takes a few cycles more.
    longint             late_margin_ns = 60;
    longint             recent_margin_ns = 40;

    function new(bit en_fresh);
      present = en_fresh;
      foreach (channel[c]) channel[c] = new();
    endfunction

    function void reset();
      foreach (channel[c]) begin
        channel[c].cfg = fresh_cfg_reset();
        channel[c].restart();
      end
    endfunction

    function void advance(longint now_ns);
      foreach (channel[c]) channel[c].advance(now_ns);
    endfunction

    function logic [31:0] status_word();
      logic [31:0] word;
      word = 32'h0;
      if (!present) return word;
      foreach (channel[c]) begin
        word[c] = channel[c].alarm && channel[c].enabled();
        word[8 + c] = channel[c].judged && channel[c].enabled();
      end
      return word;
    endfunction

    function bit recent(int c, longint now_ns);
      return now_ns - channel[c].event_ns <= recent_margin_ns;
    endfunction

    // Bits of FRESH_STATUS the model is sure of
    function logic [31:0] status_care(longint now_ns);
      logic [31:0] care;
      care = 32'hFFFF_FFFF;
      if (!present) return care;
      foreach (channel[c]) begin
        if (channel[c].open || channel[c].late_near(now_ns, late_margin_ns)) care[c] = 1'b0;
        if (recent(c, now_ns)) begin
          care[c] = 1'b0;
          care[8 + c] = 1'b0;
        end
      end
      return care;
    endfunction

    function logic [31:0] last_word(int c);
      return present ? channel[c].last_word() : 32'h0;
    endfunction

    function logic [31:0] last_care(int c, longint now_ns);
      logic [31:0] care;
      care = 32'hFFFF_FFFF;
      if (!present) return care;
      if (recent(c, now_ns)) return 32'h0;
      if (channel[c].causes_open) care[17:16] = 2'b00;
      if (channel[c].open) care[20:16] = 5'h0;
      if (channel[c].late_near(now_ns, late_margin_ns)) care[20:16] = 5'h0;
      return care;
    endfunction

    function logic [7:0] alarms();
      logic [7:0] value;
      foreach (channel[c]) value[c] = present && channel[c].alarm;
      return value;
    endfunction
  endclass

endpackage
