// Top-level tests of clk_ref resets in an offset decay, of manual switches on a disciplined loop and
// of ref-window accesses over a stalled clk_sys

// Offset decay over clk_ref resets

// clk_sys 3% fast for 13.3 us puts the primary 400 ns ahead of the secondary, and with +behind 3%
// slow puts it 400 ns behind, for a negative offset. The raised detector
// thresholds keep that burst from confirming, and slow windows of one slot keep the request hold
// after each clk_ref reset at three slot ticks.
localparam real         RRD_BURST_PPM = 30000.0;
localparam real         RRD_BURST_NS = 13333.0;
localparam real         RRD_LEAD_NS = RRD_BURST_PPM * 1.0e-6 * RRD_BURST_NS;
localparam logic [31:0] RRD_THRESHOLDS = 32'h2000_4000;
localparam logic [31:0] RRD_DET_WIN = 32'h0000_0A0A;
// A 400 ns reset loses about 800 ns of secondary time on the secondary, beyond the 500 ns band, so
// the cross-check re-phases the primary after every reset and the failback takes up no new gap.
localparam int          RRD_RESET_NS = 400;
localparam int          RRD_AVERAGE = 36;
// The clamp at which the interpolator freezes is known to one tick, and the interpolator phase in
// each averaged sample to two increments.
localparam real         RRD_TOLERANCE_NS = REF_PERIOD_NS + 2.0 * SYS_PERIOD_NS;

typedef struct {
  real    phase_ns;
  real    later_loss_ns;
  longint cycle;
  bit     on_secondary;
  string  what;
} rrd_sample_t;

localparam int          RRD_SEED_CYCLES = 16;
localparam real         RRD_SEED_JUMP_NS = 15.0 * REF_PERIOD_NS;

rrd_sample_t rrd_samples[$];
real         rrd_seed_jumps[$];
bit          rrd_seed_armed = 1'b0;
int          rrd_bad_advances = 0;
int          rrd_holdovers = 0;
real         rrd_max_excess_ns = 0.0;
bit          rrd_watching = 1'b0;

// Output phase against the crystal, averaged over RRD_AVERAGE cycles with tb_valid high
task automatic rrd_sample(input string what);
  rrd_sample_t s;
  real sum;
  sum = 0.0;
  wait (tb_valid === 1'b1);
  repeat (RRD_AVERAGE) begin
    @(negedge clk_sys);
    check(tb_valid === 1'b1, $sformatf("%s: tb_valid high while the phase is sampled", what));
    sum += ns_of(tb_time) - crystal_ns();
  end
  s.phase_ns = sum / real'(RRD_AVERAGE);
  s.later_loss_ns = 0.0;
  s.cycle = sys_edges;
  s.on_secondary = tb_status[0];
  s.what = what;
  rrd_samples.push_back(s);
endtask

// Advance of every valid cycle against PRI_INC. The first interpolator load after a reseed on the
// secondary jumps over the ticks from the seeding snapshot to the first valid secondary value, at
// most 11 ticks of arrival and 4 more, and it may show a few cycles after tb_valid rises, so that
// one advance is held to the jump instead of the 40 ns.
task automatic rrd_watch_steps();
  logic [95:0] previous;
  bit previous_valid;
  bit previous_holdover;
  int valid_run;
  previous_valid = 1'b0;
  previous_holdover = tb_status[5];
  valid_run = 0;
  while (rrd_watching) begin
    @(posedge clk_sys);
    #0.1;
    valid_run = (tb_valid === 1'b1) ? valid_run + 1 : 0;
    if (previous_valid && tb_valid === 1'b1) begin
      logic [95:0] advance;
      real excess_ns;
      advance = tb_time - previous;
      excess_ns = (advance >= 96'(model.pri_inc())) ? ns_of(advance - 96'(model.pri_inc())) :
          ns_of(96'(model.pri_inc()) - advance);
      if (rrd_seed_armed && valid_run <= RRD_SEED_CYCLES && excess_ns > 40.0) begin
        rrd_seed_armed = 1'b0;
        rrd_seed_jumps.push_back(excess_ns);
        $display("reset decay: first load after the reseed advanced by PRI_INC plus %.3f ns, %0d cycles after tb_valid rose",
                 excess_ns, valid_run);
        check(excess_ns <= RRD_SEED_JUMP_NS, $sformatf("reseed jump %.3f ns, at most %.0f ns", excess_ns,
                                                       RRD_SEED_JUMP_NS));
      end else begin
        if (excess_ns > rrd_max_excess_ns) rrd_max_excess_ns = excess_ns;
        if (excess_ns > 40.0) begin
          rrd_bad_advances++;
          check(1'b0, $sformatf("tb_time advanced by %.3f ns in a valid cycle, PRI_INC plus %.3f ns", ns_of(advance),
                                excess_ns));
        end
      end
    end
    if (valid_run > RRD_SEED_CYCLES) rrd_seed_armed = 1'b0;
    if (tb_status[5] && !previous_holdover) rrd_holdovers++;
    previous_holdover = tb_status[5];
    previous = tb_time;
    previous_valid = tb_valid === 1'b1;
  end
endtask

// One clk_ref reset in the middle of a tick. On the secondary the source loses the crystal time
// from the clamp it froze at (the secondary of the tick after the last one before the reset) to
// the snapshot of tick 16 that seeds it again.
task automatic rrd_reset(input string what, output real loss_ns);
  longint edges_before;
  longint edges_seed;
  bit on_secondary;
  bit returned;
  rrd_sample({what, ", before"});
  on_secondary = tb_status[0];
  @(negedge clk_ref);
  edges_before = crystal_edges;
  ref_reset_pulse(RRD_RESET_NS);
  rrd_seed_armed = on_secondary;
  do begin
    @(posedge clk_ref);
    #1;
  end while (!(ref_logic_running && model.tick == SNAP_TICKS));
  edges_seed = crystal_edges;
  loss_ns = on_secondary ? real'(edges_seed - edges_before - 1) * REF_PERIOD_NS : 0.0;
  // the outer fork keeps the disable away from the step watch
  returned = 1'b0;
  fork
    begin
      fork
        begin
          wait (tb_valid === 1'b1);
          returned = 1'b1;
        end
        wait_ticks(200);
      join_any
      disable fork;
    end
  join
  check(returned, $sformatf("%s: tb_valid back after the clk_ref reset", what));
  check(tb_status[0] == on_secondary, $sformatf("%s: the select kept through the clk_ref reset", what));
  check(tb_status[3], $sformatf("%s: offset still decaying after the clk_ref reset, tb_status %h", what, tb_status));
  wait_ticks(10);
  rrd_sample({what, ", after"});
  foreach (rrd_samples[i]) if (i < rrd_samples.size() - 1) rrd_samples[i].later_loss_ns += loss_ns;
  $display("reset decay: %s, source lost %.1f ns of crystal time", what, loss_ns);
endtask

task automatic test_ref_reset_decay();
  cfg_write_t writes[$];
  bit error;
  bit reached;
  longint done_tick;
  real loss_ns;
  real phase_final;
  real offsets[$];
  real slew_ns;
  real sign;
  real lead_ns;
  logic [31:0] data;
  sign = $test$plusargs("behind") ? -1.0 : 1.0;
  lead_ns = sign * RRD_LEAD_NS;
  agent.unlock();
  wait_slots(3);
  wait_tick_phase(200);
  writes.push_back(cw(A_FO_CTRL, 32'd1));
  writes.push_back(cw(A_GRACE, 32'd1));
  writes.push_back(cw(A_DET_WIN, RRD_DET_WIN));
  writes.push_back(cw(A_DET_FAST_THR, RRD_THRESHOLDS));
  writes.push_back(cw(A_DET_SLOW_THR, RRD_THRESHOLDS));
  writes.push_back(cw(A_DET_PHASE_THR, RRD_THRESHOLDS));
  commit(writes, error);
  check(!error, "decay configuration accepted");
  wait_commit_done(2, done_tick);
  wait_slots(2);
  clear_fault_status();
  dut.u_chk.pri_inc = model.pri_inc();
  slew_ns = ns_of(model.pri_slew_step());
  rrd_watching = 1'b1;
  fork
    rrd_watch_steps();
  join_none

  // primary off, then the switch to the secondary
  wait_tick_phase(100);
  u_osc_sys.set_ppm(sign * RRD_BURST_PPM);
  #(RRD_BURST_NS * 1ns);
  u_osc_sys.set_ppm(0.0);
  agent.unlock();
  wr(A_CTRL, 32'h2);
  wait_sys(40);
  check(tb_status[0] && tb_status[3], $sformatf("on the secondary with a decaying offset, tb_status %h", tb_status));
  $display("reset decay: manual switch with the primary %.0f ns from the secondary, discontinuity %.3f ns", lead_ns,
           dut.u_chk.last_discontinuity_ns);
  rrd_sample("after the switch to the secondary");

  // resets on the secondary at three slot phases
  wait_slots(1);
  wait_tick_phase(300);
  rrd_reset("reset 1 on the secondary", loss_ns);
  wait_slots(2);
  wait_tick_phase(700);
  rrd_reset("reset 2 on the secondary", loss_ns);
  wait_slots(2);
  wait_tick_phase(20);
  rrd_reset("reset 3 on the secondary", loss_ns);

  // failback in the decay, then a reset on the primary
  wr(A_CTRL, 32'h4);
  wait_source(SOURCE_PRIMARY, 10, reached);
  check(reached, "failback on the request for the primary");
  wait_sys(40);
  check(!tb_status[0] && tb_status[3], $sformatf("on the primary with a decaying offset after the failback, tb_status %h",
                                                 tb_status));
  rrd_sample("after the failback");
  wait_ticks(500);
  rrd_reset("reset 4 on the primary", loss_ns);

  // the end of the decay gives the source phase
  fork
    begin
      fork
        wait (tb_status[3] === 1'b0);
        wait_slots(14);
      join_any
      disable fork;
    end
  join
  check(!tb_status[0] && !tb_status[3], $sformatf("offset decayed to zero on the primary, tb_status %h", tb_status));
  wait_sys(100);
  rrd_sample("after the decay");
  rrd_watching = 1'b0;
  phase_final = rrd_samples[$].phase_ns;

  // offset of every sample: its phase less the source phase at the end and the later losses. The
  // checks take it in the sign of the lead.
  foreach (rrd_samples[i]) begin
    offsets.push_back(rrd_samples[i].phase_ns - phase_final - rrd_samples[i].later_loss_ns);
    $display("reset decay: offset %8.2f ns %s", offsets[i], rrd_samples[i].what);
  end
  check(offsets[0] > lead_ns - 40.0 && offsets[0] < lead_ns + 40.0,
        $sformatf("offset %.2f ns at the switch, the primary led by %.0f ns", offsets[0], lead_ns));
  for (int i = 1; i < offsets.size(); i++) begin
    real decay_max;
    real size;
    real size_before;
    decay_max = real'(rrd_samples[i].cycle - rrd_samples[i-1].cycle) * slew_ns;
    size = sign * offsets[i];
    size_before = sign * offsets[i-1];
    check(size >= -RRD_TOLERANCE_NS && size <= sign * offsets[0] + RRD_TOLERANCE_NS,
          $sformatf("%s: offset %.2f ns outside 0 to the %.2f ns of the switch", rrd_samples[i].what, offsets[i],
                    offsets[0]));
    check(size - size_before <= RRD_TOLERANCE_NS && size_before - size <= decay_max + RRD_TOLERANCE_NS,
          $sformatf("%s: offset moved by %.2f ns since the sample before, decay at most %.2f ns", rrd_samples[i].what,
                    offsets[i] - offsets[i-1], decay_max));
  end
  $display("reset decay: largest advance in a valid cycle PRI_INC plus %.3f ns (limit 40 ns), %0d holdover entries",
           rrd_max_excess_ns, rrd_holdovers);
  check(rrd_seed_jumps.size() <= 3, $sformatf("%0d reseed jumps for three resets on the secondary", rrd_seed_jumps.size()));
  check(rrd_bad_advances == 0, $sformatf("%0d valid cycles stepped by more than 40 ns", rrd_bad_advances));
  check(rrd_holdovers >= 4, $sformatf("%0d holdover entries, one for the switch and one for each reset on the secondary",
                                      rrd_holdovers));
  check(tsb.guard_cycles == 0, $sformatf("monotonic guard held %0d cycles", tsb.guard_cycles));
  rd(A_FAULT_STATUS_LO, data);
  check(!data[12], $sformatf("no monotonic guard fault since the last clk_ref reset, FAULT_STATUS_LO %h", data));
endtask

// Manual switches on a disciplined loop

localparam real MSD_PPM = 50.0;
localparam int  MSD_SLOTS = 64;

// DR-5: 64 disciplined slots at +50 ppm, then a manual switch to the secondary and the deferred
// switch back through the gate, each judged against the 40 ns discontinuity bound
task automatic test_manual_switch_disciplined();
  cfg_write_t writes[$];
  bit error;
  bit reached;
  bit lockout_seen;
  longint done_tick;
  logic [31:0] data;
  logic [31:0] high;
  int switches;
  u_osc_sys.set_ppm(MSD_PPM);
  agent.unlock();
  wait_slots(3);
  wait_tick_phase(200);
  writes.push_back(cw(A_FO_CTRL, 32'd2));
  writes.push_back(cw(A_GRACE, 32'd1));
  commit(writes, error);
  check(!error, "lockout configuration accepted");
  wait_commit_done(2, done_tick);

  wait_slots(MSD_SLOTS);
  rd(A_SERVO_STATUS, data);
  check(data[2] && !data[0], $sformatf("servo drives the trim and is not in holdover, SERVO_STATUS %h", data));
  rd(A_SERVO_TRIM_ACT, data);
  $display("manual disciplined: trim %0d LSB after %0d slots at %.0f ppm (%.1f ppm of 20 ns)", $signed(data),
           MSD_SLOTS, MSD_PPM, real'($signed(data)) / 4294967296.0 / 20.0 * 1.0e6);
  check($signed(data) > 0, "the trim follows the fast clk_sys");
  rd(A_XC_OFFSET_LO, data);
  rd(A_XC_OFFSET_HI, high);
  $display("manual disciplined: cross-check offset %.3f ns before the switch", real'(longint'({high, data})) / 65536.0);
  clear_fault_status();
  dut.u_chk.pri_inc = model.pri_inc();
  switches = dut.u_chk.switch_count;

  // to the secondary at once
  agent.unlock();
  wr(A_CTRL, 32'h2);
  wait_sys(40);
  check(tb_status[0] && !tb_status[5], $sformatf("manual switch to the secondary at once, tb_status %h", tb_status));
  check(dut.u_chk.switch_count == switches + 1, $sformatf("%0d switches", dut.u_chk.switch_count - switches));
  $display("manual disciplined: discontinuity %.3f ns at the switch to the secondary (limit 40 ns)",
           dut.u_chk.last_discontinuity_ns);
  check(dut.u_chk.last_discontinuity_ns <= 40.0, "switch to the secondary within 40 ns");

  // back only through the gate
  wr(A_CTRL, 32'h4);
  wait_sys(40);
  check(tb_status[0], "switch back deferred until the gate opens");
  lockout_seen = 1'b0;
  fork
    begin
      wait (tb_status[4] === 1'b1);
      lockout_seen = 1'b1;
      wait (tb_status[0] === 1'b0);
    end
    wait_slots(12);
  join_any
  disable fork;
  check(lockout_seen, "the lockout ran before the switch back");
  check(!tb_status[0], "switched back after the lockout");
  wait_sys(10);
  check(dut.u_chk.switch_count == switches + 2, $sformatf("%0d switches", dut.u_chk.switch_count - switches));
  $display("manual disciplined: discontinuity %.3f ns at the switch back to the primary (limit 40 ns)",
           dut.u_chk.last_discontinuity_ns);
  check(dut.u_chk.last_discontinuity_ns <= 40.0, "switch back to the primary within 40 ns");
  wait_slots(1);
  u_osc_sys.set_ppm(0.0);
endtask

// Ref-window accesses over a clk_sys stall that spans a clk_ref reset. With +setup_stop clk_sys
// stops once the setup phase is driven, before any edge has sampled the transfer, so the access
// happens after the reset and must be served as any access after it.

localparam int RWS_CASES = 16;
// the answer normally returns 20 to 30 cycles after the access phase, so a stop by cycle 20 finds
// the access still waiting, and the latest stops can come after clk_ref has answered
localparam int RWS_LAST_STOP = 20;
localparam int RWS_SHORTEST_RESET_NS = 80;

typedef struct {
  bit  write;
  bit  setup_stop;
  int  stop_cycle;
  int  lead_ns;
  int  reset_ns;
  int  restart_ns;
} rws_case_t;

int rws_in_flight = 0;
int rws_late_serves = 0;

function automatic string rws_describe(rws_case_t c);
  string kind;
  string restart;
  string stop;
  kind = "read";
  if (c.write) kind = "write";
  restart = $sformatf("%0d ns after", c.restart_ns);
  if (c.restart_ns < 0) restart = $sformatf("%0d ns before", -c.restart_ns);
  stop = $sformatf("%0d cycles into the access phase", c.stop_cycle);
  if (c.setup_stop) stop = "after the setup phase";
  return $sformatf("%s, clk_sys stopped %s, clk_ref reset %0d ns later for %0d ns, clk_sys restarted %s the release",
                   kind, stop, c.lead_ns, c.reset_ns, restart);
endfunction

// Stop clk_sys, reset clk_ref inside the stall and restart clk_sys before or after the release
task automatic rws_stall_reset(rws_case_t c);
  u_osc_sys.stop();
  model.sys_stop_event();
  slot_disturbed = 1'b1;
  #(c.lead_ns * 1ns);
  rst_ref_n = 1'b0;
  model.ref_reset_event();
  if (c.restart_ns < 0) begin
    #((c.reset_ns + c.restart_ns) * 1ns);
    u_osc_sys.start();
    model.sys_start_event();
    #(-c.restart_ns * 1ns);
  end else begin
    #(c.reset_ns * 1ns);
  end
  @(negedge clk_ref);
  rst_ref_n = 1'b1;
  model.ref_release_event();
  slots_since_reset = 0;
  have_boundary = 1'b0;
  if (c.restart_ns >= 0) begin
    #(c.restart_ns * 1ns);
    u_osc_sys.start();
    model.sys_start_event();
  end
endtask

task automatic rws_run(input int index, input rws_case_t c);
  apb_txn t;
  logic [31:0] held;
  logic [31:0] data;
  logic [31:0] sys_fault;
  bit error;
  bit returned;
  bit in_flight;
  bit timed_out;
  string what;
  what = $sformatf("case %0d: %s", index, rws_describe(c));

  // known value, in the model and read back
  wait (tb_valid === 1'b1);
  wait_ticks(40);
  agent.unlock();
  wr(A_SYS_FAULT, 32'h1 << SF_REF_TIMEOUT);
  wr(A_REF_SCRATCH, 32'h5A00_0000 | 32'(index));
  rd(A_REF_SCRATCH, data);
  held = model.ref_scratch;
  check(data == held, $sformatf("%s: REF_SCRATCH %h before the access, model %h", what, data, held));

  t = new();
  t.address = A_REF_SCRATCH;
  t.write = c.write;
  t.wdata = 32'hC300_0000 | 32'(index);
  t.strobe = c.write ? 4'hF : 4'h0;
  t.prot = 3'b001;
  in_flight = 1'b0;
  fork
    agent.driver.run(t, 1'b1);
    begin
      // The read before leaves PSEL and PENABLE high until its idle assignments land, so we
      // first wait for the setup phase of this transfer
      wait (apb.psel === 1'b1 && apb.penable === 1'b0);
      if (!c.setup_stop) begin
        wait (apb.penable === 1'b1);
        repeat (c.stop_cycle) @(posedge clk_sys);
      end
      #0.3;
      in_flight = apb.pready !== 1'b1;
      rws_stall_reset(c);
    end
  join
  agent.transfers++;
  if (in_flight) rws_in_flight++;

  // outcome: the answer of before the reset, or PSLVERR with zero data
  raw_rd(A_SYS_FAULT, sys_fault, error);
  timed_out = sys_fault[SF_REF_TIMEOUT];
  $display("ref window stall: %s: %0d wait states, PSLVERR %0d, data %h, timeout %0d, in flight at the stop %0d", what,
           t.waits, t.error, t.rdata, timed_out, in_flight);
  check(t.waits <= int'(model.ref_timeout), $sformatf("%s: %0d wait states, REF_TIMEOUT %0d", what, t.waits,
                                                     model.ref_timeout));
  check(!timed_out || t.error, $sformatf("%s: SYS_FAULT %h shows a timeout, the access ended OKAY", what, sys_fault));
  if (t.error)
    check(t.rdata == 32'h0, $sformatf("%s: PSLVERR with data %h", what, t.rdata));
  else if (!c.write && c.setup_stop) begin
    // no edge sampled the access before the reset, so it is an access after the reset
    check(t.rdata == 32'h0, $sformatf("%s: read ended OKAY with %h, the reset value is 0", what, t.rdata));
  end else if (!c.write) begin
    if (t.rdata == 32'h0 && held != 32'h0) rws_late_serves++;
    check(t.rdata == held, $sformatf("%s: read ended OKAY with %h, the register held %h before the reset", what,
                                       t.rdata, held));
  end
  if (timed_out) begin
    model.sys_fault[SF_REF_TIMEOUT] = 1'b1;
    model.sys_fault_known[SF_REF_TIMEOUT] = 1'b1;
  end

  // the reset clears REF_SCRATCH, so a write seen afterwards was served after the reset
  wait_ticks(100);
  returned = 1'b0;
  fork
    begin
      wait (tb_valid === 1'b1);
      returned = 1'b1;
    end
    wait_ticks(200);
  join_any
  disable fork;
  check(returned, $sformatf("%s: tb_valid back after the stall", what));
  raw_rd(A_REF_SCRATCH, data, error);
  check(!error, $sformatf("%s: REF_SCRATCH read after the reset ended with PSLVERR", what));
  if (c.write && !error && data == t.wdata && !c.setup_stop) rws_late_serves++;
  if (c.write && !error && c.setup_stop)
    check(data == (t.error ? 32'h0 : t.wdata), $sformatf(
          "%s: REF_SCRATCH %h after the reset, the write ended with PSLVERR %0d", what, data, t.error));
  else if (c.write && !error && !(t.error && timed_out))
    check(data == 32'h0, $sformatf("%s: REF_SCRATCH %h after the reset, the write ended with PSLVERR %0d", what, data,
                                   t.error));
  else if (!error)
    check(data == 32'h0 || data == t.wdata, $sformatf("%s: REF_SCRATCH %h after the reset and a timed-out write", what,
                                                      data));
  // the model holds the reset value, so the next write sets both again
  wr(A_REF_SCRATCH, 32'h0);
  rd(A_REF_SCRATCH, data);
endtask

task automatic test_ref_window_stall();
  rws_case_t cases[$];
  reseed_from_plusarg();
  agent.unlock();
  wait_slots(2);
  clear_fault_status();
  for (int i = 0; i < RWS_CASES; i++) begin
    rws_case_t c;
    c.write = i % 2;
    c.setup_stop = $test$plusargs("setup_stop");
    c.stop_cycle = (i * RWS_LAST_STOP) / (RWS_CASES - 1);
    c.lead_ns = $urandom_range(20, 200);
    c.reset_ns = $urandom_range(RWS_SHORTEST_RESET_NS, 300);
    // every fourth pair restarts clk_sys inside the reset, so clk_sys sees it
    if ((i / 2) % 4 == 2) c.restart_ns = -$urandom_range(10, c.reset_ns - 10);
    else c.restart_ns = $urandom_range(10, 300);
    cases.push_back(c);
  end
  foreach (cases[i]) rws_run(i, cases[i]);
  $display("ref window stall: %0d of %0d accesses in flight at the stop, %0d served again after the reset",
           rws_in_flight, RWS_CASES, rws_late_serves);
  check(rws_in_flight >= RWS_CASES - 2, $sformatf("only %0d accesses in flight at the stop", rws_in_flight));
endtask
