// Reference ticks into clk_sys. Every clk_ref edge writes the bundle of the new tick
// into one of two banks (by tick parity) and moves an 8-bit Gray count. clk_sys
// synchronizes the count, and on a change it takes the bank of the decoded tick, which
// is never rewritten for two ticks, so a late first look after a clk_sys stall or reset
// still finds it whole. A bank also holds its tick number, and a sample whose number
// disagrees with the count is skipped, which drops stale counts left in the synchronizer.
// A second Gray count of clk_ref cycles runs through clk_ref resets, so clk_sys can tell
// that it missed clk_ref edges even when the tick count has meanwhile returned to zero.
// That count wraps, so clk_ref also watches clk_sys echo it back and flags every long
// silence, which catches the stalls that move the count by a whole number of wraps.
// The tick Gray count also goes out to clk_net, which takes its network samples from it.
module wtb_tick_bridge
  import wtb_pkg::*;
(
    input  logic              clk_ref,
    input  logic              rst_ref_n,
    input  logic              clk_sys,
    input  logic              rst_sys_n,
    input  logic              rst_sys_pin_n,
    input  logic              rst_ref_pin_n,
    input  tick_bundle_t      bundle_next,
    input  tick_num_t         tick_num_next,
    input  logic              sys_lost,
    output tick_num_t         tick_gray,
           wtb_tick_if.bridge tick_out
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned CYCLE_W = 10;
  localparam int unsigned SILENCE_CYCLES = 8;
  localparam int unsigned SILENCE_W = $clog2(SILENCE_CYCLES + 1);

  typedef logic [CYCLE_W-1:0] cycle_t;

  function automatic tick_num_t to_gray(tick_num_t value);
    return value ^ (value >> 1);
  endfunction

  function automatic tick_num_t from_gray(tick_num_t code);
    tick_num_t value;
    value[TICK_CNT_W-1] = code[TICK_CNT_W-1];
    for (int i = TICK_CNT_W - 2; i >= 0; i--) begin
      value[i] = value[i+1] ^ code[i];
    end
    return value;
  endfunction

  function automatic cycle_t cycle_gray_next(cycle_t code);
    cycle_t value;
    value[CYCLE_W-1] = code[CYCLE_W-1];
    for (int i = CYCLE_W - 2; i >= 0; i--) begin
      value[i] = value[i+1] ^ code[i];
    end
    value = value + 1'b1;
    return value ^ (value >> 1);
  endfunction

  // Ref side banks and Gray count. The parity of a tick number is its bank, so a bank keeps
  // only the upper bits. Bank 1 also keeps whether it was written since the reset, so that its
  // reset content never passes for an odd tick.
  localparam int unsigned BANK_NUM_W = TICK_CNT_W - 1;

  tick_bundle_t                  bank_bundle_q    [BANKS];
  logic         [BANK_NUM_W-1:0] bank_num_q       [BANKS];
  logic                          odd_filled_q;
  tick_num_t                     gray_q;
  logic                          bank_select_next;

  assign bank_select_next = tick_num_next[0];

  always_ff @(posedge clk_ref) begin
    if (!rst_ref_n) begin
      gray_q       <= '0;
      odd_filled_q <= 1'b0;
      for (int unsigned bank = 0; bank < BANKS; bank++) begin
        bank_bundle_q[bank] <= '0;
        bank_num_q[bank]    <= '0;
      end
    end else begin
      gray_q                          <= to_gray(tick_num_next);
      odd_filled_q                    <= odd_filled_q || bank_select_next;
      bank_bundle_q[bank_select_next] <= bundle_next;
      bank_num_q[bank_select_next]    <= tick_num_next[TICK_CNT_W-1:1];
    end
  end

  assign tick_gray = gray_q;

  // Silence level of each bank (see the echo below). A bank carries the level that clk_sys
  // sees beside its tick count, so a count that sat in the synchronizer over a long stall never
  // matches a bank written since, even where the tick numbers have wrapped onto it.
  logic             rst_cycle_n;
  logic             silence_tgl_next;
  logic             silence_sync;
  logic [BANKS-1:0] bank_silence_q;

  always_ff @(posedge clk_ref) begin
    if (!rst_cycle_n) begin
      bank_silence_q <= '0;
    end else if (!rst_ref_n) begin
      bank_silence_q <= {BANKS{silence_tgl_next}};
    end else begin
      bank_silence_q[bank_select_next] <= silence_tgl_next;
    end
  end

  // Count into clk_sys
  tick_num_t gray_sync;

  wtb_sync #(
      .WIDTH      (TICK_CNT_W),
      .RESET_VALUE('0)
  ) u_gray_sync (
      .clk  (clk_sys),
      .rst_n(rst_sys_n),
      .d    (gray_q),
      .q    (gray_sync)
  );

  // Change detect and bank check
  tick_num_t    sync_num;
  logic         bank_select;
  tick_num_t    bank_num;
  tick_bundle_t bank_bundle;
  logic         bank_level;
  logic         count_changed;
  logic         bank_match;
  logic         sample;

  assign sync_num      = from_gray(gray_sync);
  assign bank_select   = sync_num[0];
  assign bank_num      = {bank_num_q[bank_select], bank_select};
  assign bank_bundle   = bank_bundle_q[bank_select];
  assign bank_level    = bank_silence_q[bank_select] == silence_sync;
  assign count_changed = sync_num != tick_out.tick_num;
  assign bank_match    = bank_num == sync_num && (!bank_select || odd_filled_q) && bank_level;
  assign sample        = count_changed && bank_match;

  // Observed tick
  logic         tick_q;
  logic         skipped_q;
  tick_num_t    tick_num_q;
  tick_bundle_t bundle_q;

  always_ff @(posedge clk_sys) begin
    if (!rst_sys_n) begin
      tick_q     <= 1'b0;
      skipped_q  <= 1'b0;
      tick_num_q <= '0;
      bundle_q   <= '0;
    end else begin
      tick_q    <= sample;
      skipped_q <= sample && (sync_num != tick_out.tick_num + 1'b1);
      if (sample) begin
        tick_num_q <= sync_num;
        bundle_q   <= bank_bundle;
      end
    end
  end

  // Holdover corrections. A bundle with valid set and a new correction parity brings a
  // correction, also when clk_sys skipped the tick that carried hold_corr_valid. The first
  // sample after the clk_sys reset and bundles without valid only take the parity.
  logic hold_gen_seen_q;
  logic hold_synced_q;
  logic hold_corr_new_q;

  always_ff @(posedge clk_sys) begin
    if (!rst_sys_n) begin
      hold_gen_seen_q <= 1'b0;
      hold_synced_q   <= 1'b0;
      hold_corr_new_q <= 1'b0;
    end else begin
      hold_corr_new_q <= sample && hold_synced_q && bank_bundle.valid &&
          (bank_bundle.hold_gen != hold_gen_seen_q);
      if (sample) begin
        hold_gen_seen_q <= bank_bundle.hold_gen;
        hold_synced_q   <= 1'b1;
      end
    end
  end

  assign tick_out.hold_corr_new = hold_corr_new_q;

  assign tick_out.tick     = tick_q;
  assign tick_out.skipped  = skipped_q;
  assign tick_out.tick_num = tick_num_q;
  assign tick_out.bundle   = bundle_q;

  // Vote levels kept in clk_sys. Only bundles with vote_valid carry them, so a clk_ref reset
  // or stall, which sends bundles without it until the vote has reloaded, leaves them alone.
  net_state_e net_state_kept_q;
  logic       sec_distrusted_kept_q;
  logic       pri_blamed_kept_q;

  always_ff @(posedge clk_sys) begin
    if (!rst_sys_n) begin
      net_state_kept_q      <= NET_OFF;
      sec_distrusted_kept_q <= 1'b0;
      pri_blamed_kept_q     <= 1'b0;
    end else if (sample && bank_bundle.vote_valid) begin
      net_state_kept_q      <= bank_bundle.net_state;
      sec_distrusted_kept_q <= bank_bundle.sec_distrusted;
      pri_blamed_kept_q     <= bank_bundle.pri_blamed;
    end
  end

  assign tick_out.net_state_kept      = net_state_kept_q;
  assign tick_out.sec_distrusted_kept = sec_distrusted_kept_q;
  assign tick_out.pri_blamed_kept     = pri_blamed_kept_q;

  // Ref reset pin into clk_sys
  logic ref_in_reset;

  wtb_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_ref_reset_sync (
      .clk  (clk_sys),
      .rst_n(rst_sys_n),
      .d    (!rst_ref_pin_n),
      .q    (ref_in_reset)
  );

  assign tick_out.ref_in_reset = ref_in_reset;

  // Lost clk_sys declaration into clk_sys. After a stall the synchronizer still holds the low
  // level of before the stop and takes the declaration at the first edge, so clk_sys learns of
  // its own stall two edges after the restart, long before it observes a tick.
  logic sys_lost_sync;

  wtb_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_sys_lost_sync (
      .clk  (clk_sys),
      .rst_n(rst_sys_n),
      .d    (sys_lost),
      .q    (sys_lost_sync)
  );

  assign tick_out.sys_lost = sys_lost_sync;

  // Ref cycle count. It is cleared by the clk_sys reset and not by the clk_ref reset,
  // because the crystal keeps running while its domain is held in reset.
  cycle_t cycle_gray_q;

  wtb_reset_sync u_cycle_reset_sync (
      .clk      (clk_ref),
      .rst_pin_n(rst_sys_pin_n),
      .rst_n    (rst_cycle_n)
  );

  always_ff @(posedge clk_ref) begin
    if (!rst_cycle_n) begin
      cycle_gray_q <= '0;
    end else begin
      cycle_gray_q <= cycle_gray_next(cycle_gray_q);
    end
  end

  // Missed clk_ref edges. Between two clk_sys cycles the count moves by at most one
  // step, so any other move means clk_sys stopped. We compare against the last value
  // and its successor, both registered, and arm only after the first single step, so
  // a count left over from before a clk_sys reset is not taken for a stall.
  cycle_t cycle_sync;
  cycle_t cycle_last_q;
  cycle_t cycle_next_q;
  logic   cycle_armed_q;
  logic   cycle_moved;
  logic   cycle_stepped;

  wtb_sync #(
      .WIDTH      (CYCLE_W),
      .RESET_VALUE('0)
  ) u_cycle_sync (
      .clk  (clk_sys),
      .rst_n(rst_sys_n),
      .d    (cycle_gray_q),
      .q    (cycle_sync)
  );

  assign cycle_moved   = cycle_sync != cycle_last_q;
  assign cycle_stepped = cycle_sync == cycle_next_q;

  // Echo of the count into clk_ref. After SILENCE_CYCLES clk_ref cycles without a move of
  // the echo, the silence level toggles once and the last code of the echo is kept. The
  // echo crosses on the fly, and a code caught between two steps only counts as a move, so
  // its bits need no bound tighter than the held buses.
  cycle_t                 echo_sync;
  cycle_t                 echo_last_q;
  logic                   echo_moved;
  logic   [SILENCE_W-1:0] quiet_q;
  logic                   silence_armed_q;
  logic                   silence_tgl_q;
  cycle_t                 silence_code_q;
  cycle_t                 silence_code_next_q;
  logic                   silence_start;

  wtb_sync #(
      .WIDTH      (CYCLE_W),
      .RESET_VALUE('0)
  ) u_echo_sync (
      .clk  (clk_ref),
      .rst_n(rst_cycle_n),
      .d    (cycle_sync),
      .q    (echo_sync)
  );

  assign echo_moved       = echo_sync != echo_last_q;
  assign silence_start    = silence_armed_q && quiet_q == SILENCE_W'(SILENCE_CYCLES);
  assign silence_tgl_next = silence_tgl_q ^ silence_start;

  always_ff @(posedge clk_ref) begin
    if (!rst_cycle_n) begin
      echo_last_q         <= '0;
      quiet_q             <= '0;
      silence_armed_q     <= 1'b0;
      silence_tgl_q       <= 1'b0;
      silence_code_q      <= '0;
      silence_code_next_q <= cycle_gray_next('0);
    end else begin
      echo_last_q <= echo_sync;
      if (echo_moved) begin
        quiet_q <= '0;
      end else if (quiet_q != SILENCE_W'(SILENCE_CYCLES)) begin
        quiet_q <= quiet_q + 1'b1;
      end
      silence_armed_q <= (silence_armed_q && !silence_start) || echo_moved;
      silence_tgl_q   <= silence_tgl_next;
      if (silence_start) begin
        silence_code_q      <= echo_last_q;
        silence_code_next_q <= cycle_gray_next(echo_last_q);
      end
    end
  end

  // Silence level into clk_sys. The code is held from the toggle until clk_sys has run again,
  // so it is read without a synchronizer. A new silence counts only while clk_sys still sits at
  // the recorded code or one step past it. A silence flagged just after a restart, before the
  // echo came back, finds clk_sys well past it, and the count compare has taken that stall.
  logic silence_seen_q;
  logic silence_new;
  logic silence_here;
  logic count_jumped;
  logic silence_stall;
  logic stall_q;

  wtb_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_silence_sync (
      .clk  (clk_sys),
      .rst_n(rst_sys_n),
      .d    (silence_tgl_q),
      .q    (silence_sync)
  );

  assign silence_new   = silence_sync != silence_seen_q;
  assign silence_here  = cycle_last_q == silence_code_q || cycle_last_q == silence_code_next_q;
  assign count_jumped  = cycle_moved && !cycle_stepped;
  assign silence_stall = silence_new && silence_here;

  always_ff @(posedge clk_sys) begin
    if (!rst_sys_n) begin
      cycle_last_q   <= '0;
      cycle_next_q   <= cycle_gray_next('0);
      cycle_armed_q  <= 1'b0;
      silence_seen_q <= 1'b0;
      stall_q        <= 1'b0;
    end else begin
      cycle_last_q   <= cycle_sync;
      cycle_next_q   <= cycle_gray_next(cycle_sync);
      cycle_armed_q  <= cycle_armed_q || (cycle_moved && cycle_stepped);
      silence_seen_q <= silence_sync;
      stall_q        <= cycle_armed_q && (count_jumped || silence_stall);
    end
  end

  assign tick_out.stall = stall_q;

endmodule
