// Port-level checks of wtb_top, bound into the top by the testbench
module wtb_top_chk (
    input logic         clk_sys,
    input logic         rst_sys_n,
    input logic         clk_ref,
    input logic         rst_ref_n,
    input logic [11:0]  paddr,
    input logic         psel,
    input logic         penable,
    input logic         pwrite,
    input logic [31:0]  pwdata,
    input logic [3:0]   pstrb,
    input logic [2:0]   pprot,
    input logic [31:0]  prdata,
    input logic         pready,
    input logic         pslverr,
    input logic [31:0]  fault_in,
    input logic         irq,
    input logic         nmi,
    input logic         reset_req,
    input logic         safe_state,
    input logic         error_out,
    input logic [95:0]  tb_time,
    input logic         tb_valid,
    input logic [5:0]   tb_status
);

  timeunit 1ns; timeprecision 1ps;

  localparam int STATUS_ON_SECONDARY = 0;
  localparam int STATUS_DECAYING = 3;
  localparam int STATUS_LOCKOUT = 4;
  localparam real LSB_NS = 1.0 / 4294967296.0;
  localparam real SYS_PERIOD_NS = 1000.0 / 360.0;
  // cycles after a clk_sys restart in which tb_time may still hold its stale value
  localparam int RESTART_WINDOW = 16;

  // Settings written by the test
  logic [39:0] pri_inc = 40'h02_C71C_71C7;
  bit          exact_rate = 1'b0;
  logic [95:0] step_pending = '0;
  bit          step_seen = 1'b0;
  // a step while the rate is not exact: any advance above PRI_INC plus half the step
  bit          step_watch = 1'b0;
  int          step_count = 0;
  logic [95:0] step_advance = '0;
  bit          slew_watch = 1'b0;
  logic [95:0] slew_step_limit = '0;
  logic [95:0] slew_extra_sum = '0;
  longint      slew_cycles = 0;
  logic [31:0] react_irq_mask = '0;
  logic [31:0] react_nmi_mask = '0;
  logic [31:0] react_reset_mask = '0;
  logic [31:0] react_safe_mask = '0;
  bit          reaction_enable = 1'b0;

  // Results read by the test
  int          checks = 0;
  int          failures = 0;
  int          switch_count = 0;
  real         last_discontinuity_ns = 0.0;
  real         max_discontinuity_ns = 0.0;
  realtime     last_switch_time = 0.0;
  longint      sys_cycle = 0;
  longint      last_switch_cycle = 0;
  int          decrease_count = 0;
  int          restart_countdown = 0;
  // cycles from the rise of on_secondary to tb_status.decaying at the last failover
  int          decaying_lag = -1;
  int          lag_count = -1;
  int          stale_cycles = 0;
  int          max_stale_cycles = 0;
  realtime     last_sys_edge = 0.0;

  function automatic real time_ns(logic [95:0] value);
    return real'(value[95:32]) + real'(value[31:0]) * LSB_NS;
  endfunction

  function automatic void fail(string message);
    failures++;
    $display("ASSERTION FAILED: %s at %0t", message, $realtime);
  endfunction

  // Output history
  int          sys_run_cycles = 0;
  logic [95:0] previous_time;
  logic        previous_valid = 1'b0;
  logic [5:0]  previous_status = '0;
  logic [95:0] advance_history[4];
  logic        valid_history[4];
  int          change_countdown = 0;
  real         window_max_ns = 0.0;

  always @(posedge clk_sys or negedge rst_sys_n) begin
    if (!rst_sys_n) begin
      sys_run_cycles <= 0;
      previous_valid <= 1'b0;
      // A switch just before the reset must not judge the advance across it.
      change_countdown = 0;
    end else begin
      logic [95:0] advance;
      real         excess_ns;
      sys_cycle++;
      sys_run_cycles <= sys_run_cycles + 1;
      advance = tb_time - previous_time;

      // a gap in clk_sys opens the restart window, in which the output may hold until tb_valid falls
      if (last_sys_edge > 0.0 && ($realtime - last_sys_edge) > 4.0 * SYS_PERIOD_NS) begin
        restart_countdown = RESTART_WINDOW;
        stale_cycles = 0;
      end else if (restart_countdown > 0) begin
        restart_countdown--;
      end
      last_sys_edge = $realtime;
      if (restart_countdown > 0 && tb_valid) begin
        stale_cycles++;
        if (stale_cycles > max_stale_cycles) max_stale_cycles = stale_cycles;
      end else if (restart_countdown > 0) begin
        restart_countdown = 0;
      end

      // never decreasing outside a clk_sys reset
      if (sys_run_cycles > 3) begin
        checks++;
        if (tb_time < previous_time) begin
          decrease_count++;
          fail($sformatf("tb_time decreased from %h to %h", previous_time, tb_time));
        end
      end

      // exact primary rate and a single step
      if (exact_rate && sys_run_cycles > 3 && tb_valid && previous_valid && restart_countdown == 0) begin
        checks++;
        if (advance != 96'(pri_inc)) begin
          if (step_pending != '0 && !step_seen && advance == 96'(pri_inc) + step_pending) begin
            step_seen = 1'b1;
          end else begin
            fail($sformatf("tb_time advanced by %h, expected %h", advance, 96'(pri_inc)));
          end
        end
      end

      if (step_watch && sys_run_cycles > 3 && tb_valid && previous_valid &&
          advance > 96'(pri_inc) + (step_pending >> 1)) begin
        step_count++;
        step_advance = advance;
        step_seen = 1'b1;
      end

      // slew: the extra per cycle stays within the slew step
      if (slew_watch && sys_run_cycles > 3 && tb_valid && previous_valid) begin
        logic [95:0] extra;
        extra = advance - 96'(pri_inc);
        if (extra != '0) begin
          slew_cycles++;
          slew_extra_sum = slew_extra_sum + extra;
          checks++;
          if (extra > slew_step_limit && -extra > slew_step_limit)
            fail($sformatf("slew added %h in one cycle, limit %h", extra, slew_step_limit));
        end
      end

      // discontinuity around a switch
      advance_history[3] = advance_history[2];
      advance_history[2] = advance_history[1];
      advance_history[1] = advance_history[0];
      advance_history[0] = advance;
      // The first output after an invalid hold takes the source value and is not a switch step.
      valid_history[3] = valid_history[2];
      valid_history[2] = valid_history[1];
      valid_history[1] = valid_history[0];
      valid_history[0] = tb_valid && previous_valid;
      if (sys_run_cycles > 3 && tb_status[STATUS_ON_SECONDARY] != previous_status[STATUS_ON_SECONDARY]) begin
        switch_count++;
        last_switch_time = $realtime;
        last_switch_cycle = sys_cycle;
        change_countdown = 3;
        window_max_ns = 0.0;
        for (int i = 1; i < 4; i++) begin
          if (!valid_history[i]) continue;
          excess_ns = time_ns(advance_history[i] - 96'(pri_inc));
          if (advance_history[i] < 96'(pri_inc)) excess_ns = -time_ns(96'(pri_inc) - advance_history[i]);
          if (excess_ns < 0.0) excess_ns = -excess_ns;
          if (excess_ns > window_max_ns) window_max_ns = excess_ns;
        end
      end
      if (change_countdown > 0) begin
        excess_ns = (advance >= 96'(pri_inc)) ? time_ns(advance - 96'(pri_inc)) :
            time_ns(96'(pri_inc) - advance);
        if (valid_history[0] && excess_ns > window_max_ns) window_max_ns = excess_ns;
        change_countdown--;
        if (change_countdown == 0) begin
          last_discontinuity_ns = window_max_ns;
          if (window_max_ns > max_discontinuity_ns) max_discontinuity_ns = window_max_ns;
          checks++;
          if (window_max_ns > 40.0)
            fail($sformatf("discontinuity %.3f ns at a switch, limit 40 ns", window_max_ns));
        end
      end

      if (sys_run_cycles > 3 && tb_status[STATUS_ON_SECONDARY] && !previous_status[STATUS_ON_SECONDARY]) begin
        lag_count = 0;
        decaying_lag = -1;
      end
      if (lag_count >= 0) begin
        if (tb_status[STATUS_DECAYING]) begin
          decaying_lag = lag_count;
          lag_count = -1;
        end else if (lag_count > 64) begin
          lag_count = -1;
        end else begin
          lag_count++;
        end
      end

      // failback only through the gate
      if (sys_run_cycles > 3 && previous_status[STATUS_ON_SECONDARY] && !tb_status[STATUS_ON_SECONDARY]) begin
        checks++;
        if (tb_status[STATUS_LOCKOUT]) fail("failback while the lockout is counting");
      end

      previous_time   <= tb_time;
      previous_valid  <= tb_valid;
      previous_status <= tb_status;
    end
  end

  // Reactions to external faults
  int first_high_edges[32];
  int ref_edges = 0;
  logic [31:0] fault_in_q = '0;

  always @(posedge clk_ref) begin
    ref_edges++;
    for (int i = 0; i < 32; i++) begin
      if (fault_in[i] && !fault_in_q[i]) first_high_edges[i] = ref_edges;
      if (reaction_enable && rst_ref_n && fault_in[i] && fault_in_q[i] &&
          ref_edges == first_high_edges[i] + 5) begin
        if (react_irq_mask[i]) begin
          checks++;
          if (!irq) fail($sformatf("irq low 5 clk_ref cycles after fault_in[%0d] rose", i));
        end
        if (react_nmi_mask[i]) begin
          checks++;
          if (!nmi) fail($sformatf("nmi low 5 clk_ref cycles after fault_in[%0d] rose", i));
        end
        if (react_reset_mask[i]) begin
          checks++;
          if (!reset_req) fail($sformatf("reset_req low 5 clk_ref cycles after fault_in[%0d] rose", i));
        end
        if (react_safe_mask[i]) begin
          checks++;
          if (!safe_state) fail($sformatf("safe_state low 5 clk_ref cycles after fault_in[%0d] rose", i));
        end
      end
    end
    fault_in_q <= fault_in;
  end

  // APB protocol
  a_penable_with_psel :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) penable |-> psel)
  else fail("PENABLE without PSEL");

  a_setup_then_access :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) (psel && !penable) |=> (psel && penable))
  else fail("setup phase not followed by an access phase");

  a_stable_while_waiting :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n)
      (psel && penable && !pready) |=> (psel && penable && $stable(paddr) && $stable(pwrite)
      && $stable(pwdata) && $stable(pstrb) && $stable(pprot)))
  else fail("APB request changed while PREADY was low");

  a_slverr_with_ready :
  assert property (@(posedge clk_sys) disable iff (!rst_sys_n) pslverr |-> pready)
  else fail("PSLVERR without PREADY");

  a_no_ready_in_reset :
  assert property (@(posedge clk_sys) (!rst_sys_n && $past(!rst_sys_n) && sys_edges_seen > 2) |-> !pready)
  else fail("PREADY high during the clk_sys reset");

  a_safe_state_latched :
  assert property (@(posedge clk_ref) $fell(safe_state) |-> (!rst_ref_n || $past(!rst_ref_n)))
  else fail("safe_state fell without a clk_ref reset");

  // registers start random, so the first edges of each clock are skipped
  int sys_edges_seen = 0;
  int ref_edges_seen = 0;
  always @(posedge clk_sys) sys_edges_seen <= sys_edges_seen + 1;
  always @(posedge clk_ref) ref_edges_seen <= ref_edges_seen + 1;

  // the reset value is taken at the first edge after the pin falls, so it is sampled from the second
  a_outputs_in_ref_reset :
  assert property (@(posedge clk_ref) (!rst_ref_n && $past(!rst_ref_n) && ref_edges_seen > 2) |-> !(irq || nmi || reset_req || safe_state || error_out))
  else fail("clk_ref output not at its reset value during the clk_ref reset");

  a_outputs_in_sys_reset :
  assert property (@(posedge clk_sys) (!rst_sys_n && $past(!rst_sys_n) && sys_edges_seen > 2) |-> (tb_time == '0 && !tb_valid && tb_status == '0 && !pready && !pslverr && prdata == '0))
  else fail("clk_sys output not at its reset value during the clk_sys reset");

endmodule
