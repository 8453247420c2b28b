// Proof harness of the network sample bridge over repeated resets of clk_net and clk_ref: a
// sample is never invented or repeated. clk_net takes the place of clk_sys in the clock rules
// of wtb_prop_clocks, and the harness keeps the tick count of clk_ref. Widths follow wtb_pkg.
// The network time carries one free bit of the seconds and one of the nanoseconds and zero
// elsewhere, because every bit of the holding register takes the same path and the full
// width kept the solver from closing the data check.
module wtb_net_resets_prop #(
    parameter NET_EDGES_MIN = 0
) (
    input        clk_net_in,
    input        clk_ref_in,
    input        rst_net_pin_in,
    input        rst_ref_pin_in,
    input        sec_bit,
    input        nsec_bit,
    input        net_valid
);

  localparam TICK_W = 8;
  localparam SEC_W = 48;
  localparam NSEC_W = 30;
  localparam RECORD_W = TICK_W + 3;
  localparam AGE_MIN = 1;
  localparam AGE_MAX = 7;

  wire clk_net;
  wire clk_ref;
  wire rst_net_pin_n;
  wire rst_ref_pin_n;
  wire net_rise;
  wire ref_rise;

  wtb_prop_clocks #(
      .SYS_EDGES_MIN(NET_EDGES_MIN)
  ) u_clocks (
      .clk_sys_in    (clk_net_in),
      .clk_ref_in    (clk_ref_in),
      .rst_sys_pin_in(rst_net_pin_in),
      .rst_ref_pin_in(rst_ref_pin_in),
      .clk_sys       (clk_net),
      .clk_ref       (clk_ref),
      .rst_sys_pin_n (rst_net_pin_n),
      .rst_ref_pin_n (rst_ref_pin_n),
      .sys_rise      (net_rise),
      .ref_rise      (ref_rise)
  );

  wire [ SEC_W-1:0] net_sec = {{(SEC_W - 1) {1'b0}}, sec_bit};
  wire [NSEC_W-1:0] net_nsec = {{(NSEC_W - 1) {1'b0}}, nsec_bit};

  // Tick count of clk_ref, zero in reset and one step per clk_ref cycle, sent in Gray code
  reg  [TICK_W-1:0] count_q = 0;
  wire [TICK_W-1:0] tick_gray = count_q ^ (count_q >> 1);

  wire              rst_net_n;
  wire              rst_ref_n;
  wire              capture;
  wire [TICK_W-1:0] capture_tick;
  wire              sample_valid;
  wire [TICK_W-1:0] sample_tick;
  wire [ SEC_W-1:0] sample_sec;
  wire [NSEC_W-1:0] sample_nsec;
  wire              sample_net_valid;

  wtb_net_crossing u_crossing (
      .clk_net         (clk_net),
      .clk_ref         (clk_ref),
      .rst_net_pin_n   (rst_net_pin_n),
      .rst_ref_pin_n   (rst_ref_pin_n),
      .net_sec         (net_sec),
      .net_nsec        (net_nsec),
      .net_valid       (net_valid),
      .tick_gray       (tick_gray),
      .rst_net_n       (rst_net_n),
      .rst_ref_n       (rst_ref_n),
      .capture         (capture),
      .capture_tick    (capture_tick),
      .sample_valid    (sample_valid),
      .sample_tick     (sample_tick),
      .sample_sec      (sample_sec),
      .sample_nsec     (sample_nsec),
      .sample_net_valid(sample_net_valid)
  );

  // The latest capture of clk_net
  //
  // Its tick, time and flag, whether it was made while clk_ref was out of reset and no clk_ref
  // or clk_net reset has begun since, and whether it was presented. A second copy holds the
  // same as the last clk_ref edge saw it, which a capture on that edge does not change. A
  // net_rise or ref_rise of this step is the clock edge of the next one, which samples the
  // values of this step.
  reg  [RECORD_W-1:0] latest_q = 0;
  reg                 latest_valid_q = 1'b0;
  reg                 latest_ref_ok_q = 1'b0;
  reg                 latest_net_ok_q = 1'b0;
  reg                 latest_shown_q = 1'b0;
  reg  [RECORD_W-1:0] taken_q = 0;
  reg                 taken_valid_q = 1'b0;
  reg                 taken_ref_ok_q = 1'b0;
  reg                 taken_net_ok_q = 1'b0;
  reg                 taken_shown_q = 1'b0;
  reg                 captured_since_q = 1'b0;
  wire [RECORD_W-1:0] captured = {capture_tick, sec_bit, nsec_bit, net_valid};
  wire [RECORD_W-1:0] presented = {sample_tick, sample_sec[0], sample_nsec[0], sample_net_valid};

  // The last sample presented since the clk_ref reset, and the first step of a clk_ref cycle
  reg                 shown_valid_q = 1'b0;
  reg  [  TICK_W-1:0] shown_tick_q = 0;
  reg                 ref_edge_q = 1'b0;

  // A clk_net reset pin is seen in clk_ref by its third clk_ref edge. From then on no capture
  // made before the reset may be presented.
  reg  [         1:0] net_low_edges_q = 2'd0;
  wire                net_reset_seen = ref_rise && !rst_net_pin_n && net_low_edges_q >= 2'd2;

  always @($global_clock) begin
    if (rst_net_pin_n) net_low_edges_q <= 2'd0;
    else if (ref_rise && net_low_edges_q != 2'd3) net_low_edges_q <= net_low_edges_q + 2'd1;
  end

  wire ref_up = rst_ref_pin_n && rst_ref_n;
  wire present = ref_edge_q && sample_valid;

  always @($global_clock) begin
    ref_edge_q <= ref_rise;
    if (ref_rise) count_q <= rst_ref_n ? count_q + 1'b1 : 0;

    if (ref_rise) begin
      taken_q        <= latest_q;
      taken_valid_q  <= latest_valid_q;
      taken_ref_ok_q <= latest_ref_ok_q && ref_up;
      taken_net_ok_q <= latest_net_ok_q && !net_reset_seen;
      taken_shown_q  <= latest_shown_q || present;
    end
    if (ref_rise) captured_since_q <= net_rise && capture;
    else if (net_rise && capture) captured_since_q <= 1'b1;

    if (!ref_up) latest_ref_ok_q <= 1'b0;
    if (net_reset_seen) latest_net_ok_q <= 1'b0;
    if (present && !captured_since_q) latest_shown_q <= 1'b1;
    if (net_rise && capture) begin
      latest_q        <= captured;
      latest_valid_q  <= 1'b1;
      latest_ref_ok_q <= ref_up;
      latest_net_ok_q <= 1'b1;
      latest_shown_q  <= 1'b0;
    end

    if (!rst_ref_n) shown_valid_q <= 1'b0;
    else if (present) shown_valid_q <= 1'b1;
    if (present) shown_tick_q <= sample_tick;
  end

  // Age of a presented sample in the clk_ref cycle after its take, one tick more than at it
  wire [TICK_W-1:0] age = count_q - sample_tick;

  // Properties, each one expression per step
  always @* begin
    if (present) begin
      // every sample is a capture made after the last clk_ref reset
      assert (taken_valid_q && taken_ref_ok_q);
      // and not before a clk_net reset that clk_ref has seen
      assert (taken_net_ok_q);
      // presented once
      assert (!taken_shown_q);
      // with the tick, time and flag of that capture
      assert (presented == taken_q);
      // 1 to 7 ticks old when it was taken
      assert (age >= AGE_MIN + 1 && age <= AGE_MAX + 1);
      // and its tick differs from the last one presented
      assert (!(shown_valid_q && sample_tick == shown_tick_q));
    end
  end

endmodule
