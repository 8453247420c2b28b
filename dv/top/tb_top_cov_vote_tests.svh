// Directed top-level tests for the cover points of the vote

// Windows of 4 slots, the phase leaks of leak_config, failover on fault_in[0], and the vote's
// faults and faults 3 to 6 made insensitive, so that a confirmation in the grace period of a
// NET_CTRL load rolls nothing back
function automatic void cov_vote_config(ref cfg_write_t extra[$]);
  extra.push_back(cw(A_DET_WIN, 32'h0C0C));
  extra.push_back(cw(A_FO_CTRL, 32'd2));
  extra.push_back(cw(A_FAULT_CFG + 12'(4 * 32), 32'h029));
  for (int f = 3; f <= 6; f++) extra.push_back(cw(A_FAULT_CFG + 12'(4 * f), 32'h02D));
  extra.push_back(cw(A_FAULT_CFG + 12'(4 * FAULT_REF_OUTLIER), 32'h00D));
  extra.push_back(cw(A_FAULT_CFG + 12'(4 * FAULT_NET_OUTLIER), 32'h00D));
  leak_config(extra);
endfunction

// NET_STATUS 40 ticks after an event, with the state the network model holds
task automatic cov_vote_status(input string what, output logic [31:0] status);
  wait_ticks(40);
  rd(A_NET_STATUS, status);
  $display("cov vote: %s, NET_STATUS %h, model state %s", what, status, net.state.name());
endtask

// A reference blame is still shown: secondary distrusted and a detector episode blamed on clk_ref
function automatic bit reference_blame_shown(logic [31:0] status);
  return status[5] && status[14:12] != 3'b000;
endfunction

// A primary blame through a clk_net reset, then a reference blame through an exclusion of the
// network source, a commit that disables the vote, a clk_net reset, a clk_sys reset, and a
// clk_ref reset that meets a failover request
task automatic test_cov_vote_held();
  cfg_write_t extra[$];
  cfg_write_t writes[$];
  logic [31:0] status;
  logic [31:0] live;
  longint waited;
  longint boundary;
  cov_vote_config(extra);
  net_setup(extra, 8);

  // primary
  u_osc_sys.set_ppm(5000.0);
  wait_status(0, 1'b1, 10);
  check(tb_status[0], "clk_sys +0.5%: failover on the primary blame");
  cov_vote_status("primary blamed", status);
  check(status[10:8] != 3'b000 && status[14:12] == 3'b000 && !status[5],
        $sformatf("a detector episode blamed on the primary, NET_STATUS %h", status));
  net_reset(4);
  cov_vote_status("clk_net reset during the primary blame", status);
  check(status[1:0] == 2'(NET_STATE_QUALIFY) && net.state == ADM_QUALIFY,
        $sformatf("qualify after the clk_net reset, NET_STATUS %h, model %s", status, net.state.name()));
  check(status[10:8] != 3'b000 && status[14:12] == 3'b000,
        $sformatf("primary blame kept through the clk_net reset, NET_STATUS %h", status));
  check(tb_status[0], "still on the secondary after the clk_net reset");
  u_osc_sys.set_ppm(0.0);
  wait_status(0, 1'b0, 3 * slow_window_slots() + 40);
  check(!tb_status[0], "failed back after the clk_sys recovery");
  wait_episodes_closed(3 * slow_window_slots() + 12, "after the clk_sys fault");
  wait_net_state(NET_STATE_ADMITTED, 3 * slow_window_slots() + 12, "admitted again after the clk_sys fault");
  clear_fault_status();
  wait_ticks(20);
  drain_log();
  log_read.delete();

  // reference, then an exclusion by a PTP step with net_valid high, which only the phase checks
  // confirm at once
  u_osc_ref.set_ppm(5000.0);
  wait_live(FAULT_REF_OUTLIER, 1'b1, 10, waited);
  check(waited >= 0, "clk_ref +0.5% blamed on the reference");
  cov_vote_status("reference blamed", status);
  check(reference_blame_shown(status), $sformatf("reference blame shown, NET_STATUS %h", status));
  wait_tick_phase(200);
  net_step(64'd5000, 1'b0);
  wait_net_state(NET_STATE_EXCLUDED, 3, "excluded after a 5 us step with net_valid high");
  cov_vote_status("excluded", status);
  check(net.state == ADM_EXCLUDED, $sformatf("model state %s after the step", net.state.name()));
  check(status[18] && status[21], $sformatf("NR and PN phase checks confirmed, NET_STATUS %h", status));
  check(reference_blame_shown(status), $sformatf("reference blame kept through the exclusion, NET_STATUS %h", status));
  check(!tb_status[0], "on the primary while excluded");

  // disabling commit
  writes.push_back(cw(A_NET_CTRL, NET_CTRL_OFF));
  net_commit(writes, "vote disabled during the reference blame", boundary);
  wait_net_state(NET_STATE_OFF, 1, "off after the disabling load");
  cov_vote_status("vote disabled", status);
  check(reference_blame_shown(status), $sformatf("reference blame kept through the disabling commit, NET_STATUS %h",
                                                 status));
  rd(A_FAULT_LIVE_LO, live);
  check(live[FAULT_REF_OUTLIER] && !live[FAULT_NET_OUTLIER] && !live[FAULT_NET_LOST],
        $sformatf("fault 26 alone while off, FAULT_LIVE_LO %h", live));

  // clk_net reset, in qualify, where the deviation of NR keeps the count from admitting
  writes.delete();
  writes.push_back(cw(A_NET_CTRL, NET_CTRL_ON));
  net_commit(writes, "vote enabled during the reference blame", boundary);
  wait_net_state(NET_STATE_QUALIFY, 1, "qualify after the enabling load");
  net_reset(4);
  cov_vote_status("clk_net reset during the reference blame", status);
  check(status[1:0] == 2'(NET_STATE_QUALIFY) && status[4:2] == 3'b001,
        $sformatf("qualify with the pins settled after the clk_net reset, NET_STATUS %h", status));
  check(reference_blame_shown(status), $sformatf("reference blame kept through the clk_net reset, NET_STATUS %h",
                                                 status));
  wait_ticks(20);
  drain_log();
  log_read.delete();

  // clk_sys reset
  @(posedge clk_sys);
  rst_sys_n = 1'b0;
  model.sys_reset_event();
  slot_disturbed = 1'b1;
  #100;
  @(negedge clk_sys);
  rst_sys_n = 1'b1;
  wait (tb_valid === 1'b1);
  wait_sys(20);
  rd(A_NET_STATUS, status);
  $display("cov vote: clk_sys reset during the reference blame, NET_STATUS %h", status);
  check(reference_blame_shown(status), $sformatf("reference blame kept through the clk_sys reset, NET_STATUS %h",
                                                 status));
  check(!tb_status[0], "on the primary after the clk_sys reset");
  // the clk_sys reset brought back the reset set
  net_setup(extra, 0);

  // failover request against the distrusted secondary
  rd(A_FAULT_LIVE_LO, live);
  check(live[FAULT_REF_OUTLIER], $sformatf("reference still blamed, FAULT_LIVE_LO %h", live));
  @(negedge clk_ref);
  fault_in[0] = 1'b1;
  wait_ticks(30);
  check(!tb_status[0] && !tb_valid && tb_status[1],
        $sformatf("failover request against a distrusted secondary: tb_valid %0d tb_status %h", tb_valid, tb_status));
  rd(A_FAULT_STATUS_LO, status);
  check(status[13], $sformatf("fault 13, FAULT_STATUS_LO %h", status));

  // clk_ref reset with clk_ref back to nominal: the distrust and the request are held for a
  // slow window, so the output stays on the primary
  u_osc_ref.set_ppm(0.0);
  watch_select(1'b1);
  ref_reset_pulse(200);
  wait_ticks(100);
  check(!tb_status[0] && tb_status[1],
        $sformatf("distrust held 100 ticks after the clk_ref reset: tb_valid %0d tb_status %h", tb_valid, tb_status));
  check(net_select_rises == 0, $sformatf("select moved %0d times within 100 ticks of the clk_ref reset",
                                         net_select_rises));
  watch_select(1'b0);
  @(negedge clk_ref);
  fault_in[0] = 1'b0;
  wait_slots(2 * slow_window_slots() + 2);
  check(tb_valid, "tb_valid high once the request ended");
endtask

// Every network event cause read from NET_STATUS, each followed by the admission again
task automatic test_cov_vote_events();
  cfg_write_t extra[$];
  logic [31:0] status;
  logic [31:0] counts_before;
  logic [31:0] counts_after;
  int admit_slots;
  cov_vote_config(extra);
  net_setup(extra, 8);
  admit_slots = slow_window_slots() + 6;

  net_set_valid(1'b0);
  cov_vote_status("net_valid low", status);
  check(status[1:0] == 2'(NET_STATE_QUALIFY) && status[4:2] == 3'b000 && status[7],
        $sformatf("net_valid low: qualify and fault 28, NET_STATUS %h", status));
  net_set_valid(1'b1);
  wait_net_state(NET_STATE_ADMITTED, admit_slots, "admitted after net_valid rose");

  // The read starts 3 ticks into a reset of 8, so it sees the synchronized pin. The lost flag
  // that the reset raises may still be on its way, so top_cov_vote_reset_lost checks it.
  @(negedge clk_ref);
  rst_net_n = 1'b0;
  wait_ticks(3);
  rd(A_NET_STATUS, status);
  $display("cov vote: clk_net in reset, NET_STATUS %h", status);
  check(status[1:0] == 2'(NET_STATE_QUALIFY) && status[4] && status[7],
        $sformatf("clk_net in reset: qualify and fault 28, NET_STATUS %h", status));
  repeat (8) @(negedge clk_ref);
  rst_net_n = 1'b1;
  wait_net_state(NET_STATE_ADMITTED, admit_slots, "admitted after the clk_net reset");

  net_clock_stop();
  cov_vote_status("clk_net stopped", status);
  check(status[1:0] == 2'(NET_STATE_QUALIFY) && status[3] && status[7],
        $sformatf("clk_net lost: qualify and fault 28, NET_STATUS %h", status));
  net_clock_start();
  wait_net_state(NET_STATE_ADMITTED, admit_slots, "admitted after clk_net restarted");

  // A snapshot tick within 2 ticks of the release of rst_net_n is never sampled, so a release
  // half a tick before the boundary leaves the evaluation of that boundary without its sample.
  // Fault 28 falls with the in-reset flag and rises again at that evaluation, two losses.
  rd(A_VOTE_NET, counts_before);
  wait_tick_phase(SLOT_TICKS - 8);
  @(negedge clk_ref);
  rst_net_n = 1'b0;
  repeat (7) @(negedge clk_ref);
  rst_net_n = 1'b1;
  wait_tick_phase(40);
  rd(A_NET_STATUS, status);
  $display("cov vote: boundary sample missing, NET_STATUS %h", status);
  check(status[1:0] == 2'(NET_STATE_QUALIFY) && status[4:2] == 3'b001 && status[7],
        $sformatf("boundary sample missing: fault 28 with the pins settled, NET_STATUS %h", status));
  wait_slots(1);
  wait_tick_phase(40);
  rd(A_NET_STATUS, status);
  check(!status[7], $sformatf("fault 28 low once the next boundary was sampled, NET_STATUS %h", status));
  rd(A_VOTE_NET, counts_after);
  check(counts_after == counts_before + 32'h0002_0000,
        $sformatf("two losses for the reset and the missing sample, VOTE_NET %h before, %h after", counts_before,
                  counts_after));
  wait_net_state(NET_STATE_ADMITTED, admit_slots, "admitted after the missing sample");
  wait_tick_phase(40);
  net_read(A_NET_STATUS, status);
  net_read(A_FAULT_STATUS_LO, status);
endtask

// A running clk_net held in reset reads as lost and in reset, and as neither once released
task automatic test_cov_vote_reset_lost();
  cfg_write_t extra[$];
  logic [31:0] status;
  cov_vote_config(extra);
  net_setup(extra, 8);
  @(negedge clk_ref);
  rst_net_n = 1'b0;
  cov_vote_status("clk_net held in reset for 40 ticks", status);
  check(status[1:0] == 2'(NET_STATE_QUALIFY) && status[4:2] == 3'b111 && status[7],
        $sformatf("clk_net in reset and lost, NET_STATUS %h", status));
  @(negedge clk_ref);
  rst_net_n = 1'b1;
  cov_vote_status("40 ticks after the clk_net reset", status);
  check(status[4:2] == 3'b001, $sformatf("clk_net out of reset and running, NET_STATUS %h", status));
  wait_net_state(NET_STATE_ADMITTED, slow_window_slots() + 6, "admitted after the clk_net reset");
endtask

// Phase episodes alone: fast and slow thresholds out of reach, a band too wide to open, and
// a 1% deviation that outruns the phase leaks of leak_config
task automatic test_cov_vote_phase();
  cfg_write_t extra[$];
  logic [31:0] status;
  logic [31:0] live;
  longint waited;
  cov_vote_config(extra);
  extra.push_back(cw(A_XC_BAND, 32'h7FFF_0000));
  extra.push_back(cw(A_DET_FAST_THR, 32'hFFFE_FFFF));
  extra.push_back(cw(A_DET_SLOW_THR, 32'hFFFE_FFFF));
  extra.push_back(cw(A_NET_FAST_THR, 32'hFFFE_FFFF));
  extra.push_back(cw(A_NET_SLOW_THR, 32'hFFFE_FFFF));
  net_setup(extra, 8);

  u_osc_ref.set_ppm(10000.0);
  wait_live(FAULT_REF_OUTLIER, 1'b1, 16, waited);
  check(waited >= 0, "clk_ref +1% blamed on the reference");
  cov_vote_status("clk_ref +1%", status);
  check(status[11:8] == 4'b0100 && status[15:12] == 4'b0100,
        $sformatf("a phase episode alone, blamed on the reference, NET_STATUS %h", status));
  check(!tb_status[0], "on the primary");
  u_osc_ref.set_ppm(0.0);
  wait_episodes_closed(24, "after the clk_ref phase episode");
  wait_net_state(NET_STATE_ADMITTED, slow_window_slots() + 6, "admitted after the clk_ref phase episode");
  clear_fault_status();

  u_osc_sys.set_ppm(10000.0);
  wait_status(0, 1'b1, 16);
  check(tb_status[0], "clk_sys +1%: failover on the primary blame");
  cov_vote_status("clk_sys +1%", status);
  check(status[11:8] == 4'b0100 && status[15:12] == 4'b0000,
        $sformatf("a phase episode alone, blamed on the primary, NET_STATUS %h", status));
  rd(A_FAULT_LIVE_LO, live);
  check(live[5] && !live[FAULT_REF_OUTLIER], $sformatf("fault 5 and no fault 26, FAULT_LIVE_LO %h", live));
  u_osc_sys.set_ppm(0.0);
  wait_status(0, 1'b0, 40);
  check(!tb_status[0], "failed back after the clk_sys recovery");
  wait_episodes_closed(24, "after the clk_sys phase episode");
endtask

// A reference blame while the output is in holdover on the secondary, with the failover request
// of fault_in[0] still high: the controller fails back to the primary at once
task automatic test_cov_vote_failback();
  cfg_write_t extra[$];
  logic [31:0] status;
  longint waited;
  cov_vote_config(extra);
  net_setup(extra, 8);
  @(negedge clk_ref);
  fault_in[0] = 1'b1;
  wait_status(5, 1'b1, 4);
  check(tb_status[0] && tb_status[5], $sformatf("holdover on the secondary after fault_in, tb_status %h", tb_status));
  u_osc_ref.set_ppm(5000.0);
  wait_status(0, 1'b0, 12);
  rd(A_NET_STATUS, status);
  $display("cov vote: failback from holdover, tb_status %h, NET_STATUS %h", tb_status, status);
  check(!tb_status[0], $sformatf("failback on the reference blame, NET_STATUS %h", status));
  wait_live(FAULT_REF_OUTLIER, 1'b1, 2, waited);
  check(waited >= 0, "fault 26 at the failback");
  wait_ticks(30);
  check(!tb_status[0] && !tb_valid && tb_status[1],
        $sformatf("the request still meets the distrusted secondary: tb_valid %0d tb_status %h", tb_valid, tb_status));
  @(negedge clk_ref);
  fault_in[0] = 1'b0;
  u_osc_ref.set_ppm(0.0);
  wait_episodes_closed(24, "after the reference fault");
  check(!tb_status[0], "still on the primary");
endtask

task automatic run_cov_vote_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    "cov_vote_held": test_cov_vote_held();
    "cov_vote_events": test_cov_vote_events();
    "cov_vote_reset_lost": test_cov_vote_reset_lost();
    "cov_vote_phase": test_cov_vote_phase();
    "cov_vote_failback": test_cov_vote_failback();
    default: known = 1'b0;
  endcase
endtask
