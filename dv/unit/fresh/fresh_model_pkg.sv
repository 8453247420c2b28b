// Channel model of the freshness monitors and the event sources of the unit testbench
package fresh_model_pkg;
  import wtb_pkg::*;

  // What software and the testbench can see of one channel
  typedef struct packed {
    logic       alarm;
    logic       armed;
    logic [4:0] cause;
    logic [7:0] repeats;
    logic [7:0] last_seq;
  } chan_view_t;

  localparam logic [4:0] C_EARLY = 5'b00001;
  localparam logic [4:0] C_LATE = 5'b00010;
  localparam logic [4:0] C_SEQ = 5'b00100;
  localparam logic [4:0] C_FROZEN = 5'b01000;
  localparam logic [4:0] C_OVERRUN = 5'b10000;

  // One event as seen by a channel
  typedef struct {
    bit          heartbeat;
    logic [7:0]  seq;
    logic [31:0] crc;
    bit          overrun;
  } chan_event_t;

  // Rules of one channel, one call per clk_sys cycle
  class chan_model;
    bit                 open;
    logic        [63:0] open_stamp;
    bit                 early_skip;
    bit                 armed;
    bit                 history;
    bit                 broken;
    logic        [ 7:0] last_seq;
    logic        [31:0] last_crc;
    logic        [ 7:0] repeats;
    bit                 alarm;
    logic        [ 4:0] cause;
    logic        [31:0] min_limit;
    logic        [31:0] max_limit;
    bit                 heartbeat_prev;
    int unsigned        judged;
    int unsigned        alarms;
    int unsigned        max_repeats;
    bit                 restarted;
    // Event and suspension of the last cycle, for the trace
    bit                 evt_seen;
    bit                 susp_seen;
    // State after a late check that sees the same cycle as a late event
    chan_view_t         pre_event;

    function new();
      reset();
    endfunction

    function void reset();
      clear();
      heartbeat_prev = 0;
      min_limit = '0;
      max_limit = '1;
      judged = 0;
      alarms = 0;
      max_repeats = 0;
      pre_event = '0;
    endfunction

    function void clear();
      open = 0;
      open_stamp = '0;
      early_skip = 0;
      armed = 0;
      history = 0;
      broken = 0;
      last_seq = '0;
      last_crc = '0;
      repeats = '0;
      alarm = 0;
      cause = '0;
    endfunction

    function chan_view_t view();
      return '{alarm, armed, cause, repeats, last_seq};
    endfunction

    local function void raise(logic [4:0] fails, bit event_in);
      if (fails != '0) begin
        if (!alarm) alarms++;
        cause = (alarm ? cause : 5'b0) | fails;
        alarm = 1;
      end else if (event_in) begin
        alarm = 0;
        cause = '0;
      end
    endfunction

    // cfg and now are those of the cycle, evt_in says an event is seen in it, and visit that the
    // channel's checker lane visits it. After a suspension the channel reopens its interval at
    // its next visit. The specification leaves the phase of the rotation open, so the testbench
    // takes the visits from the unit.
    function void step(fresh_cfg_t cfg, logic [63:0] now, bit suspended, bit evt_in,
                       chan_event_t evt, bit visit);
      logic [63:0] interval;
      logic [ 4:0] fails;
      bit          restart;
      bit          checked;
      bit          same_crc;
      logic [ 7:0] repeats_next;

      evt_seen = evt_in;
      susp_seen = suspended;
      restart = !cfg.enable || (cfg.heartbeat != heartbeat_prev);
      heartbeat_prev = cfg.heartbeat;
      restarted = restart;
      if (restart) begin
        pre_event = '0;
        clear();
        min_limit = cfg.min_interval;
        max_limit = cfg.max_interval;
        return;
      end

      // The interval limits are the loosest since the interval opened
      if (cfg.min_interval < min_limit) min_limit = cfg.min_interval;
      if (cfg.max_interval > max_limit) max_limit = cfg.max_interval;

      fails = '0;
      pre_event = view();
      if (evt_in && !suspended && !broken && open && now - open_stamp > 64'(max_limit)) begin
        pre_event.alarm = 1;
        pre_event.cause = (alarm ? cause : 5'b0) | C_LATE;
      end
      if (evt_in) begin
        judged++;
        checked  = !suspended && !broken && open;
        interval = now - open_stamp;
        if (checked && !early_skip && interval < 64'(min_limit)) fails |= C_EARLY;
        if (checked && interval > 64'(max_limit)) fails |= C_LATE;
        if (evt.overrun) fails |= C_OVERRUN;
        armed = 1;
        if (evt.heartbeat) begin
          last_seq = last_seq + 1'b1;
          repeats  = '0;
        end else begin
          same_crc = history && evt.crc == last_crc;
          repeats_next = (repeats == 8'hFF) ? repeats : repeats + 1'b1;
          if (history && cfg.seq_check && evt.seq != last_seq + 8'd1) fails |= C_SEQ;
          if (same_crc && repeats_next > cfg.crc_limit) fails |= C_FROZEN;
          repeats = same_crc ? repeats_next : 8'd0;
          if (repeats > max_repeats) max_repeats = repeats;
          history  = 1;
          last_seq = evt.seq;
          last_crc = evt.crc;
        end
        raise(fails, 1);
        if (!suspended) begin
          open       = 1;
          open_stamp = now;
          early_skip = 0;
          broken     = 0;
          min_limit  = cfg.min_interval;
          max_limit  = cfg.max_interval;
        end
      end else if (!suspended && broken) begin
        // End of a suspension, at the next visit
        if (visit && armed) begin
          open       = 1;
          open_stamp = now;
          early_skip = 1;
          min_limit  = cfg.min_interval;
          max_limit  = cfg.max_interval;
        end
        if (visit) broken = 0;
      end else if (!suspended && open) begin
        if (now - open_stamp > 64'(max_limit)) raise(C_LATE, 0);
      end
      if (suspended) broken = 1;
    endfunction
  endclass

  // Event source of one channel. Each call tells whether an event starts in this cycle, with
  // its sequence and CRC. Faults are injected at the set rates.
  class event_source;
    rand int unsigned        period;
    rand int unsigned        jitter;
    rand int unsigned        slip_pct;
    rand int unsigned        repeat_pct;
    rand int unsigned        miss_pct;
    rand int unsigned        early_pct;
    int unsigned             countdown;
    logic             [ 7:0] seq;
    logic             [31:0] crc;

    constraint c_period {
      period inside {[24 : 400]};
      jitter <= period / 8;
      slip_pct <= 10;
      repeat_pct <= 60;
      miss_pct <= 5;
      early_pct <= 5;
    }

    function void post_randomize();
      countdown = $urandom_range(period, 8);
      seq = 8'($urandom());
      crc = $urandom();
    endfunction

    // The gap never drops below the port rule of eight cycles
    function bit tick(output logic [7:0] seq_out, output logic [31:0] crc_out);
      int unsigned gap;
      if (countdown > 0) begin
        countdown--;
        return 0;
      end
      gap = period - jitter + $urandom_range(2 * jitter, 0);
      if ($urandom_range(99, 0) < miss_pct) gap = gap * 3;
      if ($urandom_range(99, 0) < early_pct) gap = gap / 3;
      if (gap < 8) gap = 8;
      countdown = gap - 1;
      seq = seq + (($urandom_range(99, 0) < slip_pct) ? 8'd2 : 8'd1);
      if ($urandom_range(99, 0) >= repeat_pct) crc = $urandom();
      seq_out = seq;
      crc_out = crc;
      return 1;
    endfunction
  endclass

endpackage
