// Assertions of the tick bridge
module wtb_tick_bridge_chk
  import wtb_pkg::*;
#(
    parameter int unsigned CYCLE_W = 10
) (
    input logic                       clk_ref,
    input logic                       rst_ref_n,
    input logic                       clk_sys,
    input logic                       rst_sys_n,
    input tick_num_t                  gray_q,
    input logic                       bank_select_next,
    input tick_bundle_t               bank_bundle_0,
    input tick_bundle_t               bank_bundle_1,
    input tick_num_t                  bank_num_0,
    input tick_num_t                  bank_num_1,
    input logic                       bank_select,
    input logic                       count_changed,
    input logic                       bank_match,
    input logic                       sample,
    input logic                       tick_q,
    input tick_num_t                  tick_num_q,
    input tick_bundle_t               bundle_q,
    input logic                       hold_corr_new_q,
    input net_state_e                 net_state_kept_q,
    input logic                       sec_distrusted_kept_q,
    input logic                       pri_blamed_kept_q,
    input logic                       rst_cycle_n,
    input logic                       silence_start,
    input logic         [CYCLE_W-1:0] silence_code_q,
    input logic         [CYCLE_W-1:0] silence_code_next_q,
    input logic                       stall_q
);

  localparam int unsigned MISMATCH_LIMIT = 2;

  // Ref side count and banks
  property gray_one_step;
    @(posedge clk_ref) disable iff (!rst_ref_n) $past(
        rst_ref_n
    ) |-> $onehot(
        gray_q ^ $past(gray_q)
    );
  endproperty

  property other_bank_kept_0;
    @(posedge clk_ref) disable iff (!rst_ref_n) $past(
        rst_ref_n
    ) && $past(
        bank_select_next
    ) |-> $stable(
        bank_bundle_0
    ) && $stable(
        bank_num_0
    );
  endproperty

  property other_bank_kept_1;
    @(posedge clk_ref) disable iff (!rst_ref_n) $past(
        rst_ref_n
    ) && !$past(
        bank_select_next
    ) |-> $stable(
        bank_bundle_1
    ) && $stable(
        bank_num_1
    );
  endproperty

  assert property (gray_one_step)
  else $error("ASSERTION FAILED: tick Gray count moved by other than one bit");
  assert property (other_bank_kept_0)
  else $error("ASSERTION FAILED: tick bank 0 written out of turn");
  assert property (other_bank_kept_1)
  else $error("ASSERTION FAILED: tick bank 1 written out of turn");

  // Slot ticks are multiples of 1024, so bank 1 never holds one and its slot bit stays low.
  // Synthesis removes that bit as constant.
  property odd_bank_no_slot;
    @(posedge clk_ref) disable iff (!rst_ref_n) !bank_bundle_1.slot;
  endproperty

  assert property (odd_bank_no_slot)
  else $error("ASSERTION FAILED: slot tick stored in the odd tick bank");

  // The sampled bank has not moved since the count was first registered in clk_sys
  property bank_0_stable;
    @(posedge clk_sys) disable iff (!rst_sys_n) sample && !bank_select |-> $stable(
        bank_bundle_0
    ) && (bank_bundle_0 == $past(
        bank_bundle_0, 2
    ));
  endproperty

  property bank_1_stable;
    @(posedge clk_sys) disable iff (!rst_sys_n) sample && bank_select |-> $stable(
        bank_bundle_1
    ) && (bank_bundle_1 == $past(
        bank_bundle_1, 2
    ));
  endproperty

  assert property (bank_0_stable)
  else $error("ASSERTION FAILED: tick bank 0 changed while it was sampled");
  assert property (bank_1_stable)
  else $error("ASSERTION FAILED: tick bank 1 changed while it was sampled");

  // A stale count can sit in the synchronizer for at most its two stages
  logic [1:0] mismatch_run_q;

  always_ff @(posedge clk_sys) begin
    if (!rst_sys_n) begin
      mismatch_run_q <= '0;
    end else if (count_changed && !bank_match) begin
      if (mismatch_run_q != '1) begin
        mismatch_run_q <= mismatch_run_q + 1'b1;
      end
    end else begin
      mismatch_run_q <= '0;
    end
  end

  property mismatch_short;
    @(posedge clk_sys) disable iff (!rst_sys_n) mismatch_run_q <= 2'(MISMATCH_LIMIT);
  endproperty

  assert property (mismatch_short)
  else $error("ASSERTION FAILED: tick bank number disagrees with the count for too long");

  // Observed ticks
  property no_duplicate;
    @(posedge clk_sys) disable iff (!rst_sys_n) $past(
        rst_sys_n
    ) && tick_q |-> tick_num_q != $past(
        tick_num_q
    );
  endproperty

  property held_between_ticks;
    @(posedge clk_sys) disable iff (!rst_sys_n) $past(
        rst_sys_n
    ) && !tick_q |-> $stable(
        tick_num_q
    ) && $stable(
        bundle_q
    );
  endproperty

  assert property (no_duplicate)
  else $error("ASSERTION FAILED: tick pulse repeats the previous tick number");
  assert property (held_between_ticks)
  else $error("ASSERTION FAILED: tick number or bundle changed without a tick");

  // Vote levels kept from the last observed bundle with vote_valid
  property kept_taken;
    @(posedge clk_sys) disable iff (!rst_sys_n) tick_q && bundle_q.vote_valid |->
        net_state_kept_q == bundle_q.net_state &&
        sec_distrusted_kept_q == bundle_q.sec_distrusted &&
        pri_blamed_kept_q == bundle_q.pri_blamed;
  endproperty

  property kept_held;
    @(posedge clk_sys) disable iff (!rst_sys_n) $past(
        rst_sys_n
    ) && !(tick_q && bundle_q.vote_valid) |-> $stable(
        net_state_kept_q
    ) && $stable(
        sec_distrusted_kept_q
    ) && $stable(
        pri_blamed_kept_q
    );
  endproperty

  assert property (kept_taken)
  else $error("ASSERTION FAILED: kept vote levels differ from the bundle with vote_valid");
  assert property (kept_held)
  else $error("ASSERTION FAILED: kept vote levels changed without a bundle with vote_valid");

  // A correction flag comes only with an observed tick of a valid bundle
  property corr_new_with_tick;
    @(posedge clk_sys) disable iff (!rst_sys_n) hold_corr_new_q |-> tick_q && bundle_q.valid;
  endproperty

  assert property (corr_new_with_tick)
  else $error("ASSERTION FAILED: correction flag without an observed tick of a valid bundle");

  // The kept code of a silence is held from its toggle until the next one, because clk_sys
  // reads it without a synchronizer
  property silence_code_held;
    @(posedge clk_ref) disable iff (!rst_cycle_n) $past(
        rst_cycle_n
    ) && !$past(
        silence_start
    ) |-> $stable(
        silence_code_q
    ) && $stable(
        silence_code_next_q
    );
  endproperty

  // The count compare and the silence level answer one stall with one pulse
  property stall_single;
    @(posedge clk_sys) disable iff (!rst_sys_n) stall_q |=> !stall_q;
  endproperty

  assert property (silence_code_held)
  else $error("ASSERTION FAILED: kept silence code changed without a toggle");
  assert property (stall_single)
  else $error("ASSERTION FAILED: stall pulse longer than one clk_sys cycle");

endmodule

bind wtb_tick_bridge wtb_tick_bridge_chk #(
    .CYCLE_W(CYCLE_W)
) u_tick_bridge_chk (
    .clk_ref              (clk_ref),
    .rst_ref_n            (rst_ref_n),
    .clk_sys              (clk_sys),
    .rst_sys_n            (rst_sys_n),
    .gray_q               (gray_q),
    .bank_select_next     (bank_select_next),
    .bank_bundle_0        (bank_bundle_q[0]),
    .bank_bundle_1        (bank_bundle_q[1]),
    .bank_num_0           ({bank_num_q[0], 1'b0}),
    .bank_num_1           ({bank_num_q[1], odd_filled_q}),
    .bank_select          (bank_select),
    .count_changed        (count_changed),
    .bank_match           (bank_match),
    .sample               (sample),
    .tick_q               (tick_q),
    .tick_num_q           (tick_num_q),
    .bundle_q             (bundle_q),
    .hold_corr_new_q      (hold_corr_new_q),
    .net_state_kept_q     (net_state_kept_q),
    .sec_distrusted_kept_q(sec_distrusted_kept_q),
    .pri_blamed_kept_q    (pri_blamed_kept_q),
    .rst_cycle_n          (rst_cycle_n),
    .silence_start        (silence_start),
    .silence_code_q       (silence_code_q),
    .silence_code_next_q  (silence_code_next_q),
    .stall_q              (stall_q)
);
