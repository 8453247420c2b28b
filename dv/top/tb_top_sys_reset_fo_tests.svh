// clk_sys reset alone while the failover request of clk_ref stays up, and after it has cleared

localparam real SRF_DISCONTINUITY_NS = 40.0;
// clk_sys 2% fast, confirmed by the detector two slots after the onset. The slow and phase checks
// of the reset set stay over across the three slots that each reset excludes.
localparam real SRF_SYS_PPM = 20000.0;
localparam int  SRF_VALID_LOW_EDGES = 7;
localparam int  SRF_VALID_HIGH_EDGES = 12;
localparam int  SRF_FOLLOW_CYCLES = 3000;
localparam int  SRF_ROUNDS = 1;
localparam int  SRF_SWITCH_RESETS = 8;
localparam int  SRF_HELD_RESETS = 2;

real srf_anchor_ns;
real srf_worst_ns;
int  srf_rounds;

// Output phase against the crystal. With a zero trim the secondary advances by exactly SEC_INC
// per tick, so the secondary plus its latency keeps one phase against the crystal.
function automatic real srf_phase_ns();
  return ns_of(tb_time) - crystal_ns();
endfunction

// The primary was loaded from the secondary and clk_sys is nominal, so its phase is the
// secondary's. Taken as the mean of a few ticks, to smooth the clk_sys quantization.
task automatic srf_anchor(input string what);
  real sum;
  sum = 0.0;
  check(tb_valid === 1'b1 && tb_status == 6'h0, $sformatf("%s: anchor on the primary, tb_status %h", what,
                                                        tb_status));
  for (int i = 0; i < 32; i++) begin
    wait_ticks(1);
    @(posedge clk_sys);
    sum += srf_phase_ns();
  end
  srf_anchor_ns = sum / 32.0;
  $display("sys reset failover: %s anchor %.3f ns", what, srf_anchor_ns);
endtask

// Failback after the request has cleared, with the offset decayed
task automatic srf_wait_primary();
  fork
    wait (tb_status === 6'h0);
    wait_slots(30);
  join_any
  disable fork;
endtask

// Servo gains of zero keep the trim at SERVO_TRIM (zero), so the secondary needs no disciplined
// slot to be known. A clk_sys reset brings the reset set back, so this is committed again
// before each case.
task automatic srf_configure(input int input_index);
  bit error;
  longint done_tick;
  cfg_write_t writes[$];
  writes.push_back(cw(A_SERVO_KP, 32'h0));
  writes.push_back(cw(A_SERVO_KI, 32'h0));
  writes.push_back(cw(A_FO_CTRL, 32'd2));
  writes.push_back(cw(A_GRACE, 32'd1));
  writes.push_back(cw(A_XC_BAND, FO_WIDE_BAND));
  writes.push_back(cw(A_DET_WIN, 32'h0000_0A0A));
  writes.push_back(cw(A_DET_PHASE_LEAK, 32'h0000_4000));
  for (int fault = 3; fault <= 6; fault++) writes.push_back(cw(A_FAULT_CFG + 12'(4 * fault), 32'h0000_002D));
  if (input_index >= 0) writes.push_back(cw(A_FAULT_CFG + 12'(4 * (32 + input_index)), 32'h0000_002B));
  commit(writes, error);
  check(!error, "configuration accepted");
  wait_commit_done(2, done_tick);
  wait_slots(2);
endtask

// Output after the release. tb_valid stays low through the skipped first tick and the eight
// ticks after it, then the output must run within the discontinuity bound of the secondary,
// never backward, with the select as expected.
// With select_free the output is judged only once the select is on the secondary, because a
// reset that ends at the confirmation edge can delay the request by more than the window.
task automatic srf_follow(input bit on_secondary, input string what, input bit select_free = 1'b0);
  int ref_edges;
  int sys_cycles;
  bit risen;
  logic [95:0] previous;
  real worst;
  int select_cycle;
  int off_cycles;
  int falls;
  int wrong_select;
  repeat (2) @(posedge clk_sys);
  ref_edges = 0;
  risen = 1'b0;
  sys_cycles = 0;
  select_cycle = -1;
  fork
    begin
      forever begin
        @(posedge clk_ref);
        ref_edges++;
      end
    end
    begin
      while (ref_edges <= SRF_VALID_HIGH_EDGES && !risen) begin
        @(posedge clk_sys);
        sys_cycles++;
        if (tb_status[0] === 1'b1 && select_cycle < 0) select_cycle = sys_cycles;
        if (tb_valid === 1'b1) begin
          risen = 1'b1;
          check(ref_edges >= SRF_VALID_LOW_EDGES,
                $sformatf("%s: tb_valid high %0d clk_ref edges after the reset ended", what, ref_edges));
        end
      end
    end
  join_any
  disable fork;
  check(risen, $sformatf("%s: tb_valid still low %0d clk_ref edges after the reset ended", what,
                         SRF_VALID_HIGH_EDGES));
  $display("sys reset failover: %s, on_secondary at cycle %0d and tb_valid at cycle %0d (%0d clk_ref edges) after the reset",
           what, select_cycle, sys_cycles, ref_edges);
  if (!risen) return;
  previous = tb_time;
  worst = 0.0;
  sys_cycles = 0;
  off_cycles = 0;
  falls = 0;
  wrong_select = 0;
  repeat (SRF_FOLLOW_CYCLES) begin
    real away;
    @(posedge clk_sys);
    if (tb_valid !== 1'b1) continue;
    if (select_free && tb_status[0] !== 1'b1) continue;
    sys_cycles++;
    away = srf_phase_ns() - srf_anchor_ns;
    if (away < 0.0) away = -away;
    if (away > worst) worst = away;
    if (away > SRF_DISCONTINUITY_NS && off_cycles++ == 0)
      $display("%s: first valid cycle off the secondary, tb_time %.3f ns, %.3f ns away", what, ns_of(tb_time),
               srf_phase_ns() - srf_anchor_ns);
    if (tb_time < previous) falls++;
    if (tb_status[0] !== on_secondary) wrong_select++;
    previous = tb_time;
  end
  check(off_cycles == 0, $sformatf("%s: %0d valid cycles more than %.0f ns off the secondary, at most %.3f ns",
                                   what, off_cycles, SRF_DISCONTINUITY_NS, worst));
  check(falls == 0, $sformatf("%s: tb_time fell in %0d valid cycles", what, falls));
  check(wrong_select == 0, $sformatf("%s: on_secondary not %b in %0d valid cycles", what, on_secondary,
                                     wrong_select));
  if (select_free)
    $display("sys reset failover: %s, %0d valid cycles on the secondary judged, %0d on the primary not judged",
             what, sys_cycles, SRF_FOLLOW_CYCLES - sys_cycles);
  else
    check(sys_cycles > SRF_FOLLOW_CYCLES / 2, $sformatf("%s: tb_valid high in only %0d of %0d cycles", what,
                                                        sys_cycles, SRF_FOLLOW_CYCLES));
  if (worst > srf_worst_ns) srf_worst_ns = worst;
  $display("sys reset failover: %s, valid after the reset, at most %.3f ns off the secondary", what, worst);
endtask

task automatic srf_first_read(input string what);
  logic [31:0] data;
  bit error;
  bit ready_first;
  int waits;
  first_cycle_access(A_SYS_IRQ_EN, data, error, ready_first, 3, waits);
  check(ready_first, $sformatf("%s: wait state for a setup phase in the first cycle", what));
  check(!error && data == SYS_IRQ_EN_RESET, $sformatf("%s: SYS_IRQ_EN %h, error %0d", what, data, error));
endtask

// One clk_sys reset at a random phase and of random length. With traffic a read is held across
// the reset, otherwise a read is placed in the first cycle after it.
task automatic srf_reset(input bit traffic, input bit on_secondary, input string what,
                         input longint release_tick = -1, input int switch_delay = -1);
  int length_ns;
  bit error;
  logic [31:0] data;
  if (release_tick >= 0) begin
    // start after the boundary snapshot has arrived, so that the slot is judged
    length_ns = $urandom_range(64, 120);
    do @(negedge clk_ref); while (model.tick < release_tick - (length_ns + 19) / 20);
    traffic = 1'b0;
  end else begin
    length_ns = $urandom_range(80, 1500);
    wait_ticks($urandom_range(1, 400));
  end
  #($urandom_range(0, 19999) * 1ps);
  if (switch_delay >= 0) traffic = 1'b0;
  $display("sys reset failover: %s, clk_sys reset of %0d ns at tick %0d (%s)", what, length_ns, model.tick,
           switch_delay >= 0 ? $sformatf("unlock and switch to the secondary from cycle %0d", switch_delay + 1) :
           traffic ? "read held" : "read in the first cycle");
  srf_rounds++;
  fork
    begin
      if (traffic) repeat ($urandom_range(4, 40)) rd(12'(4 * $urandom_range(0, 17)), data);
    end
    begin
      if (traffic) begin
        wait_sys($urandom_range(4, 60));
        @(negedge clk_sys);
      end
      rst_sys_n = 1'b0;
      model.sys_reset_event();
      slot_disturbed = 1'b1;
      @(posedge clk_sys);
      repeat (length_ns * 36 / 100) begin
        @(posedge clk_sys);
        check(tb_valid === 1'b0 && tb_time === '0 && tb_status === '0,
              $sformatf("%s: outputs in reset tb_valid %b tb_status %h", what, tb_valid, tb_status));
      end
      @(negedge clk_sys);
      rst_sys_n = 1'b1;
      if (release_tick >= 0) begin
        fork
          srf_follow(on_secondary, what, 1'b1);
          srf_first_read(what);
        join
      end else if (switch_delay >= 0) begin
        fork
          srf_follow(on_secondary, what);
          begin
            repeat (2 + switch_delay) @(posedge clk_sys);
            agent.access(A_LOCK, 1'b1, UNLOCK_KEY1, data, error, 4'hF, 3'b001, 1'b1);
            agent.access(A_LOCK, 1'b1, UNLOCK_KEY2, data, error, 4'hF, 3'b001, 1'b1);
            agent.access(A_CTRL, 1'b1, 32'h2, data, error, 4'hF, 3'b001, 1'b1);
            check(!error, $sformatf("%s: switch_secondary accepted", what));
          end
        join
      end else if (traffic) begin
        srf_follow(on_secondary, what);
      end else begin
        fork
          srf_follow(on_secondary, what);
          srf_first_read(what);
        join
      end
    end
  join
endtask

task automatic test_sys_reset_failover();
  int index;
  reseed_from_plusarg();
  index = $urandom_range(0, 31);
  srf_worst_ns = 0.0;
  srf_rounds = 0;
  agent.unlock();
  wait_slots(1);

  // request cleared: fault_in with failover, confirmed, then released before the reset
  srf_configure(index);
  srf_anchor("request cleared");
  wait_ticks($urandom_range(1, 500));
  @(negedge clk_ref);
  fault_in[index] = 1'b1;
  fork
    wait (tb_status[0] === 1'b1);
    wait_ticks(20);
  join_any
  disable fork;
  check(tb_status[0] === 1'b1, $sformatf("on the secondary after fault_in[%0d]", index));
  wait_ticks($urandom_range(20, 400));
  @(negedge clk_ref);
  fault_in[index] = 1'b0;
  wait_ticks(12);
  check(tb_status[0] === 1'b1, "still on the secondary before the reset");
  srf_reset(1'b1, 1'b0, "request cleared");
  wait_slots(1);
  srf_reset(1'b0, 1'b0, "request cleared");

  // manual switch right after the reset, which may come between the first primary load and the
  // first interpolator load
  for (int round = 0; round < SRF_SWITCH_RESETS; round++) begin
    int delay;
    delay = $urandom_range(1, 5);
    srf_reset(1'b0, 1'b1, $sformatf("switch after the reset, reset %0d", round), -1, delay);
    wait_slots(1);
  end

  // the reset clears the switch, whatever the output did after it
  srf_reset(1'b0, 1'b0, "after the switches");

  // request held. The first reset of each round ends a few ticks around the confirmation edge
  // of the detector faults that the model predicts, so that the request reaches clk_sys with the
  // first ticks after the reset, and the later ones find it held.
  for (int round = 0; round < SRF_ROUNDS; round++) begin
    longint due_before;
    longint release_tick;
    int shift;
    string what;
    wait_slots(1);
    srf_configure(-1);
    srf_wait_primary();
    srf_anchor($sformatf("round %0d", round));
    due_before = confirm_tick_due;
    wait_ticks($urandom_range(1, 1000));
    u_osc_sys.set_ppm(SRF_SYS_PPM);
    while (confirm_tick_due == due_before && tb_status[0] !== 1'b1) wait_ticks(1);
    check(tb_status[0] !== 1'b1, $sformatf("round %0d: failover ahead of the predicted confirmation", round));
    shift = $urandom_range(0, 2) - 2;
    release_tick = confirm_tick_due + shift;
    what = $sformatf("request rising, round %0d, release %0d ticks from the confirmation edge %0d", round,
                     shift, confirm_tick_due);
    srf_reset(1'b0, 1'b1, what, release_tick);
    for (int held = 0; held < SRF_HELD_RESETS; held++) begin
      wait_slots(4);
      srf_reset(held % 2 == 0, 1'b1, $sformatf("request held, round %0d, reset %0d", round, held));
    end
    check(tb_status[0] === 1'b1 && tb_status[5] === 1'b1, $sformatf("round %0d: holdover at the end, tb_status %h",
                                                                 round, tb_status));
    u_osc_sys.set_ppm(0.0);
  end
  $display("sys reset failover: %0d resets, worst distance from the secondary %.3f ns (bound %.0f ns)",
           srf_rounds, srf_worst_ns, SRF_DISCONTINUITY_NS);
endtask
