// Cross-check of the primary against the secondary, one evaluation per snapshot pair.
// The secondary value of every snapshot tick goes into a 16-entry table keyed by
// tick[7:4], and the pair's offset is primary minus that value minus the latency, taken
// exactly over 96 bits and saturated to signed Q32.16 ns. The band check confirms with
// N of the last M pairs and clears after M pairs in band. Pairs after a reset, across a
// span or right after a restart are left out of the history and of the servo output.
module wtb_xcheck
  import wtb_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
           wtb_cfg_if.dst     cfg,
           wtb_snap_if.sink   snap_in,
    input  time_t             sec_time,
    input  tick_num_t         tick_count,
    input  logic              sec_valid,
    input  logic              restart_tgl,
    input  logic              selftest_valid,
    output logic              selftest_ready,
    input  logic              selftest_above,
    input  logic              selftest_negative,
    output logic              selftest_done,
    output logic              selftest_over,
    output logic              band_fault,
    output logic              missing_fault,
    output logic              excursion_tgl,
    output offset_t           offset,
    output logic              offset_valid,
    output tick_num_t         offset_tick,
    output logic              offset_on_secondary,
           wtb_ref_stat_if.xc stat
);

  localparam int unsigned TABLE_DEPTH = 16;
  localparam int unsigned TABLE_ADDR_W = $clog2(TABLE_DEPTH);
  localparam int unsigned IGNORE_W = 2;
  localparam logic [IGNORE_W-1:0] IGNORE_AFTER_RESET = 2'd2;
  localparam logic [IGNORE_W-1:0] IGNORE_AFTER_RESTART = 2'd1;
  localparam int unsigned MISS_W = $clog2(MISSING_PAIR_TICKS + 2);
  localparam int unsigned WIDE_W = TIME_W;
  localparam int unsigned ABS_W = OFFSET_W;
  localparam int unsigned COUNT_W = $clog2(NOFM_MAX + 1);

  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef logic [NOFM_MAX-1:0] history_t;

  typedef struct packed {
    logic [31:0] latency;
    logic [31:0] band;
    logic [NOFM_W-1:0] n;
    logic [NOFM_W-1:0] m;
  } xc_set_t;

  typedef struct packed {
    logic [31:0] band;
    logic [NOFM_W-1:0] n;
    logic [NOFM_W-1:0] m;
  } confirm_set_t;

  function automatic confirm_set_t confirm_part(logic [31:0] band, logic [NOFM_W-1:0] n,
                                                logic [NOFM_W-1:0] m);
    confirm_set_t part;
    part.band = band;
    part.n    = n;
    part.m    = m;
    return part;
  endfunction

  function automatic offset_t saturate(wide_t value);
    wide_t limit_hi;
    wide_t limit_lo;
    limit_hi = wide_t'({1'b0, {(OFFSET_W - 1) {1'b1}}});
    limit_lo = -limit_hi - wide_t'(1);
    if (value > limit_hi) return offset_t'(limit_hi);
    if (value < limit_lo) return offset_t'(limit_lo);
    return offset_t'(value);
  endfunction

  function automatic logic [ABS_W-1:0] magnitude(offset_t value);
    return value[OFFSET_W-1] ? ABS_W'(-value) : ABS_W'(value);
  endfunction

  function automatic history_t window_mask(logic [NOFM_W-1:0] m);
    history_t mask;
    for (int unsigned i = 0; i < NOFM_MAX; i++) begin
      mask[i] = i < m;
    end
    return mask;
  endfunction

  function automatic logic [COUNT_W-1:0] ones(history_t value);
    logic [COUNT_W-1:0] count;
    count = '0;
    for (int unsigned i = 0; i < NOFM_MAX; i++) begin
      count = count + COUNT_W'(value[i]);
    end
    return count;
  endfunction

  // Configuration in use before the last load
  xc_set_t   set_now;
  xc_set_t   set_seen_q;
  xc_set_t   set_old_q;
  tick_num_t load_tick_q;
  logic      old_pending_q;

  always_comb begin
    set_now.latency = cfg.active.xc_latency;
    set_now.band    = cfg.active.xc_band;
    set_now.n       = cfg.active.xc_n;
    set_now.m       = cfg.active.xc_m;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      set_seen_q    <= set_now;
      set_old_q     <= set_now;
      load_tick_q   <= '0;
      old_pending_q <= 1'b0;
    end else begin
      set_seen_q <= set_now;
      if (cfg.load) begin
        set_old_q     <= set_seen_q;
        load_tick_q   <= tick_count;
        old_pending_q <= 1'b1;
      end else if (snap_in.snap_valid) begin
        old_pending_q <= 1'b0;
      end
    end
  end

  // Secondary value of each snapshot tick
  logic                     table_we;
  logic  [TABLE_ADDR_W-1:0] table_waddr;
  logic  [TABLE_ADDR_W-1:0] table_raddr;
  time_t                    table_rdata;
  logic  [ TABLE_DEPTH-1:0] table_valid_q;

  assign table_we    = tick_count[SNAP_TICKS_LOG2-1:0] == '0;
  assign table_waddr = tick_count[SNAP_TICKS_LOG2+:TABLE_ADDR_W];
  assign table_raddr = snap_in.snap.tick[SNAP_TICKS_LOG2+:TABLE_ADDR_W];

  wtb_regfile #(
      .DEPTH     (TABLE_DEPTH),
      .WIDTH     (TIME_W),
      .READ_PORTS(1),
      .READ_REG  (1'b0),
      .RESET     (1'b0)
  ) u_sec_table (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (table_we),
      .waddr(table_waddr),
      .wdata(sec_time),
      .raddr(table_raddr),
      .rdata(table_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_valid_q <= '0;
    end else if (table_we) begin
      table_valid_q[table_waddr] <= sec_valid;
    end
  end

  // Restart toggle from clk_sys, already synchronized
  logic restart_seen_q;
  logic restart;

  assign restart = restart_tgl != restart_seen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restart_seen_q <= restart_tgl;
    end else begin
      restart_seen_q <= restart_tgl;
    end
  end

  // Pairs to leave out. The pair of a re-phase tick has no span and holds the primary from
  // before the load. Its flag leaves clk_sys at the same edge as the restart toggle and
  // takes one more register in the bridge, so it arrives with the restart or later and the
  // restart leaves it out.
  logic [IGNORE_W-1:0] ignore_q;
  logic                pair_usable;

  assign pair_usable = !snap_in.snap.span && (ignore_q == '0) && table_valid_q[table_raddr] &&
      (snap_in.snap.tick[SNAP_TICKS_LOG2-1:0] == '0) && !snap_in.sys_in_reset && !restart;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ignore_q <= IGNORE_AFTER_RESET;
    end else if (snap_in.sys_in_reset) begin
      ignore_q <= IGNORE_AFTER_RESET;
    end else if (restart) begin
      ignore_q <= (ignore_q > IGNORE_AFTER_RESTART) ? ignore_q : IGNORE_AFTER_RESTART;
    end else if (snap_in.snap_valid && (ignore_q != '0)) begin
      ignore_q <= ignore_q - 1'b1;
    end
  end

  // Offset of the pair
  wide_t        latency_wide;
  wide_t        difference;
  xc_set_t      set_pair;
  wide_t        difference_q;
  logic         pair_q;
  tick_num_t    pair_tick_q;
  logic         pair_secondary_q;
  confirm_set_t set_pair_q;

  assign latency_wide = wide_t'({set_pair.latency, {(FRAC_W - OFFSET_FRAC_W) {1'b0}}});
  assign difference = wide_t'(snap_in.snap.pri_time) - wide_t'(table_rdata) - latency_wide;
  assign set_pair = (old_pending_q && (snap_in.snap.tick == load_tick_q)) ? set_old_q : set_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      difference_q     <= '0;
      pair_q           <= 1'b0;
      pair_tick_q      <= '0;
      pair_secondary_q <= 1'b0;
      set_pair_q       <= confirm_part(set_now.band, set_now.n, set_now.m);
    end else begin
      pair_q <= snap_in.snap_valid && pair_usable;
      if (snap_in.snap_valid) begin
        difference_q     <= difference;
        pair_tick_q      <= snap_in.snap.tick;
        pair_secondary_q <= snap_in.snap.on_secondary;
        set_pair_q       <= confirm_part(set_pair.band, set_pair.n, set_pair.m);
      end
    end
  end

  // Band compare, shared with the self-test, which gets the cycles without a pair
  offset_t             pair_offset;
  offset_t             last_offset_q;
  logic    [ABS_W-1:0] test_magnitude;
  offset_t             test_offset;
  logic                test_take;
  offset_t             compare_value;
  logic    [ABS_W-1:0] compare_magnitude;
  logic    [     31:0] compare_band;
  logic                over_band;

  assign pair_offset = saturate(difference_q >>> (FRAC_W - OFFSET_FRAC_W));
  assign test_magnitude = selftest_above ? ABS_W'(set_now.band) + ABS_W'(1) :
      ABS_W'(set_now.band) - ABS_W'(1);
  assign test_offset = selftest_negative ? -offset_t'(test_magnitude) : offset_t'(test_magnitude);
  assign selftest_ready = !pair_q;
  assign test_take = selftest_valid && !pair_q;
  assign compare_value = pair_q ? pair_offset : test_offset;
  assign compare_magnitude = magnitude(compare_value);
  assign compare_band = pair_q ? set_pair_q.band : set_now.band;
  assign over_band = compare_magnitude > ABS_W'(compare_band);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      selftest_done <= 1'b0;
      selftest_over <= 1'b0;
    end else begin
      selftest_done <= test_take;
      if (test_take) begin
        selftest_over <= over_band;
      end
    end
  end

  // Confirmation history
  history_t               history_q;
  history_t               history_next;
  history_t               window;
  logic     [COUNT_W-1:0] over_count;

  assign history_next = {history_q[NOFM_MAX-2:0], over_band};
  assign window = history_next & window_mask(set_pair_q.m);
  assign over_count = ones(window);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history_q     <= '0;
      band_fault    <= 1'b0;
      excursion_tgl <= 1'b0;
      last_offset_q <= '0;
    end else if (restart) begin
      history_q  <= '0;
      band_fault <= 1'b0;
    end else if (pair_q) begin
      history_q     <= history_next;
      last_offset_q <= pair_offset;
      if (over_band) begin
        excursion_tgl <= !excursion_tgl;
      end
      if (over_count >= COUNT_W'(set_pair_q.n)) begin
        band_fault <= 1'b1;
      end else if (window == '0) begin
        band_fault <= 1'b0;
      end
    end
  end

  // Servo output
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offset              <= '0;
      offset_valid        <= 1'b0;
      offset_tick         <= '0;
      offset_on_secondary <= 1'b0;
    end else begin
      offset_valid <= pair_q && !restart;
      if (pair_q) begin
        offset              <= pair_offset;
        offset_tick         <= pair_tick_q;
        offset_on_secondary <= pair_secondary_q;
      end
    end
  end

  // Missing pair, armed by the first pair after a reset. The count is the number of
  // ticks since the last pair, so a pair 20 ticks after the previous one is still in time.
  logic [MISS_W-1:0] miss_count_q;
  logic              miss_armed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      miss_count_q  <= '0;
      miss_armed_q  <= 1'b0;
      missing_fault <= 1'b0;
    end else if (snap_in.sys_in_reset) begin
      miss_count_q  <= '0;
      miss_armed_q  <= 1'b0;
      missing_fault <= 1'b0;
    end else if (snap_in.snap_valid) begin
      miss_count_q  <= MISS_W'(1);
      miss_armed_q  <= 1'b1;
      missing_fault <= 1'b0;
    end else if (miss_armed_q) begin
      if (miss_count_q >= MISS_W'(MISSING_PAIR_TICKS)) begin
        missing_fault <= 1'b1;
      end else begin
        miss_count_q <= miss_count_q + 1'b1;
      end
    end
  end

  // Status
  logic last_over_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_over_q <= 1'b0;
    end else if (restart) begin
      last_over_q <= 1'b0;
    end else if (pair_q) begin
      last_over_q <= over_band;
    end
  end

  assign stat.xc_offset = last_offset_q;
  assign stat.xc_status = {
    4'(ones(history_q & window_mask(set_now.m))),
    ignore_q != '0,
    last_over_q,
    missing_fault,
    band_fault
  };

endmodule
