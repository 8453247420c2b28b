// One clk_sys fault into clk_ref as events. Every rising edge of the clk_sys level flips a
// request toggle, and clk_ref turns each flip into a one-cycle pulse and acknowledges it. An
// event that comes while the previous one is in flight waits for the acknowledge, and further
// events merge with the waiting one. Request and acknowledge carry a live bit that is low in
// reset, so neither reset can pass for an event or for an acknowledge. After a sys reset the
// request turns live only once the ref side has acknowledged the zero code. A reset changes both
// bits of a code at once, so each side acts only on a code it has sampled twice.
module wtb_event_bridge (
    input  logic clk_sys,
    input  logic rst_sys_n,
    input  logic clk_ref,
    input  logic rst_ref_n,
    input  logic level,
    output logic pulse
);

  typedef struct packed {
    logic toggle;
    logic live;
  } code_t;

  // The code clk_ref has taken, and whether it took it as its starting point without a pulse
  typedef struct packed {
    code_t code;
    logic  start;
  } ack_t;

  localparam int unsigned CODE_W = $bits(code_t);
  localparam int unsigned ACK_W = $bits(ack_t);

  // Never sent by clk_sys, so it acknowledges nothing
  localparam code_t NO_CODE = '{toggle: 1'b1, live: 1'b0};
  localparam ack_t NO_ACK = '{code: NO_CODE, start: 1'b0};

  // Acknowledge into clk_sys
  ack_t ack;
  ack_t ack_sync;
  logic ack_stable;

  wtb_code_sync #(
      .WIDTH      (ACK_W),
      .RESET_VALUE(NO_ACK)
  ) u_ack_sync (
      .clk   (clk_sys),
      .rst_n (rst_sys_n),
      .d     (ack),
      .q     (ack_sync),
      .stable(ack_stable)
  );

  // Events and request in clk_sys
  code_t request_q;
  logic  level_q;
  logic  waiting_q;
  logic  in_flight_q;
  logic  event_seen;
  logic  acknowledged;
  logic  ref_restarted;
  logic  send;

  assign event_seen = level && !level_q;
  assign acknowledged = ack_stable && ack_sync.code == request_q;

  // A request in flight that clk_ref took as its starting point was lost in a clk_ref reset.
  // We send it again on that acknowledge and not on the reset itself, because a reset seen
  // through a stalled clk_sys can be older than the request and say nothing about it.
  assign ref_restarted = in_flight_q && acknowledged && ack_sync.start;
  assign send = acknowledged && request_q.live && (waiting_q || event_seen || ref_restarted);

  always_ff @(posedge clk_sys) begin
    if (!rst_sys_n) begin
      request_q   <= '0;
      level_q     <= 1'b0;
      waiting_q   <= 1'b0;
      in_flight_q <= 1'b0;
    end else begin
      if (acknowledged) begin
        request_q.live <= 1'b1;
      end
      level_q <= level;

      if (send) begin
        request_q.toggle <= !request_q.toggle;
      end

      if (send) begin
        waiting_q <= waiting_q && event_seen;
      end else begin
        waiting_q <= waiting_q || event_seen;
      end

      if (send) begin
        in_flight_q <= 1'b1;
      end else if (acknowledged) begin
        in_flight_q <= 1'b0;
      end
    end
  end

  // Request into clk_ref
  code_t request_sync;
  logic  request_stable;

  wtb_code_sync #(
      .WIDTH      (CODE_W),
      .RESET_VALUE(NO_CODE)
  ) u_request_sync (
      .clk   (clk_ref),
      .rst_n (rst_ref_n),
      .d     (request_q),
      .q     (request_sync),
      .stable(request_stable)
  );

  // A live request met while the own live bit is low is taken as the starting point without a
  // pulse. That covers both resets: after a clk_ref reset the toggle in flight is absorbed, and
  // clk_sys sends it again, and a clk_sys reset shows as a request with its live bit low.
  //
  // Only codes sampled after the own reset are acknowledged. A clk_sys reset reaches its
  // registers only at a clock edge, so clk_ref can start from the old live code, and an early
  // acknowledge of the zero code would let clk_sys go live with a toggle clk_ref takes as new.
  code_t seen_q;
  logic  start_q;

  always_ff @(posedge clk_ref) begin
    if (!rst_ref_n) begin
      seen_q  <= NO_CODE;
      start_q <= 1'b0;
    end else begin
      if (request_stable) begin
        seen_q <= request_sync;
      end
      if (request_stable && request_sync != seen_q) begin
        start_q <= !seen_q.live;
      end
    end
  end

  assign pulse = request_stable && seen_q.live && request_sync.live &&
      (request_sync.toggle != seen_q.toggle);
  assign ack = '{code: seen_q, start: start_q};

endmodule
