// Assertions of the snapshot bridge
module wtb_snap_bridge_chk
  import wtb_pkg::*;
(
    input logic                   clk_sys,
    input logic                   rst_sys_n,
    input logic                   clk_ref,
    input logic                   rst_ref_n,
    input snap_t                  hold_q,
    input logic                   flag_q,
    input logic                   tick,
    input logic  [ACT_CODE_W-1:0] act_gray_q,
    input logic                   ref_lost,
    input logic                   stall_seen_q,
    input logic                   gap_tgl_q,
    input logic                   flag_changed,
    input logic                   snap_valid_q,
    input snap_t                  snap_q
);

  localparam int unsigned GUARD_TICKS = 5;

  // Holding register moves only with its flag
  property hold_with_flag;
    @(posedge clk_sys) disable iff (!rst_sys_n) $past(
        rst_sys_n
    ) && (hold_q != $past(
        hold_q
    )) |-> flag_q != $past(
        flag_q
    );
  endproperty

  assert property (hold_with_flag)
  else $error("ASSERTION FAILED: snapshot holding register changed without a flag toggle");

  // Flag toggles are at least GUARD_TICKS observed ticks apart. The count includes the
  // tick that made the load, so it has to exceed GUARD_TICKS.
  logic       flag_prev_q;
  logic       flag_toggled;
  logic [2:0] ticks_since_q;

  assign flag_toggled = flag_q != flag_prev_q;

  always_ff @(posedge clk_sys) begin
    if (!rst_sys_n) begin
      flag_prev_q   <= 1'b0;
      ticks_since_q <= '0;
    end else begin
      flag_prev_q <= flag_q;
      if (flag_toggled) begin
        ticks_since_q <= 3'(tick);
      end else if (tick && ticks_since_q != '1) begin
        ticks_since_q <= ticks_since_q + 1'b1;
      end
    end
  end

  property flag_spacing;
    @(posedge clk_sys) disable iff (!rst_sys_n) flag_toggled |-> ticks_since_q > 3'(GUARD_TICKS);
  endproperty

  assert property (flag_spacing)
  else $error("ASSERTION FAILED: snapshot flag toggled too soon after the previous one");

  // Activity code is a Gray count
  property act_one_step;
    @(posedge clk_sys) disable iff (!rst_sys_n) $past(
        rst_sys_n
    ) |-> $onehot(
        act_gray_q ^ $past(act_gray_q)
    );
  endproperty

  assert property (act_one_step)
  else $error("ASSERTION FAILED: activity code moved by other than one bit");

  // Gap toggle changes once per declared clk_ref stall, at the cycle after it starts
  property gap_toggle_at_stall;
    @(posedge clk_sys) disable iff (!rst_sys_n) $past(
        rst_sys_n
    ) |-> (gap_tgl_q != $past(
        gap_tgl_q
    )) == $past(
        ref_lost && !stall_seen_q
    );
  endproperty

  assert property (gap_toggle_at_stall)
  else $error("ASSERTION FAILED: gap toggle out of step with the declared clk_ref stalls");

  // Holding register stable while clk_ref reads it
  property hold_stable_at_read;
    @(posedge clk_ref) disable iff (!rst_ref_n) flag_changed |-> $stable(
        hold_q
    ) && (hold_q == $past(
        hold_q, 2
    ));
  endproperty

  property valid_one_cycle;
    @(posedge clk_ref) disable iff (!rst_ref_n) snap_valid_q |=> !snap_valid_q;
  endproperty

  property snap_held;
    @(posedge clk_ref) disable iff (!rst_ref_n) $past(
        rst_ref_n
    ) && !snap_valid_q |-> $stable(
        snap_q
    );
  endproperty

  assert property (hold_stable_at_read)
  else $error("ASSERTION FAILED: snapshot holding register changed while clk_ref read it");
  assert property (valid_one_cycle)
  else $error("ASSERTION FAILED: snap_valid longer than one cycle");
  assert property (snap_held)
  else $error("ASSERTION FAILED: snapshot output changed without snap_valid");

endmodule

bind wtb_snap_bridge wtb_snap_bridge_chk u_snap_bridge_chk (
    .clk_sys     (clk_sys),
    .rst_sys_n   (rst_sys_n),
    .clk_ref     (clk_ref),
    .rst_ref_n   (rst_ref_n),
    .hold_q      (hold_q),
    .flag_q      (flag_q),
    .tick        (tick_in.tick),
    .act_gray_q  (act_gray_q),
    .ref_lost    (ref_lost),
    .stall_seen_q(stall_seen_q),
    .gap_tgl_q   (gap_tgl_q),
    .flag_changed(flag_changed),
    .snap_valid_q(snap_valid_q),
    .snap_q      (snap_q)
);
