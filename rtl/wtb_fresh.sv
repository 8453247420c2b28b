// Eight event-freshness channels on clk_sys. Each channel captures its events with a timestamp
// from tb_time and holds one of them, and two checker lanes judge the channels in rotation, four
// channels per lane. The alarm of channel c is the level of fault 16 + c. Time is suspended while
// tb_valid is low and for a while after a step, so that no interval is judged across either.
module wtb_fresh
  import wtb_pkg::*;
  import wtb_fresh_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
           wtb_cfg_if.dst                          cfg,
    input  fresh_time_t                            now,
    input  logic                                   tb_valid,
    input  logic                                   step_apply,
    input  logic          [     FRESH_N-1:0]       heartbeat,
    input  logic          [     FRESH_N-1:0]       evt_tgl,
    input  logic          [ (FRESH_N*8)-1:0]       evt_seq,
    input  logic          [(FRESH_N*32)-1:0]       evt_crc,
    output logic          [     FRESH_N-1:0]       alarm,
    output logic          [            31:0]       status,
    output logic          [     FRESH_N-1:0][31:0] last
);

  localparam int unsigned HOLD_W = $clog2(FRESH_STEP_HOLD);

  // Suspended time
  logic [HOLD_W-1:0] hold_q;
  logic              suspended;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_q <= '0;
    end else if (step_apply) begin
      hold_q <= HOLD_W'(FRESH_STEP_HOLD - 1);
    end else if (hold_q != '0) begin
      hold_q <= hold_q - 1'b1;
    end
  end

  assign suspended = !tb_valid || step_apply || (hold_q != '0);

  // Channels
  fresh_view_t  [    FRESH_N-1:0] views;
  logic         [    FRESH_N-1:0] late;
  fresh_shown_t [    FRESH_N-1:0] shown;
  logic         [    FRESH_N-1:0] take;
  logic         [    FRESH_N-1:0] wb_valid;
  fresh_state_t [FRESH_LANES-1:0] wb_state;
  logic         [FRESH_LANES-1:0] wb_pulse;

  // The sequence and CRC buses are held stable around each toggle change, so the channels
  // sample them without a synchronizer, two or more cycles after the change.
  for (genvar c = 0; c < FRESH_N; c++) begin : g_chan
    wtb_fresh_chan u_chan (
        .clk      (clk),
        .rst_n    (rst_n),
        .cfg      (cfg.active.fresh[c]),
        .now      (now),
        .suspended(suspended),
        .evt_tgl  (evt_tgl[c]),
        .evt_seq  (evt_seq[FRESH_SEQ_W*c+:FRESH_SEQ_W]),
        .evt_crc  (evt_crc[FRESH_CRC_W*c+:FRESH_CRC_W]),
        .heartbeat(heartbeat[c]),
        .take     (take[c]),
        .wb_valid (wb_valid[c]),
        .wb_state (wb_state[c/FRESH_LANE_CHANNELS]),
        .wb_pulse (wb_pulse[c/FRESH_LANE_CHANNELS]),
        .view     (views[c]),
        .late     (late[c]),
        .shown    (shown[c])
    );
  end

  // Checker lanes
  for (genvar l = 0; l < FRESH_LANES; l++) begin : g_lane
    wtb_fresh_lane u_lane (
        .clk      (clk),
        .rst_n    (rst_n),
        .now      (now),
        .suspended(suspended),
        .views    (views[FRESH_LANE_CHANNELS*l+:FRESH_LANE_CHANNELS]),
        .late     (late[FRESH_LANE_CHANNELS*l+:FRESH_LANE_CHANNELS]),
        .take     (take[FRESH_LANE_CHANNELS*l+:FRESH_LANE_CHANNELS]),
        .wb_valid (wb_valid[FRESH_LANE_CHANNELS*l+:FRESH_LANE_CHANNELS]),
        .wb_state (wb_state[l]),
        .wb_pulse (wb_pulse[l])
    );
  end

  // Alarms and register fields
  always_comb begin
    status = '0;
    for (int unsigned c = 0; c < FRESH_N; c++) begin
      alarm[c] = shown[c].alarm;
      status[c] = shown[c].alarm;
      status[FRESH_N+c] = shown[c].armed;
      last[c] = 32'({shown[c].cause, shown[c].repeats, shown[c].last_seq});
    end
  end

endmodule
