// Top-level testbench of wtb_top
module tb_top;

  timeunit 1ns; timeprecision 1ps;

  import wtb_model_pkg::*;
  import wtb_model_time_pkg::*;
  import wtb_model_servo_pkg::*;
  import wtb_model_fo_pkg::*;
  import wtb_model_sec_pkg::*;
  import wtb_model_net_pkg::*;
  import wtb_top_tb_pkg::*;
  import wtb_top_cov_pkg::*;
  import wtb_top_rand_pkg::*;

  parameter bit EN_FRESH = 1'b1;
  parameter bit EN_SELFTEST = 1'b1;
  parameter bit EN_LOCKSTEP = 1'b1;
  parameter bit EN_NET = 1'b1;
  localparam real NET_PERIOD_NS = 8.0;

  // Clocks, resets and event inputs
  logic         clk_sys;
  logic         clk_ref;
  // The pins start high and fall at once, so the reset synchronizers assert on a real
  // falling edge before the first clock edge samples the random start state.
  logic         rst_sys_n = 1'b1;
  logic         rst_ref_n = 1'b1;
  logic         clk_net;
  logic         rst_net_n = 1'b1;
  logic [47:0]  net_sec;
  logic [29:0]  net_nsec;
  logic         net_valid;
  logic [31:0]  fault_in = '0;
  logic [7:0]   fresh_evt_tgl = '0;
  logic [63:0]  fresh_evt_seq = '0;
  logic [255:0] fresh_evt_crc = '0;
  logic         irq;
  logic         nmi;
  logic         reset_req;
  logic         safe_state;
  logic         error_out;
  logic         sys_irq;
  logic [95:0]  tb_time;
  logic         tb_valid;
  logic [5:0]   tb_status;

  wtb_osc #(
      .PERIOD_NS(1000.0 / 360.0),
      .SALT(11)
  ) u_osc_sys (
      .clk(clk_sys)
  );

  wtb_osc #(
      .PERIOD_NS(20.0),
      .SALT(23)
  ) u_osc_ref (
      .clk(clk_ref)
  );

  wtb_osc #(
      .PERIOD_NS(NET_PERIOD_NS),
      .SALT(37)
  ) u_osc_net (
      .clk(clk_net)
  );

  wtb_ptp_clock u_ptp (
      .clk_net(clk_net),
      .net_sec(net_sec),
      .net_nsec(net_nsec),
      .net_valid(net_valid)
  );

  wtb_apb_vif apb (.clk(clk_sys));

  wtb_top #(
      .EN_FRESH(EN_FRESH),
      .EN_SELFTEST(EN_SELFTEST),
      .EN_LOCKSTEP(EN_LOCKSTEP),
      .EN_NET(EN_NET)
  ) dut (
      .clk_sys(clk_sys),
      .rst_sys_n(rst_sys_n),
      .clk_ref(clk_ref),
      .rst_ref_n(rst_ref_n),
      .clk_net(clk_net),
      .rst_net_n(rst_net_n),
      .net_sec(net_sec),
      .net_nsec(net_nsec),
      .net_valid(net_valid),
      .paddr(apb.paddr),
      .psel(apb.psel),
      .penable(apb.penable),
      .pwrite(apb.pwrite),
      .pwdata(apb.pwdata),
      .pstrb(apb.pstrb),
      .pprot(apb.pprot),
      .prdata(apb.prdata),
      .pready(apb.pready),
      .pslverr(apb.pslverr),
      .fault_in(fault_in),
      .fresh_evt_tgl(fresh_evt_tgl),
      .fresh_evt_seq(fresh_evt_seq),
      .fresh_evt_crc(fresh_evt_crc),
      .irq(irq),
      .nmi(nmi),
      .reset_req(reset_req),
      .safe_state(safe_state),
      .error_out(error_out),
      .sys_irq(sys_irq),
      .tb_time(tb_time),
      .tb_valid(tb_valid),
      .tb_status(tb_status)
  );

  bind wtb_top wtb_top_chk u_chk (
      .clk_sys(clk_sys),
      .rst_sys_n(rst_sys_n),
      .clk_ref(clk_ref),
      .rst_ref_n(rst_ref_n),
      .paddr(paddr),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .fault_in(fault_in),
      .irq(irq),
      .nmi(nmi),
      .reset_req(reset_req),
      .safe_state(safe_state),
      .error_out(error_out),
      .tb_time(tb_time),
      .tb_valid(tb_valid),
      .tb_status(tb_status)
  );

  // Testbench state
  wtb_model    model;
  wtb_time_scoreboard tsb;
  wtb_fo_model fo;
  wtb_sec_model sec;
  wtb_net_model net;
  apb_agent    agent;
  top_coverage cov;
  int unsigned seed;
  string       test_name;
  int          checks = 0;
  int          errors = 0;
  longint      watchdog_limit;
  longint      sys_edges = 0;
  longint      ref_edges_since_release = 0;
  bit          ref_logic_running = 1'b0;
  // slot phase of the model's tick after the last clk_ref edge, -1 while the logic is in reset
  int          ref_phase = -1;
  longint      boundary_sys_edges = 0;
  bit          have_boundary = 1'b0;
  int          slot_number = 0;
  int          slots_since_reset = 0;
  bit          slot_disturbed = 1'b0;
  int          measured_last = 0;
  // clk_ref edge of the detector confirmation the model predicts, and the clk_sys cycle of it
  longint      confirm_tick_due = -1;
  longint      confirm_sys_cycle = -1;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("ASSERTION FAILED: %s at %0t", message, $realtime);
    end
  endfunction

  function automatic real ns_of(logic [95:0] value);
    return time_to_ns(value);
  endfunction

  // Cycle watchdog
  always @(posedge clk_sys) begin
    sys_edges++;
    if (watchdog_limit > 0 && sys_edges > watchdog_limit) begin
      $display("TEST FAILED: watchdog after %0d clk_sys cycles", sys_edges);
      $fatal(1, "watchdog");
    end
  end

  // Tick count, model clock and detector slot counts
  always @(posedge clk_ref or negedge rst_ref_n) begin
    if (!rst_ref_n) begin
      ref_edges_since_release = 0;
      ref_logic_running = 1'b0;
      ref_phase <= -1;
    end else begin
      ref_edges_since_release++;
      // the logic leaves reset on the second edge, and the count moves from the third
      if (ref_edges_since_release >= 3 && model != null) begin
        ref_logic_running = 1'b1;
        if (cov != null) cov.model_edge_before();
        // the pins still hold what the previous edge set
        model.sample_pins({safe_state, reset_req, nmi, irq});
        model.ref_edge(fault_in);
        if (net != null) net.ref_edge(net_valid, u_osc_net.running, !rst_net_n);
        if (tsb != null) tsb.ref_tick(model.tick);
        if (fo != null) fo.ref_edge(model.tick);
        if (cov != null) cov.model_edge_after();
        if (model.tick == confirm_tick_due) confirm_sys_cycle = dut.u_chk.sys_cycle;
        if (model.tick % SLOT_TICKS == 0) begin
          if (have_boundary) begin
            int  measured;
            bit  excluded;
            measured = int'(sys_edges - boundary_sys_edges);
            measured_last = measured;
            slots_since_reset++;
            excluded = (slots_since_reset <= 2) || slot_disturbed;
            begin
              int confirmed_before;
              confirmed_before = model.det.confirmations[0] + model.det.confirmations[1] +
                  model.det.confirmations[2];
              model.evaluate_slot(measured, excluded, int'(model.tick / SLOT_TICKS));
              if (net != null) net.slot_boundary(u_ptp.now_ns(), measured, excluded, int'(model.tick / SLOT_TICKS));
              if (cov != null) cov.detector_slot(excluded, slots_since_reset <= 2);
              // the fault unit confirms a check fault at the edge of S + 17
              if (model.det.confirmations[0] + model.det.confirmations[1] + model.det.confirmations[2] !=
                  confirmed_before)
                confirm_tick_due = model.tick + 17;
            end
          end else if (net != null) begin
            // NR counts a slot without a clk_sys count, PN leaves it out
            net.slot_boundary(u_ptp.now_ns(), 0, 1'b1, int'(model.tick / SLOT_TICKS));
          end
          have_boundary = 1'b1;
          boundary_sys_edges = sys_edges;
          slot_disturbed = 1'b0;
        end
      end
      ref_phase <= ref_logic_running ? int'(model.tick % SLOT_TICKS) : -1;
    end
  end

  // Crystal time from the clk_ref edges, which run also in the clk_ref reset
  longint  crystal_edges = 0;
  realtime crystal_edge_time = 0.0;
  realtime sys_edge_time = 0.0;

  always @(posedge clk_ref) begin
    crystal_edges++;
    crystal_edge_time = $realtime;
  end

  function automatic real crystal_ns();
    real period;
    real fraction;
    period = u_osc_ref.current_period_ns();
    fraction = ($realtime - crystal_edge_time) / period;
    if (fraction > 1.0) fraction = 1.0;
    return (real'(crystal_edges) + fraction) * REF_PERIOD_NS;
  endfunction

  // Output time model, every clk_sys cycle
  always @(posedge clk_sys) begin
    if (tsb != null && rst_sys_n) begin
      if (sys_edge_time > 0.0 && $realtime - sys_edge_time > 4.0 * SYS_PERIOD_NS) tsb.sys_restart();
      tsb.ref_away = fo != null && fo.ref_away_sure();
      tsb.ref_back = fo != null && fo.ref_back_sure();
      tsb.vote_distrust_possible = net != null && net.distrust_possible();
      tsb.sys_edge(tb_time, tb_valid, tb_status, crystal_ns(),
                   crystal_edges > 0 && $realtime - crystal_edge_time < 1.5 * u_osc_ref.current_period_ns());
      if (sec != null) sec.sys_edge(tsb.cycle, tb_time, tb_valid, tb_status, tsb.interp);
    end
    sys_edge_time = $realtime;
  end

  always @(negedge rst_sys_n) if (tsb != null) tsb.sys_reset();

  always @(negedge rst_ref_n) if (tsb != null) tsb.ref_reset();

  always @(negedge rst_ref_n) if (sec != null) sec.ref_reset();

  // Failover controller model, every clk_sys cycle
  always @(posedge clk_sys) begin
    if (fo != null && rst_sys_n) begin
      if (model.ref_declared && !fo.ref_declared) fo.outage_begin(1'b0);
      if (!model.ref_declared && fo.ref_declared) fo.outage_end(1'b0, model.tick);
      fo.vote_distrust_possible = net != null && net.distrust_possible();
      fo.sys_edge(tb_status, tb_valid);
    end
  end

  always @(negedge rst_sys_n) if (fo != null) fo.sys_reset();

  always @(negedge rst_ref_n) if (fo != null) fo.outage_begin(1'b1);

  always @(posedge rst_ref_n) if (fo != null) fo.outage_end(1'b1, 0);

  always @(posedge clk_sys) if (net != null && rst_sys_n) net.sys_edge(tb_status[0], tb_valid);

  // Coverage sampling
  always @(posedge clk_sys)
    if (cov != null) cov.sys_edge(rst_sys_n, apb.psel, apb.penable, tb_time, tb_valid, tb_status, irq);

  always @(posedge clk_ref)
    if (cov != null) cov.ref_edge(rst_ref_n, irq, nmi, reset_req, safe_state, error_out);

  always @(negedge rst_sys_n) if (cov != null) cov.reset_fell(1'b1, rst_ref_n);

  always @(negedge rst_ref_n) if (cov != null) cov.reset_fell(1'b0, rst_sys_n);

  // Helpers

  task automatic wait_ticks(int count);
    repeat (count) @(posedge clk_ref);
  endtask

  task automatic wait_sys(int count);
    repeat (count) @(posedge clk_sys);
  endtask

  // The model moves its tick at the rising clk_ref edge, so a wait that read it at that edge
  // would return there or one edge later, by process order. It reads the phase at the falling
  // edge instead, and what follows the wait starts between two edges. The phase is written
  // nonblocking, so a reset asserted at that falling edge does not decide the wait either.
  task automatic wait_tick_phase(int phase);
    do @(negedge clk_ref); while (ref_phase != phase);
  endtask

  task automatic wait_slots(int count);
    repeat (count) wait_tick_phase(0);
  endtask

  task automatic power_on();
    rst_sys_n = 1'b0;
    rst_ref_n = 1'b0;
    rst_net_n = 1'b0;
    agent.driver.idle();
    #200;
    model.sys_reset_event();
    model.ref_reset_event();
    @(negedge clk_ref);
    rst_ref_n = 1'b1;
    rst_sys_n = 1'b1;
    rst_net_n = 1'b1;
    model.ref_release_event();
    slots_since_reset = 0;
    have_boundary = 1'b0;
    fork
      begin
        wait (tb_valid === 1'b1);
      end
      begin
        #20us;
        check(1'b0, "tb_valid did not rise within 20 us of power-on");
      end
    join_any
    disable fork;
    // the secondary starts from zero, so the first output is small
    check(ns_of(tb_time) < 2000.0, $sformatf("first valid tb_time %.1f ns after power-on", ns_of(tb_time)));
    @(posedge clk_sys);
  endtask

  // Network clock and PTP time

  // rst_net_n alone, held for the given clk_ref cycles (the pin rule asks for at least 3)
  task automatic net_reset(input int ref_cycles = 4);
    @(negedge clk_ref);
    rst_net_n = 1'b0;
    repeat (ref_cycles) @(negedge clk_ref);
    rst_net_n = 1'b1;
  endtask

  // A guarded step lowers net_valid for guard_ns before and after the step
  task automatic net_step(input longint amount_ns, input bit guarded = 1'b1, input real guard_ns = 2000.0);
    if (guarded) u_ptp.step_guarded(amount_ns, guard_ns);
    else u_ptp.step(amount_ns);
  endtask

  task automatic net_set_ppm(input real value_ppm);
    u_ptp.set_ppm(value_ppm);
  endtask

  task automatic net_set_ramp(input real value_ppm_per_us);
    u_ptp.set_ramp(value_ppm_per_us);
  endtask

  task automatic net_set_valid(input bit value);
    u_ptp.set_valid(value);
  endtask

  task automatic net_clock_stop();
    u_osc_net.stop();
  endtask

  task automatic net_clock_start();
    u_osc_net.start();
  endtask

  // A new clk_net period also widens the tolerance of the network model
  task automatic net_clock_period(input real value_ns);
    u_osc_net.set_period(value_ns);
    net.set_clk_net_period(value_ns);
  endtask

  // Reads and writes with the result returned
  task automatic rd(input logic [11:0] address, output logic [31:0] data);
    agent.read(address, data);
  endtask

  task automatic wr(input logic [11:0] address, input logic [31:0] data);
    agent.write(address, data);
  endtask

  // A read that the network model also judges with its tolerances and bounds
  task automatic net_read(input logic [11:0] address, output logic [31:0] data);
    agent.read(address, data);
    net.check_read(address, data);
  endtask

  task automatic wr_expect(input logic [11:0] address, input logic [31:0] data, input bit expect_error,
                           input string what);
    bit error;
    agent.write_err(address, data, error);
    check(error == expect_error, $sformatf("%s: PSLVERR %0d, expected %0d", what, error, expect_error));
  endtask

  task automatic clear_fault_status();
    wr(A_FAULT_STATUS_LO, 32'hFFFF_FFFF);
    wr(A_FAULT_STATUS_HI, 32'hFFFF_FFFF);
    wr(A_SYS_FAULT, 32'hFFFF_FFFF);
  endtask

  // Write shadow words and commit; returns the PSLVERR of the commit
  typedef struct {
    logic [11:0] address;
    logic [31:0] value;
  } cfg_write_t;

  typedef struct {
    logic [11:0]    address;
    logic [31:0]    value;
    commit_status_e code;
  } bad_cfg_t;

  task automatic commit(input cfg_write_t writes[$], output bit error);
    logic [31:0] data;
    agent.unlock();
    foreach (writes[i]) wr(writes[i].address, writes[i].value);
    agent.write_err(A_CTRL, 32'h1, error);
    agent.unlock();
  endtask

  task automatic wait_commit_done(input int max_slots, output longint done_tick);
    logic [31:0] status;
    longint limit;
    limit = model.tick + longint'(max_slots) * SLOT_TICKS;
    done_tick = -1;
    forever begin
      rd(A_STATUS, status);
      if (!status[STATUS_PENDING]) begin
        done_tick = model.tick;
        break;
      end
      if (model.tick > limit) break;
      wait_ticks(2);
    end
    check(done_tick >= 0, "commit still pending");
  endtask

  function automatic cfg_write_t cw(logic [11:0] address, logic [31:0] value);
    cfg_write_t w;
    w.address = address;
    w.value = value;
    return w;
  endfunction

  // Read the whole log; entries are retired as they are read
  typedef struct {
    logic [63:0] vector;
    logic [63:0] time_ns;
    logic [7:0]  sequence_number;
  } dut_log_t;

  dut_log_t log_read[$];

  task automatic drain_log();
    logic [31:0] status;
    logic [31:0] data;
    dut_log_t entry;
    rd(A_LOG_STATUS, status);
    check(status[15:8] == 8'h0, $sformatf("log overflow count %0d", status[15:8]));
    for (int i = 0; i < int'(status[4:0]); i++) begin
      wr(A_LOG_INDEX, 32'h0);
      rd(A_LOG_VEC_LO, data);
      entry.vector[31:0] = data;
      rd(A_LOG_VEC_HI, data);
      entry.vector[63:32] = data;
      rd(A_LOG_TIME_LO, data);
      entry.time_ns[31:0] = data;
      rd(A_LOG_TIME_HI, data);
      entry.time_ns[63:32] = data;
      rd(A_LOG_SEQ, data);
      entry.sequence_number = data[7:0];
      if (log_read.size() > 0)
        check(entry.sequence_number == log_read[$].sequence_number + 8'd1,
              $sformatf("log sequence %0d after %0d", entry.sequence_number,
                        log_read[$].sequence_number));
      log_read.push_back(entry);
      wr(A_LOG_RETIRE, 32'h1);
    end
  endtask

  // Failover latency, from the rise of irq to the select move. The clk_sys cycle of the
  // confirmation edge the detector model predicts is printed next to it.
  task automatic measure_failover(input int timeout_slots, output int cycles_from_irq);
    longint irq_cycle;
    longint switch_cycle;
    int measured;
    measured = -1;
    confirm_sys_cycle = -1;
    fork
      begin
        @(posedge irq);
        irq_cycle = dut.u_chk.sys_cycle;
        wait (tb_status[0] === 1'b1);
        switch_cycle = dut.u_chk.sys_cycle;
        measured = int'(switch_cycle - irq_cycle);
        // the checker takes the discontinuity over the cycles around the switch
        wait_sys(6);
      end
      begin
        wait_slots(timeout_slots);
      end
    join_any
    disable fork;
    cycles_from_irq = measured;
    if (measured >= 0 && confirm_sys_cycle >= 0)
      $display("failover: select moved %0d clk_sys cycles after the confirmation edge the detector model predicts",
               switch_cycle - confirm_sys_cycle);
    else if (measured >= 0)
      $display("failover: no detector confirmation predicted before the switch");
  endtask

  // Access right after rst_sys_n rises: the setup phase is sampled at the given rising edge
  // after the pin rose. The logic leaves reset at edge 2, so a setup phase at edge 2 falls into
  // the reset and one at edge 3 is in the first cycle after it.
  task automatic first_cycle_access(input logic [11:0] address, output logic [31:0] data,
                                    output bit error, output bit ready_first, input int setup_edge = 3,
                                    output int waits);
    apb_txn t;
    repeat (setup_edge - 1) @(posedge clk_sys);
    @(negedge clk_sys);
    apb.psel    <= 1'b1;
    apb.penable <= 1'b0;
    apb.pwrite  <= 1'b0;
    apb.paddr   <= address;
    apb.pstrb   <= 4'h0;
    apb.pprot   <= 3'b001;
    @(negedge clk_sys);
    apb.penable <= 1'b1;
    #0.05;
    ready_first = apb.pready;
    waits = 0;
    while (apb.pready !== 1'b1) begin
      @(negedge clk_sys);
      #0.05;
      waits++;
    end
    data  = apb.prdata;
    error = apb.pslverr;
    @(posedge clk_sys);
    #0.05;
    agent.driver.idle();
    t = new();
    t.address = address;
    t.write = 1'b0;
    t.rdata = data;
    t.error = error;
    t.strobe = 4'h0;
    t.prot = 3'b001;
    t.waits = waits;
    agent.board.check(t);
  endtask

  // Every NET register of the ref window and FAULT_STATUS_LO, judged by the network model. The
  // reads start 40 ticks into a slot, after the design has evaluated the boundary.
  task automatic net_check_registers();
    logic [31:0] data;
    wait_tick_phase(40);
    for (logic [11:0] address = A_NET_STATUS; address <= A_VOTE_NET; address += 12'd4) net_read(address, data);
    net_read(A_FAULT_STATUS_LO, data);
  endtask

  // Random run of the network source: commits of the NET fields that enable and disable the
  // vote, clk_net resets, stops and period changes, net_valid flaps, PTP steps with and without
  // net_valid low, and network rate faults. The network model judges every read.
  task automatic test_net_random();
    wtb_net_action action;
    cfg_write_t writes[$];
    bit error;
    longint done_tick;
    int rounds;
    int states_seen[4];
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 40;
    action = new();
    states_seen = '{0, 0, 0, 0};

    // 2^11-tick fast and 2^12-tick slow windows, so that qualify takes four slots. A grace period
    // of one slot keeps most rises of fault 28 out of it, where the register model could not tell
    // them from a sensitive fault.
    writes.push_back(cw(A_DET_WIN, 32'h0000_0C0B));
    writes.push_back(cw(A_GRACE, 32'h1));
    writes.push_back(cw(A_NET_CTRL, 32'h0014_0001));
    commit(writes, error);
    check(!error, "first commit refused");
    wait_commit_done(4, done_tick);
    wait_slots(7);
    net_check_registers();
    check(net.state == ADM_ADMITTED, $sformatf("model state %s seven slots after enabling", net.state.name()));

    for (int round = 0; round < rounds; round++) begin
      check(action.randomize(), "randomize of the network action");
      $display("net random %0d: %s at tick %0d, model state %s", round, action.kind.name(), model.tick,
               net.state.name());
      case (action.kind)
        NET_COMMIT, NET_REARM: begin
          writes.delete();
          writes.push_back(cw(A_NET_CTRL, action.net_ctrl(action.kind == NET_REARM)));
          writes.push_back(cw(A_NET_FAST_THR, {action.fast_off, action.fast_on}));
          writes.push_back(cw(A_NET_SLOW_THR, {action.slow_off, action.slow_on}));
          writes.push_back(cw(A_NET_PHASE_THR, {action.phase_off, action.phase_on}));
          writes.push_back(cw(A_NET_PHASE_LEAK, 32'(action.leak)));
          commit(writes, error);
          if (!error) wait_commit_done(4, done_tick);
        end
        NET_RESET: net_reset(action.reset_ticks);
        NET_VALID_FLAP: begin
          net_set_valid(1'b0);
          #(real'(action.length_ns));
          net_set_valid(1'b1);
        end
        NET_STEP: net_step(action.step_ns, 1'b1, real'(action.length_ns));
        NET_STEP_UNGUARDED: net_step(action.step_ns, 1'b0);
        NET_STOP: begin
          net_clock_stop();
          #(real'(action.length_ns));
          net_clock_start();
        end
        NET_PERIOD: net_clock_period(real'(action.period_ps) / 1000.0);
        NET_RATE: net_set_ppm(real'(action.ppm));
        NET_OUTLIER: begin
          net_set_ppm(action.ppm < 0 ? -10000.0 : 10000.0);
          wait_slots(4);
          net_check_registers();
          net_set_ppm(real'(action.ppm));
        end
        default: ;
      endcase
      wait_slots(action.wait_slots);
      net_check_registers();
      states_seen[int'(net.state)]++;
      if (round % 4 == 3) clear_fault_status();
    end

    $display("net random: model states after the rounds: off %0d, qualify %0d, admitted %0d, excluded %0d",
             states_seen[0], states_seen[1], states_seen[2], states_seen[3]);
    check(states_seen[int'(ADM_ADMITTED)] > 0, "the network source was never admitted after a round");
  endtask

  `include "tb_top_tests.svh"
  `include "tb_top_rand_tests.svh"
  `include "tb_top_optv_tests.svh"
  `include "tb_top_commit_tests.svh"
  `include "tb_top_servo_tests.svh"
  `include "tb_top_time_tests.svh"
  `include "tb_top_fo_tests.svh"
  `include "tb_top_fresh_late_tests.svh"
  `include "tb_top_sys_reset_fo_tests.svh"
  `include "tb_top_sys_reset_cfg_tests.svh"
  `include "tb_top_sys_fault_tests.svh"
  `include "tb_top_decay_window_tests.svh"
  `include "tb_top_net_tests.svh"
  `include "tb_top_cov_vote_tests.svh"
  `include "tb_top_vote_tests.svh"
  `include "tb_top_vote_episode_tests.svh"
  `include "tb_top_seed_tests.svh"
  `include "tb_top_stall_step_tests.svh"
  `include "tb_top_step_seed_tests.svh"
  `include "tb_top_sys_gap_step_tests.svh"
  `include "tb_top_sys_gap_corr_tests.svh"
  `include "tb_top_sys_gap_slew_tests.svh"
  `include "tb_top_op_edge_tests.svh"

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "reg_access";
    if (!$value$plusargs("watchdog=%d", watchdog_limit)) watchdog_limit = 4_000_000;
    // In Verilator $urandom(seed) leaves the stream alone once other processes draw too, so the
    // process is reseeded from +seed
    process::self().srandom(seed);
    model = new(EN_FRESH, EN_SELFTEST, EN_LOCKSTEP, EN_NET);
    net = new(model, EN_NET);
    net.set_clk_net_period(NET_PERIOD_NS);
    tsb = new(model);
    fo = new(model);
    agent = new(apb, model, seed);
    cov = new(model, net);
    agent.board.cov = cov;
    agent.driver.idle();
    $display("test %s seed %0d", test_name, seed);
    power_on();
    case (test_name)
      "reg_access": test_reg_access();
      "unlock": test_unlock();
      "commit": test_commit();
      "ref_window": test_ref_window();
      "step_slew": test_step_slew();
      "time_bound": test_time_bound();
      "transient_recovery": test_transient_recovery();
      "ref_stall": test_ref_stall();
      "sys_stall": test_sys_stall();
      "sys_stall_valid": test_sys_stall_valid();
      "sys_stall_ref_reset": test_sys_stall_ref_reset();
      "sys_stall_wrap": test_sys_stall_wrap();
      "sys_stall_land": test_sys_stall_land();
      "sys_fault_events": test_sys_fault_events();
      "sys_reset": test_sys_reset();
      "ref_reset": test_ref_reset();
      "clamp_decay": test_clamp_decay();
      "commit_fault_same_cycle": test_commit_fault_same_cycle();
      "flapping_primary": test_flapping_primary();
      "manual_switch": test_manual_switch();
      "random": test_random();
      "sys_fault_failover": test_sys_fault_failover();
      "sys_fault_switch": test_sys_fault_switch();
      "step_failback": test_step_failback();
      "fault_log": test_fault_log();
      "error_out": test_error_out();
      "minimal": test_minimal();
      "discontinuity": test_discontinuity();
      "holdover": test_holdover();
      "nominal_change": test_nominal_change();
      "commit_random": test_commit_random();
      "servo_model": test_servo_model();
      "rollback": test_rollback();
      "servo_phase": test_servo_phase();
      "holdover_model": test_holdover_model();
      "failover_onset": test_failover_onset();
      "commit_rules": test_commit_rules();
      "random_mix": test_random_mix();
      "holdover_rate": test_holdover_rate();
      "commit_whole": test_commit_whole();
      "rollback_edges": test_rollback_edges();
      "grace_end": test_grace_end();
      "load_deferred": test_load_deferred();
      "rollback_missed": test_rollback_missed();
      "commit_both_bad_failover": test_commit_both_bad_failover();
      "commit_ref_reset": test_commit_ref_reset();
      "timeout_rollback": test_timeout_rollback();
      "interp_clamp": test_interp_clamp();
      "failover_states": test_failover_states();
      "interp_wrap": test_interp_wrap();
      "fo_predict": test_fo_predict();
      "fo_flap": test_fo_flap();
      "fo_both": test_fo_both();
      "fo_refreset": test_fo_refreset();
      "sys_reset_failover": test_sys_reset_failover();
      "sys_reset_cfg": test_sys_reset_cfg();
      "ref_reset_decay": test_ref_reset_decay();
      "manual_switch_disciplined": test_manual_switch_disciplined();
      "ref_window_stall": test_ref_window_stall();
      "net_random": test_net_random();
      default: begin
        bit known;
        run_optv_test(test_name, known);
        if (!known) run_net_test(test_name, known);
        if (!known) run_cov_vote_test(test_name, known);
        if (!known) run_vote_test(test_name, known);
        if (!known) run_vote_episode_test(test_name, known);
        if (!known) run_seed_test(test_name, known);
        if (!known) run_stall_step_test(test_name, known);
        if (!known) run_step_seed_test(test_name, known);
        if (!known) run_sys_gap_step_test(test_name, known);
        if (!known) run_sys_gap_corr_test(test_name, known);
        if (!known) run_op_edge_test(test_name, known);
        check(known, $sformatf("unknown test %s", test_name));
      end
    endcase
    finish_test();
  end

  task automatic finish_test();
    int total_checks;
    int total_errors;
    optv_final_check();
    total_checks = checks + agent.board.checks + dut.u_chk.checks + tsb.checks + (fo.enabled ? fo.checks : 0) +
        (sec != null ? sec.checks : 0) + net.checks;
    total_errors = errors + agent.board.errors + dut.u_chk.failures + tsb.errors + fo.errors +
        (sec != null ? sec.errors : 0) + net.errors;
    $display("checks: testbench %0d, scoreboard %0d, checker %0d; transfers %0d",
             checks, agent.board.checks, dut.u_chk.checks, agent.transfers);
    tsb.report();
    if (fo.enabled) fo.report();
    if (sec != null) sec.report();
    net.report();
    $display("output: switches %0d, max discontinuity %.3f ns, rate bound against the crystal exceeded by at most %.3f ns",
             dut.u_chk.switch_count, dut.u_chk.max_discontinuity_ns, tsb.max_rate_error_ns);
    if (total_errors == 0 && total_checks > 0) $display("TEST PASSED: %s, %0d checks", test_name, total_checks);
    else $display("TEST FAILED: %s, %0d errors, %0d checks", test_name, total_errors, total_checks);
    $finish;
  endtask

endmodule
