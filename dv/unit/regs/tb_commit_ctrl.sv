// Commit sequencing of clk_sys driven cycle by cycle
module tb_commit_ctrl;
  import wtb_pkg::*;

  localparam int unsigned TIMEOUT_W = 4;
  localparam int unsigned WATCHDOG_CYCLES = 2000;

  logic                 clk = 1'b0;
  logic                 rst_n;
  logic                 commit_start;
  logic                 commit_refuse;
  logic [TIMEOUT_W-1:0] timeout_limit;
  logic                 tick;
  logic                 tick_load_gen;
  logic                 tick_cfg_load;
  logic                 tick_lkg_load;
  logic                 tick_lkg_update;
  logic                 ref_in_reset;
  logic                 ref_stalled;
  logic                 active_we;
  logic                 active_from_lkg;
  logic                 lkg_we;
  logic                 load_pulse;
  logic                 commit_tgl;
  logic                 load_ack;
  logic                 pending;
  logic                 applied_by_timeout;
  commit_status_e       status_code;
  logic                 timeout_event;
  logic                 rollback_event;

  always #1.389ns clk = !clk;

  wtb_commit_ctrl #(
      .TIMEOUT_W(TIMEOUT_W)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .commit_start      (commit_start),
      .commit_refuse     (commit_refuse),
      .refuse_code       (CS_BUSY),
      .timeout_limit     (timeout_limit),
      .tick              (tick),
      .tick_load_gen     (tick_load_gen),
      .tick_cfg_load     (tick_cfg_load),
      .tick_lkg_load     (tick_lkg_load),
      .tick_lkg_update   (tick_lkg_update),
      .ref_in_reset      (ref_in_reset),
      .ref_stalled       (ref_stalled),
      .active_we         (active_we),
      .active_from_lkg   (active_from_lkg),
      .lkg_we            (lkg_we),
      .load_pulse        (load_pulse),
      .commit_tgl        (commit_tgl),
      .load_ack          (load_ack),
      .pending           (pending),
      .applied_by_timeout(applied_by_timeout),
      .status_code       (status_code),
      .timeout_event     (timeout_event),
      .rollback_event    (rollback_event)
  );

  int unsigned checks = 0;
  int unsigned failures = 0;
  int unsigned cycles = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      failures++;
      $display("CHECK FAILED at %0t: %s", $time, what);
    end
  endfunction

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycles);
      $fatal(1);
    end
  end

  // Inputs change on the falling edge, outputs are looked at just before the rising edge
  task automatic step();
    @(negedge clk);
  endtask

  task automatic idle_inputs();
    commit_start    = 1'b0;
    commit_refuse   = 1'b0;
    tick            = 1'b0;
    tick_cfg_load   = 1'b0;
    tick_lkg_load   = 1'b0;
    tick_lkg_update = 1'b0;
  endtask

  // Tick whose bundle announces a commit load or a rollback, until the next step
  task automatic announce_load(input bit rollback);
    tick = 1'b1;
    tick_cfg_load = !rollback;
    tick_lkg_load = rollback;
    tick_load_gen = !tick_load_gen;
  endtask

  // A pending commit whose timeout falls due in the cycle of its own cfg_load tick, then a
  // second commit while clk_ref is in reset, which must be applied after COMMIT_TIMEOUT cycles
  // of that reset
  task automatic timeout_meets_load(input int unsigned limit);
    int unsigned waited;
    int unsigned timeouts;
    int unsigned loads;

    timeout_limit = TIMEOUT_W'(limit);
    ref_stalled = 1'b1;
    commit_start = 1'b1;
    step();
    commit_start = 1'b0;
    repeat (limit) begin
      check(!timeout_event, $sformatf("limit %0d: no timeout before the limit", limit));
      step();
    end

    // the tick load in the very cycle in which the timeout falls due
    announce_load(1'b0);
    #1ps;
    check(active_we && !active_from_lkg, $sformatf("limit %0d: cfg_load tick applies the commit",
                                                    limit));
    check(!timeout_event, $sformatf("limit %0d: no timeout in the cycle of the commit's load",
                                    limit));
    step();
    idle_inputs();
    #1ps;
    check(!pending && status_code == CS_OK, $sformatf(
          "limit %0d: commit done, pending %0d code %0d", limit, pending, status_code));

    // a second commit while clk_ref is in reset times out
    ref_stalled = 1'b0;
    commit_start = 1'b1;
    step();
    commit_start = 1'b0;
    ref_in_reset = 1'b1;
    waited = 0;
    timeouts = 0;
    loads = 0;
    repeat (limit + 6) begin
      #1ps;
      if (timeout_event) begin
        timeouts++;
        check(waited >= limit && waited <= limit + 1, $sformatf(
              "limit %0d: second commit timed out after %0d cycles of the reset", limit, waited));
      end
      if (active_we) loads++;
      step();
      waited++;
    end
    check(timeouts == 1 && loads == 1, $sformatf(
          "limit %0d: second commit in reset gave %0d timeouts and %0d loads, expected one each",
          limit,
          timeouts,
          loads
          ));
    check(pending && applied_by_timeout && status_code == CS_PENDING, $sformatf(
          "limit %0d: second commit applied by the timeout and still pending", limit));

    // clk_ref returns and loads it
    ref_in_reset = 1'b0;
    repeat (3) step();
    announce_load(1'b0);
    #1ps;
    check(!timeout_event, $sformatf("limit %0d: no second timeout at the load", limit));
    step();
    idle_inputs();
    #1ps;
    check(!pending && status_code == CS_OK, $sformatf("limit %0d: second commit loaded", limit));
    repeat (4) step();
  endtask

  // A rollback tick in the cycle in which the timeout falls due: the rollback loads, and the
  // timeout fires in the next cycle. At the largest limit the counter stands at all ones
  // across that cycle.
  task automatic timeout_meets_rollback(input int unsigned limit);
    timeout_limit = TIMEOUT_W'(limit);
    ref_stalled = 1'b1;
    commit_start = 1'b1;
    step();
    commit_start = 1'b0;
    repeat (limit) begin
      check(!timeout_event && !active_we, $sformatf("limit %0d: nothing before the limit",
                                                    limit));
      step();
    end

    announce_load(1'b1);
    #1ps;
    check(active_we && active_from_lkg && rollback_event, $sformatf(
          "limit %0d: the rollback loads in the cycle the timeout falls due", limit));
    check(!timeout_event, $sformatf("limit %0d: no timeout in the rollback cycle", limit));
    step();
    idle_inputs();
    #1ps;
    check(timeout_event && active_we && !active_from_lkg, $sformatf(
          "limit %0d: the timeout fires one cycle after the rollback", limit));
    step();
    #1ps;
    check(!timeout_event && !active_we, $sformatf("limit %0d: one timeout only", limit));
    check(pending && applied_by_timeout && status_code == CS_PENDING, $sformatf(
          "limit %0d: commit applied by the timeout and still pending, code %0d", limit,
          status_code));

    ref_stalled = 1'b0;
    repeat (3) step();
    announce_load(1'b0);
    step();
    idle_inputs();
    #1ps;
    check(!pending && status_code == CS_OK, $sformatf("limit %0d: commit loaded after the stall",
                                                      limit));
    repeat (4) step();
  endtask

  initial begin
    rst_n = 1'b0;
    idle_inputs();
    tick_load_gen = 1'b0;
    ref_in_reset  = 1'b0;
    ref_stalled   = 1'b0;
    timeout_limit = '0;
    repeat (3) step();
    rst_n = 1'b1;
    repeat (2) step();

    timeout_meets_load(0);
    timeout_meets_load(1);
    timeout_meets_load(3);
    timeout_meets_rollback(3);
    timeout_meets_rollback((1 << TIMEOUT_W) - 1);

    if (failures != 0) begin
      $display("TEST FAILED: %0d of %0d checks failed", failures, checks);
      $fatal(1);
    end
    $display("TEST PASSED: commit_ctrl, %0d checks", checks);
    $finish;
  end

endmodule
