// Types shared by the freshness channels and their checker lanes
package wtb_fresh_pkg;

  localparam int unsigned FRESH_TIME_W = 64;
  localparam int unsigned FRESH_LIMIT_W = 32;
  localparam int unsigned FRESH_SEQ_W = 8;
  localparam int unsigned FRESH_CRC_W = 32;
  localparam int unsigned FRESH_COUNT_W = 8;
  localparam int unsigned FRESH_LANES = 2;
  localparam int unsigned FRESH_LANE_CHANNELS = 4;
  localparam int unsigned FRESH_LANE_IDX_W = $clog2(FRESH_LANE_CHANNELS);

  // Cycles of suspended time after the apply tick of a step
  localparam int unsigned FRESH_STEP_HOLD = 64;

  typedef logic [FRESH_TIME_W-1:0] fresh_time_t;
  typedef logic [FRESH_LIMIT_W-1:0] fresh_limit_t;
  typedef logic [FRESH_SEQ_W-1:0] fresh_seq_t;
  typedef logic [FRESH_CRC_W-1:0] fresh_crc_t;
  typedef logic [FRESH_COUNT_W-1:0] fresh_count_t;

  // Causes as they sit in FRESH_LAST 20:16
  typedef struct packed {
    logic overrun;
    logic frozen;
    logic seq_skip;
    logic late;
    logic early;
  } fresh_cause_t;

  localparam fresh_cause_t FRESH_CAUSE_LATE = '{late: 1'b1, default: 1'b0};

  // Event held by a channel until its lane visits it. late marks an interval that went late after
  // the channel's last visit and before this event closed it, so that its lane raises the alarm
  // for that lateness before it judges the event.
  typedef struct packed {
    logic         valid;
    logic         late;
    logic         heartbeat;
    logic         untimed;
    logic         broken;
    logic         overrun;
    logic         seq_check;
    fresh_count_t crc_limit;
    fresh_seq_t   seq;
    fresh_crc_t   crc;
    fresh_time_t  stamp;
  } fresh_event_t;

  // Held event with the limits of the interval it closes
  typedef struct packed {
    fresh_event_t evt;
    fresh_limit_t min_interval;
    fresh_limit_t max_interval;
  } fresh_slot_t;

  // Judged state of a channel, written back by its lane
  typedef struct packed {
    logic         open;
    logic         early_skip;
    logic         armed;
    logic         history;
    logic         alarm;
    fresh_cause_t cause;
    fresh_count_t repeats;
    fresh_seq_t   last_seq;
    fresh_crc_t   last_crc;
    fresh_time_t  open_stamp;
  } fresh_state_t;

  // What a lane sees of a channel at a visit
  typedef struct packed {
    fresh_slot_t  slot;
    fresh_state_t state;
    logic         broken;
  } fresh_view_t;

  // What a channel shows in FRESH_STATUS, FRESH_LAST and its fault level
  typedef struct packed {
    logic         alarm;
    logic         armed;
    fresh_cause_t cause;
    fresh_count_t repeats;
    fresh_seq_t   last_seq;
  } fresh_shown_t;

endpackage
