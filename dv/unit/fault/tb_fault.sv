// Unit testbench of the fault unit, one scenario per +test=NAME

module tb_fault;
  import wtb_pkg::*;
  import fault_model_pkg::*;
  import wtb_seed_pkg::*;

  localparam int unsigned PERIOD_NS = 20;
  localparam int unsigned WATCHDOG_CYCLES = 100000;
  localparam int unsigned PIN0 = FAULT_N - FAULT_EXT_N;

  // Reaction selectors for the latency checks
  typedef enum int {
    R_IRQ,
    R_NMI,
    R_FAILOVER,
    R_RESET,
    R_SAFE,
    R_FAILOVER_OTHER
  } reaction_e;

  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  fault_vec_t                   ref_faults = '0;
  fault_vec_t                   sys_faults = '0;
  logic       [FAULT_EXT_N-1:0] fault_in = '0;
  time_t                        sec_time = '0;
  cfg_t                         cfg;
  logic                         cfg_load = 1'b0;
  fault_vec_t                   fault_clear = '0;
  logic                         log_retire = 1'b0;
  logic       [  LOG_IDX_W-1:0] log_index = '0;

  always #(PERIOD_NS / 2) clk = ~clk;

  wtb_snap_if snap_if ();
  wtb_cfg_if cfg_if ();
  wtb_ref_stat_if stat_if ();

  assign snap_if.snap_valid = 1'b0;
  assign snap_if.snap = '0;
  assign snap_if.act_code = '0;
  assign snap_if.ref_gap = 1'b0;
  assign snap_if.sys_in_reset = 1'b0;
  assign snap_if.sys_faults = sys_faults;
  assign cfg_if.active = cfg;
  assign cfg_if.load = cfg_load;
  assign stat_if.fault_clear = fault_clear;
  assign stat_if.log_retire = log_retire;
  assign stat_if.log_index = log_index;

  fault_vec_t fault_levels;
  fault_vec_t confirm;
  logic       confirm_sensitive;
  logic       irq;
  logic       nmi;
  logic       reset_req;
  logic       safe_state;
  logic       error_out;
  logic       failover_req;
  logic       failover_req_other;

  wtb_fault dut (
      .clk(clk),
      .rst_n(rst_n),
      .ref_faults(ref_faults),
      .fault_in(fault_in),
      .sec_time(sec_time),
      .snap_if(snap_if),
      .cfg_if(cfg_if),
      .stat_if(stat_if),
      .fault_levels(fault_levels),
      .confirm(confirm),
      .confirm_sensitive(confirm_sensitive),
      .irq(irq),
      .nmi(nmi),
      .reset_req(reset_req),
      .safe_state(safe_state),
      .error_out(error_out),
      .failover_req(failover_req),
      .failover_req_other(failover_req_other),
      .lockstep_mismatch()
  );

  // Inverted-state copy of the core on the same inputs, as the lockstep unit will hold it
  fault_vec_t                 inv_status;
  fault_vec_t                 inv_live;
  fault_vec_t                 inv_confirm;
  logic                       inv_confirm_sensitive;
  react_t                     inv_react_level;
  logic                       inv_failover_req_other;
  logic                       inv_error_out;
  logic                       inv_log_we;
  logic       [LOG_IDX_W-1:0] inv_log_waddr;
  fault_vec_t                 inv_log_wvec;
  logic       [     NS_W-1:0] inv_log_wtime;
  logic       [LOG_SEQ_W-1:0] inv_log_wseq;
  logic       [LOG_IDX_W-1:0] inv_log_raddr;
  logic                       inv_log_rvalid;
  logic       [  LOG_IDX_W:0] inv_log_count;
  logic       [LOG_OVF_W-1:0] inv_log_overflow;
  logic       [LOG_SEQ_W-1:0] inv_log_next_seq;

  wtb_fault_core #(
      .INVERT_STATE(1'b1)
  ) u_inverted (
      .clk(clk),
      .rst_n(rst_n),
      .fault_levels(fault_levels),
      .fault_cfg(cfg.fault),
      .err_period(cfg.err_period),
      .err_sev(cfg.err_sev),
      .time_ns(sec_time[TIME_W-1:FRAC_W]),
      .fault_clear(fault_clear),
      .log_retire(log_retire),
      .log_index(log_index),
      .status(inv_status),
      .live(inv_live),
      .confirm(inv_confirm),
      .confirm_sensitive(inv_confirm_sensitive),
      .react_level(inv_react_level),
      .failover_req_other(inv_failover_req_other),
      .error_out(inv_error_out),
      .log_we(inv_log_we),
      .log_waddr(inv_log_waddr),
      .log_wvec(inv_log_wvec),
      .log_wtime(inv_log_wtime),
      .log_wseq(inv_log_wseq),
      .log_raddr(inv_log_raddr),
      .log_rvalid(inv_log_rvalid),
      .log_count(inv_log_count),
      .log_overflow(inv_log_overflow),
      .log_next_seq(inv_log_next_seq),
      .state_out()
  );

  // Watchdog
  int unsigned edges = 0;

  always @(posedge clk) begin
    edges <= edges + 1;
    if (edges > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", edges);
      $fatal(1, "watchdog");
    end
  end

  // Checks
  fault_model  model;
  int unsigned checks = 0;
  int unsigned errors = 0;
  int unsigned cycle = 0;
  bit          compare_on = 1'b0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 40) $display("ERROR cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic fault_in_t sample ();
    fault_in_t in;
    in.ref_faults = ref_faults;
    in.sys_faults = sys_faults;
    in.fault_in   = fault_in;
    for (int unsigned i = 0; i < FAULT_N; i++) in.fault_cfg[i] = cfg.fault[i];
    in.err_period = cfg.err_period;
    in.err_sev = cfg.err_sev;
    in.time_ns = sec_time[TIME_W-1:FRAC_W];
    in.fault_clear = fault_clear;
    in.log_retire = log_retire;
    return in;
  endfunction

  function automatic void compare();
    log_entry_t e;
    e = model.read(log_index);
    check(confirm == model.confirm_vec(), $sformatf(
          "confirm %h, model %h", confirm, model.confirm_vec()));
    check(stat_if.fault_status == model.status_vec(), $sformatf(
          "status %h, model %h", stat_if.fault_status, model.status_vec()));
    check(stat_if.fault_live == model.live_vec(), $sformatf(
          "live %h, model %h", stat_if.fault_live, model.live_vec()));
    check(stat_if.react_level == model.react(), $sformatf(
          "react %b, model %b", stat_if.react_level, model.react()));
    check(
        {irq, nmi, failover_req, reset_req, safe_state} == {model.irq, model.nmi,
          model.failover_req, model.reset_req, model.safe_state},
        "reaction pins");
    check(failover_req_other == model.failover_req_other, $sformatf(
          "failover_req_other %b, model %b", failover_req_other, model.failover_req_other));
    check(confirm_sensitive == model.sensitive, "confirm_sensitive");
    check(error_out == model.error_out, $sformatf(
          "error_out %b, model %b", error_out, model.error_out));
    check(stat_if.log_count == model.entries.size(), $sformatf(
          "log count %0d, model %0d", stat_if.log_count, model.entries.size()));
    check(stat_if.log_overflow == model.overflow, $sformatf(
          "overflow %0d, model %0d", stat_if.log_overflow, model.overflow));
    check(stat_if.log_next_seq == model.next_seq, $sformatf(
          "next seq %0d, model %0d", stat_if.log_next_seq, model.next_seq));
    check(stat_if.log_vec == e.vec && stat_if.log_time == e.time_ns && stat_if.log_seq == e.seq,
          $sformatf(
          "log[%0d] %h/%0d/%0d, model %h/%0d/%0d",
          log_index,
          stat_if.log_vec,
          stat_if.log_time,
          stat_if.log_seq,
          e.vec,
          e.time_ns,
          e.seq
          ));

    // The inverted copy must match the core output for output
    check(
        {inv_status, inv_live, inv_confirm, inv_confirm_sensitive, inv_react_level,
           inv_failover_req_other, inv_error_out} == {dut.u_core.status, dut.u_core.live,
           dut.u_core.confirm, dut.u_core.confirm_sensitive, dut.u_core.react_level,
           dut.u_core.failover_req_other, dut.u_core.error_out},
        "inverted core, reactions");
    check(
        {inv_log_we, inv_log_waddr, inv_log_wvec, inv_log_wtime, inv_log_wseq, inv_log_raddr,
           inv_log_rvalid, inv_log_count, inv_log_overflow, inv_log_next_seq} == {
           dut.u_core.log_we, dut.u_core.log_waddr, dut.u_core.log_wvec, dut.u_core.log_wtime,
           dut.u_core.log_wseq, dut.u_core.log_raddr, dut.u_core.log_rvalid,
           dut.u_core.log_count, dut.u_core.log_overflow, dut.u_core.log_next_seq},
        "inverted core, log control");
  endfunction

  // The model takes every edge, and the outputs are compared 1 ns after it. This is the
  // only call site of compare(), which keeps the simulator's code small.
  always @(posedge clk) begin
    fault_in_t in;
    in = sample ();
    if (!rst_n) model.reset();
    else model.step(in);
    #1;
    if (compare_on) compare();
    sec_time[TIME_W-1:FRAC_W] += PERIOD_NS;
    cycle++;
  end

  // Stimulus changes 2 ns after the edge, once the compare has run
  task automatic tick(int unsigned n = 1);
    repeat (n) begin
      @(posedge clk);
      #2;
    end
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    tick(3);
    rst_n = 1'b1;
  endtask

  // Stimulus helpers
  function automatic void set_fault(int unsigned id, bit enable, int unsigned sev, react_t react,
                                    bit sensitive = 1'b0);
    cfg.fault[id].enable = enable;
    cfg.fault[id].sev = SEV_W'(sev);
    cfg.fault[id].react = react;
    cfg.fault[id].cfg_sensitive = sensitive;
  endfunction

  function automatic react_t react_of(bit irq_bit, bit nmi_bit, bit failover_bit, bit reset_bit,
                                      bit safe_bit);
    react_t r;
    r.irq = irq_bit;
    r.nmi = nmi_bit;
    r.failover = failover_bit;
    r.reset = reset_bit;
    r.safe = safe_bit;
    return r;
  endfunction

  // Drives a fault level at its source. A pin reaches the core two cycles later.
  function automatic void drive(int unsigned id, bit level);
    if (id >= PIN0) fault_in[id-PIN0] = level;
    else if (id == F_REG_INTEGRITY) begin
      // either domain's integrity check may raise it
      if (!level || $urandom_range(1)) sys_faults[id] = level;
      if (!level || !sys_faults[id]) ref_faults[id] = level;
    end else if (SYS_FAULT_MASK[id]) sys_faults[id] = level;
    else ref_faults[id] = level;
  endfunction

  function automatic void drive_none();
    ref_faults = '0;
    sys_faults = '0;
    fault_in   = '0;
  endfunction

  task automatic w1c(fault_vec_t bits);
    fault_clear = bits;
    tick();
    fault_clear = '0;
  endtask

  task automatic retire();
    log_retire = 1'b1;
    tick();
    log_retire = 1'b0;
  endtask

  function automatic fault_vec_t bit_of(int unsigned id);
    return fault_vec_t'(1) << id;
  endfunction

  // Log entry at index through the read port
  task automatic read_log(int unsigned index, output fault_vec_t vec,
                          output logic [NS_W-1:0] time_ns, output int unsigned seq);
    log_index = LOG_IDX_W'(index);
    #0.1;
    vec = stat_if.log_vec;
    time_ns = stat_if.log_time;
    seq = int'(stat_if.log_seq);
  endtask

  function automatic bit reaction(reaction_e which);
    case (which)
      R_IRQ: return irq;
      R_NMI: return nmi;
      R_FAILOVER: return failover_req;
      R_RESET: return reset_req;
      R_SAFE: return safe_state;
      default: return failover_req_other;
    endcase
  endfunction

  // Edges from the first edge that samples the level until the reaction shows
  task automatic latency(reaction_e which, output int unsigned cycles);
    cycles = 0;
    do begin
      tick();
      cycles++;
    end while (!reaction(
        which
    ) && cycles < 6);
  endtask

  // Secondary time of the current cycle
  function automatic logic [NS_W-1:0] now_ns();
    return sec_time[TIME_W-1:FRAC_W];
  endfunction

  // Scenarios
  `include "tb_fault_tests.svh"

  initial begin
    string test;
    int unsigned seed;
    if (!$value$plusargs("test=%s", test)) test = "random";
    seed = reseed_process("test");
    model = new();
    cfg = cfg_reset();
    cfg.err_period = 16'd7;
    sec_time = {64'd1_000_000 + NS_W'(seed), 32'h8000_0000};
    compare_on = 1'b1;
    reset_dut();

    case (test)
      "simultaneous": test_simultaneous();
      "flapping": test_flapping();
      "w1c": test_w1c();
      "log_full": test_log_full();
      "log_retire": test_log_retire();
      "react": test_react();
      "error_out": test_error_out();
      "ext_sync": test_ext_sync();
      "cfg_load": test_cfg_load();
      "random": test_random();
      default: check(1'b0, {"unknown test ", test});
    endcase
    tick(4);

    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED: %s, %0d checks, %0d log entries, %0d dropped", test, checks,
               model.written, model.dropped);
      $finish;
    end else begin
      $display("TEST FAILED: %s, %0d of %0d checks failed", test, errors, checks);
      $fatal(1, "test failed");
    end
  end

endmodule
