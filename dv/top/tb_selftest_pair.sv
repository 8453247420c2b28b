// Two copies of wtb_top on the same clocks and stimulus, the self-test enabled in one of them
module tb_selftest_pair;

  timeunit 1ns; timeprecision 1ps;

  import wtb_model_pkg::*;

  // Outputs of copy a (self-test on) and copy b (self-test off)
  typedef struct packed {
    logic [31:0] prdata;
    logic        pready;
    logic        pslverr;
    logic        sys_irq;
    logic [95:0] tb_time;
    logic        tb_valid;
    logic [5:0]  tb_status;
  } sys_out_t;

  typedef struct packed {
    logic irq;
    logic nmi;
    logic reset_req;
    logic safe_state;
    logic error_out;
  } ref_out_t;

  logic         clk_sys;
  logic         clk_ref;
  logic         rst_sys_n = 1'b1;
  logic         rst_ref_n = 1'b1;
  logic [11:0]  paddr = '0;
  logic         psel = 1'b0;
  logic         penable = 1'b0;
  logic         pwrite = 1'b0;
  logic [31:0]  pwdata_a = '0;
  logic [31:0]  pwdata_b = '0;
  logic [3:0]   pstrb = '0;
  logic [2:0]   pprot = 3'b001;
  logic [31:0]  fault_in = '0;
  sys_out_t     sys_a;
  sys_out_t     sys_b;
  ref_out_t     ref_a;
  ref_out_t     ref_b;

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

  // copy 0 runs the self-test, copy 1 does not
  logic [31:0] pwdata[2];
  sys_out_t    sys_out[2];
  ref_out_t    ref_out[2];

  for (genvar copy = 0; copy < 2; copy++) begin : g_copy
    wtb_top dut (
        .clk_sys(clk_sys),
        .rst_sys_n(rst_sys_n),
        .clk_ref(clk_ref),
        .rst_ref_n(rst_ref_n),
        .paddr(paddr),
        .psel(psel),
        .penable(penable),
        .pwrite(pwrite),
        .pwdata(pwdata[copy]),
        .pstrb(pstrb),
        .pprot(pprot),
        .prdata(sys_out[copy].prdata),
        .pready(sys_out[copy].pready),
        .pslverr(sys_out[copy].pslverr),
        .fault_in(fault_in),
        .fresh_evt_tgl(8'h0),
        .fresh_evt_seq(64'h0),
        .fresh_evt_crc(256'h0),
        .irq(ref_out[copy].irq),
        .nmi(ref_out[copy].nmi),
        .reset_req(ref_out[copy].reset_req),
        .safe_state(ref_out[copy].safe_state),
        .error_out(ref_out[copy].error_out),
        .sys_irq(sys_out[copy].sys_irq),
        .tb_time(sys_out[copy].tb_time),
        .tb_valid(sys_out[copy].tb_valid),
        .tb_status(sys_out[copy].tb_status)
    );
  end

  assign pwdata[0] = pwdata_a;
  assign pwdata[1] = pwdata_b;
  assign sys_a = sys_out[0];
  assign sys_b = sys_out[1];
  assign ref_a = ref_out[0];
  assign ref_b = ref_out[1];

  int          checks = 0;
  int          errors = 0;
  int unsigned seed;
  longint      watchdog_limit;
  longint      sys_edges = 0;
  longint      ref_edges = 0;
  longint      compared_sys = 0;
  longint      compared_ref = 0;
  int          mismatch_reports = 0;
  longint      secondary_cycles = 0;
  int          entries_compared = 0;
  int          deferred_loads = 0;
  bit          error_scratch;
  // reads whose data may differ between the copies
  bit          read_may_differ = 1'b0;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      $display("ASSERTION FAILED: %s at %0t", message, $realtime);
    end
  endfunction

  function automatic void mismatch(string message);
    errors++;
    if (mismatch_reports < 20) $display("ASSERTION FAILED: %s at %0t", message, $realtime);
    mismatch_reports++;
  endfunction

  // Cycle by cycle comparison
  always @(posedge clk_sys) begin
    sys_edges++;
    if (watchdog_limit > 0 && sys_edges > watchdog_limit) begin
      $display("TEST FAILED: watchdog after %0d clk_sys cycles", sys_edges);
      $fatal(1, "watchdog");
    end
    if (rst_sys_n) begin
      sys_out_t a;
      sys_out_t b;
      a = sys_a;
      b = sys_b;
      // read data counts only where a transfer completes
      if (!(psel && penable && sys_a.pready) || read_may_differ) begin
        a.prdata = '0;
        b.prdata = '0;
      end
      compared_sys++;
      if (sys_a.tb_status[0]) secondary_cycles++;
      if (a !== b)
        mismatch($sformatf("clk_sys outputs differ: tb_time %h/%h valid %b/%b status %h/%h sys_irq %b/%b ready %b/%b err %b/%b rdata %h/%h",
                           sys_a.tb_time, sys_b.tb_time, sys_a.tb_valid, sys_b.tb_valid, sys_a.tb_status,
                           sys_b.tb_status, sys_a.sys_irq, sys_b.sys_irq, sys_a.pready, sys_b.pready, sys_a.pslverr,
                           sys_b.pslverr, sys_a.prdata, sys_b.prdata));
    end
  end

  always @(posedge clk_ref) begin
    ref_edges++;
    if (rst_ref_n) begin
      compared_ref++;
      if (ref_a !== ref_b)
        mismatch($sformatf("clk_ref outputs differ: irq %b/%b nmi %b/%b reset_req %b/%b safe %b/%b error_out %b/%b",
                           ref_a.irq, ref_b.irq, ref_a.nmi, ref_b.nmi, ref_a.reset_req, ref_b.reset_req,
                           ref_a.safe_state, ref_b.safe_state, ref_a.error_out, ref_b.error_out));
    end
  end

  // APB master shared by both copies; only the write data can differ
  task automatic access(input logic [11:0] address, input bit write, input logic [31:0] data_a,
                        input logic [31:0] data_b, output logic [31:0] read_a, output logic [31:0] read_b,
                        output bit error);
    @(negedge clk_sys);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= address;
    pwdata_a <= data_a;
    pwdata_b <= data_b;
    pstrb <= write ? 4'hF : 4'h0;
    pprot <= 3'b001;
    @(negedge clk_sys);
    penable <= 1'b1;
    #0.05;
    while (sys_a.pready !== 1'b1) begin
      @(negedge clk_sys);
      #0.05;
    end
    read_a = sys_a.prdata;
    read_b = sys_b.prdata;
    error = sys_a.pslverr;
    @(posedge clk_sys);
    #0.05;
    psel <= 1'b0;
    penable <= 1'b0;
    pwrite <= 1'b0;
  endtask

  task automatic wr(input logic [11:0] address, input logic [31:0] data);
    logic [31:0] read_a;
    logic [31:0] read_b;
    bit error;
    access(address, 1'b1, data, data, read_a, read_b, error);
    check(!error, $sformatf("write 0x%03h accepted", address));
  endtask

  task automatic rd(input logic [11:0] address, output logic [31:0] read_a, output logic [31:0] read_b);
    bit error;
    access(address, 1'b0, 32'h0, 32'h0, read_a, read_b, error);
  endtask

  task automatic unlock();
    wr(A_LOCK, UNLOCK_KEY1);
    wr(A_LOCK, UNLOCK_KEY2);
  endtask

  task automatic commit_both();
    wr(A_CTRL, 32'h1);
  endtask

  task automatic wait_slots(int count);
    repeat (count * SLOT_TICKS) @(posedge clk_ref);
  endtask

  logic [11:0] log_words[5] = '{A_LOG_VEC_LO, A_LOG_VEC_HI, A_LOG_TIME_LO, A_LOG_TIME_HI, A_LOG_SEQ};

  // The same entry of both logs, and the same status apart from faults 14 and 15
  task automatic compare_logs(string where);
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] entries;
    rd(A_FAULT_STATUS_LO, a, b);
    check((a & ~32'h0000_C000) == (b & ~32'h0000_C000),
          $sformatf("%s: FAULT_STATUS_LO %h and %h", where, a, b));
    check(a[15:14] == 2'b00, $sformatf("%s: no self-test fault, FAULT_STATUS_LO %h", where, a));
    rd(A_FAULT_STATUS_HI, a, b);
    check(a == b, $sformatf("%s: FAULT_STATUS_HI %h and %h", where, a, b));
    rd(A_LOG_STATUS, a, b);
    check(a == b, $sformatf("%s: LOG_STATUS %h and %h", where, a, b));
    entries = a[4:0];
    unlock();
    for (int i = 0; i < int'(entries); i++) begin
      wr(A_LOG_INDEX, 32'(i));
      foreach (log_words[w]) begin
        rd(log_words[w], a, b);
        check(a == b, $sformatf("%s: log entry %0d word 0x%03h %h and %h", where, i, log_words[w], a, b));
      end
      entries_compared++;
    end
  endtask

  // A rollback at the slot boundary of a commit load defers that load by one slot, and shadow
  // writes end with PSLVERR while it is pending, so the next set waits for the load.
  task automatic wait_commit_applied();
    logic [31:0] a;
    logic [31:0] b;
    for (int poll = 0; poll < 3 * SLOT_TICKS / 64; poll++) begin
      rd(A_STATUS, a, b);
      if (!a[STATUS_PENDING]) return;
      if (poll == 0) deferred_loads++;
      repeat (64) @(posedge clk_ref);
    end
    check(1'b0, $sformatf("commit still pending three slots on, STATUS %h", a));
  endtask

  // Thresholds that pass the commit rules
  task automatic random_thresholds();
    logic [15:0] on;
    wait_commit_applied();
    unlock();
    on = 16'($urandom_range(40, 120));
    wr(A_DET_FAST_THR, {16'($urandom_range(1, on - 1)), on});
    on = 16'($urandom_range(50, 140));
    wr(A_DET_SLOW_THR, {16'($urandom_range(1, on - 1)), on});
    on = 16'($urandom_range(160, 400));
    wr(A_DET_PHASE_THR, {16'($urandom_range(1, on - 1)), on});
    wr(A_XC_BAND, 32'($urandom_range(300, 700)) << 16);
    commit_both();
  endtask

  initial begin
    logic [31:0] a;
    logic [31:0] b;
    int slots;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("watchdog=%d", watchdog_limit)) watchdog_limit = 2_000_000;
    if (!$value$plusargs("slots=%d", slots)) slots = 24;
    // In Verilator $urandom(seed) leaves the stream alone once other processes draw too, so the
    // process is reseeded from +seed
    process::self().srandom(seed);
    $display("test selftest_pair seed %0d", seed);
    // power-on
    rst_sys_n = 1'b0;
    rst_ref_n = 1'b0;
    #200;
    @(negedge clk_ref);
    rst_ref_n = 1'b1;
    rst_sys_n = 1'b1;
    wait (sys_a.tb_valid === 1'b1);

    // copy a runs a round in every slot, copy b has the self-test off
    unlock();
    access(A_SELFTEST_CTRL, 1'b1, 32'h0001_0001, 32'h0000_0001, a, b, error_scratch);
    check(!error_scratch, "SELFTEST_CTRL written");
    commit_both();
    wait_slots(2);
    read_may_differ = 1'b1;
    rd(A_SELFTEST_CTRL + ACTIVE_OFFSET, a, b);
    read_may_differ = 1'b0;
    check(a == 32'h0001_0001 && b == 32'h0000_0001, $sformatf("active SELFTEST_CTRL %h and %h", a, b));

    // traffic: clk_sys offsets and a 0.5% excursion, fault_in pulses, threshold commits
    for (int s = 0; s < slots; s++) begin
      // one excursion at a known slot, so that a failover is always among the compared cycles
      case (s == 3 ? 1 : $urandom_range(5))
        0: u_osc_sys.set_ppm(real'($urandom_range(0, 600)) - 300.0);
        1: begin
          u_osc_sys.set_ppm(5000.0);
          wait_slots(2);
          u_osc_sys.set_ppm(0.0);
        end
        2: begin
          @(negedge clk_ref);
          fault_in[$urandom_range(3)] = 1'b1;
          repeat ($urandom_range(3, 40)) @(posedge clk_ref);
          @(negedge clk_ref);
          fault_in = '0;
        end
        default: ;
      endcase
      // a commit lands at position 0, and rounds run from position 512
      repeat ($urandom_range(100, 900)) @(posedge clk_ref);
      random_thresholds();
      wait_slots(1);
      if (s % 6 == 5) begin
        compare_logs($sformatf("slot %0d", s));
        unlock();
        wr(A_FAULT_STATUS_LO, 32'hFFFF_FFFF);
        wr(A_FAULT_STATUS_HI, 32'hFFFF_FFFF);
        repeat (16) wr(A_LOG_RETIRE, 32'h1);
      end
    end
    u_osc_sys.set_ppm(0.0);
    wait_slots(2);
    compare_logs("end");
    read_may_differ = 1'b1;
    rd(A_SELFTEST_STATUS, a, b);
    read_may_differ = 1'b0;
    $display("selftest pair: SELFTEST_STATUS %h with the self-test on, %h with it off", a, b);
    check(a[7:0] >= 8'(slots) && a[15:8] >= 8'(slots), $sformatf("rounds ran in every slot, SELFTEST_STATUS %h", a));
    check(a[17:16] == 2'b00, $sformatf("no failed round, SELFTEST_STATUS %h", a));
    check(b == 32'h0, $sformatf("no round with the self-test off, SELFTEST_STATUS %h", b));
    $display("compared %0d clk_sys and %0d clk_ref cycles (%0d on the secondary) and %0d log entries, %0d mismatches",
             compared_sys, compared_ref, secondary_cycles, entries_compared, mismatch_reports);
    $display("commits still pending when the next set was due: %0d", deferred_loads);
    check(secondary_cycles > 0 && entries_compared > 0, "the comparison includes a failover and log entries");
    if (errors == 0 && checks > 0 && compared_sys > 0) $display("TEST PASSED: selftest_pair, %0d checks", checks);
    else $display("TEST FAILED: selftest_pair, %0d errors, %0d checks", errors, checks);
    $finish;
  end

endmodule
