// Top-level test of the synthesized netlist, in plain Verilog
`timescale 1ns / 1ps

module tb_gate;

  localparam real SYS_HALF = 1.389;
  localparam real REF_HALF = 10.0;

  // Register offsets and values of the specification
  localparam [11:0] R_ID = 12'h000;
  localparam [11:0] R_LOCK = 12'h008;
  localparam [11:0] R_CTRL = 12'h00C;
  localparam [11:0] R_STATUS = 12'h010;
  localparam [11:0] R_FAULT_CFG_32 = 12'h280;
  localparam [11:0] ACTIVE_OFS = 12'h300;
  localparam [11:0] R_FAULT_STATUS_HI = 12'hA04;
  localparam [31:0] ID_VALUE = 32'h5754_4231;
  localparam [31:0] KEY1 = 32'hA5C3_0F96;
  localparam [31:0] KEY2 = 32'h5A3C_F069;
  localparam [31:0] STATUS_PENDING = 32'h10;
  localparam [31:0] STATUS_CODE = 32'hF;
  localparam [95:0] PRI_INC = 96'h02_C71C_71C7;

  // fault_in[0] is fault 32: enabled, severity 0, reaction reset_req only
  localparam [31:0] FAULT_CFG_RESET_REQ = 32'h0000_0041;

  // Limits of the test
  localparam integer VALID_WAIT_CYCLES = 40000;
  localparam integer COMMIT_WAIT_POLLS = 400;
  localparam integer RATE_CYCLES = 2000;
  localparam integer WATCHDOG_NS = 400000;

  reg clk_sys = 1'b0;
  reg clk_ref = 1'b0;
  reg rst_sys_n = 1'b0;
  reg rst_ref_n = 1'b0;
  reg [11:0] paddr = 12'h0;
  reg psel = 1'b0;
  reg penable = 1'b0;
  reg pwrite = 1'b0;
  reg [31:0] pwdata = 32'h0;
  reg [3:0] pstrb = 4'h0;
  reg [2:0] pprot = 3'h0;
  reg [31:0] fault_in = 32'h0;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;
  wire nmi;
  wire reset_req;
  wire safe_state;
  wire error_out;
  wire sys_irq;
  wire [95:0] tb_time;
  wire tb_valid;
  wire [5:0] tb_status;

  integer errors = 0;

  always #(SYS_HALF) clk_sys = ~clk_sys;
  always #(REF_HALF) clk_ref = ~clk_ref;

  wtb_top dut (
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
      .fresh_evt_tgl(8'h0),
      .fresh_evt_seq(64'h0),
      .fresh_evt_crc(256'h0),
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

  task fail(input [8*64-1:0] what);
    begin
      $display("ERROR at %t: %0s", $realtime, what);
      errors = errors + 1;
    end
  endtask

  // APB transfer, driven just after the clk_sys edge
  task apb(input write, input [11:0] address, input [31:0] data, output [31:0] read_data,
           output error);
    begin
      @(posedge clk_sys);
      #0.2;
      paddr = address;
      pwrite = write;
      pwdata = data;
      pstrb = 4'hF;
      pprot = 3'b001;
      psel = 1'b1;
      penable = 1'b0;
      @(posedge clk_sys);
      #0.2;
      penable = 1'b1;
      @(posedge clk_sys);
      while (pready !== 1'b1) @(posedge clk_sys);
      read_data = prdata;
      error = pslverr;
      #0.2;
      psel = 1'b0;
      penable = 1'b0;
      pwrite = 1'b0;
    end
  endtask

  task write_ok(input [11:0] address, input [31:0] data);
    reg [31:0] unused;
    reg error;
    begin
      apb(1'b1, address, data, unused, error);
      if (error !== 1'b0) fail("write ended with PSLVERR");
    end
  endtask

  task read_ok(input [11:0] address, output [31:0] data);
    reg error;
    begin
      apb(1'b0, address, 32'h0, data, error);
      if (error !== 1'b0) fail("read ended with PSLVERR");
    end
  endtask

  // Control outputs known
  task check_known(input [8*16-1:0] when);
    begin
      if (^{pready, pslverr, prdata} === 1'bx) begin
        $display("ERROR at %t: APB outputs unknown %0s", $realtime, when);
        errors = errors + 1;
      end
      if (^{irq, nmi, reset_req, safe_state, error_out, sys_irq} === 1'bx) begin
        $display("ERROR at %t: reaction outputs unknown %0s", $realtime, when);
        errors = errors + 1;
      end
      if (^{tb_time, tb_valid, tb_status} === 1'bx) begin
        $display("ERROR at %t: timebase outputs unknown %0s", $realtime, when);
        errors = errors + 1;
      end
    end
  endtask

  // Output monitor: never decreases while valid, PRI_INC per cycle on the primary
  reg [95:0] last_time;
  reg last_valid = 1'b0;
  reg [5:0] last_status;
  reg rate_check = 1'b0;
  integer rate_cycles = 0;

  always @(posedge clk_sys) begin
    #0.5;
    if (rst_sys_n && tb_valid === 1'b1 && last_valid) begin
      if (tb_time < last_time) fail("tb_time decreased");
      if (rate_check && tb_status == 6'h0 && last_status == 6'h0) begin
        if (tb_time - last_time !== PRI_INC) fail("tb_time did not advance by PRI_INC");
        rate_cycles = rate_cycles + 1;
      end
    end
    last_time = tb_time;
    last_valid = (tb_valid === 1'b1);
    last_status = tb_status;
  end

  integer count;
  integer edges;
  reg [31:0] data;
  reg [95:0] start_time;

  initial begin
    $timeformat(-9, 1, " ns", 0);
    $display("gate-level test: reset, unlock, commit, timebase and fault_in reaction");

    // Both domains in reset for five clk_ref cycles, every output at its reset value
    // from the first edge of its clock on
    #80;
    check_known("in reset");
    if ({prdata, pready, pslverr} !== 34'h0) fail("APB outputs not at their reset values");
    if ({irq, nmi, reset_req, safe_state, error_out, sys_irq} !== 6'h0)
      fail("reaction outputs not at their reset values");
    if ({tb_time, tb_valid, tb_status} !== 103'h0) fail("timebase outputs not at their reset values");
    #20.3;
    rst_ref_n = 1'b1;
    #3.1;
    rst_sys_n = 1'b1;
    repeat (3) @(posedge clk_ref);
    repeat (3) @(posedge clk_sys);
    #0.5;
    check_known("after reset");

    // ID reads its value in the first transfers
    read_ok(R_ID, data);
    if (data !== ID_VALUE) fail("ID does not read its value");

    // Wait for the primary load
    count = 0;
    while (tb_valid !== 1'b1 && count < VALID_WAIT_CYCLES) begin
      @(posedge clk_sys);
      count = count + 1;
    end
    if (tb_valid !== 1'b1) fail("tb_valid did not rise");
    $display("tb_valid high after %0d clk_sys cycles", count);
    repeat (16) @(posedge clk_sys);
    rate_check = 1'b1;

    // Unlock, enable fault 32 with reset_req, commit
    write_ok(R_LOCK, KEY1);
    write_ok(R_LOCK, KEY2);
    write_ok(R_FAULT_CFG_32, FAULT_CFG_RESET_REQ);
    write_ok(R_CTRL, 32'h1);
    count = 0;
    data = STATUS_PENDING;
    while ((data & STATUS_PENDING) != 0 && count < COMMIT_WAIT_POLLS) begin
      repeat (64) @(posedge clk_sys);
      read_ok(R_STATUS, data);
      count = count + 1;
    end
    if ((data & STATUS_PENDING) != 0) fail("commit still pending");
    if ((data & STATUS_CODE) != 0) fail("commit_status not CS_OK");
    read_ok(R_FAULT_CFG_32 + ACTIVE_OFS, data);
    if (data !== FAULT_CFG_RESET_REQ) fail("active FAULT_CFG[32] does not hold the commit");
    $display("commit applied after %0d polls", count);

    // The output rate over a stretch on the primary
    start_time = tb_time;
    repeat (RATE_CYCLES) @(posedge clk_sys);
    if (rate_cycles < RATE_CYCLES) fail("too few cycles with the rate checked");
    $display("rate checked over %0d cycles, tb_time %0d ns", rate_cycles, tb_time[95:32]);

    // fault_in[0]: reset_req rises at the third clk_ref edge that samples the pin high
    if (reset_req !== 1'b0) fail("reset_req high before the fault");
    @(posedge clk_ref);
    #5;
    fault_in[0] = 1'b1;
    for (edges = 1; edges <= 3; edges = edges + 1) begin
      @(posedge clk_ref);
      #1;
      if (edges < 3 && reset_req !== 1'b0) fail("reset_req rose early");
    end
    if (reset_req !== 1'b1) fail("reset_req not high at the third clk_ref edge");
    repeat (2) @(posedge clk_ref);
    #5;
    fault_in[0] = 1'b0;
    read_ok(R_FAULT_STATUS_HI, data);
    if (data[0] !== 1'b1) fail("FAULT_STATUS_HI bit 0 not set");
    repeat (4) @(posedge clk_ref);
    if (reset_req !== 1'b1) fail("reset_req not held by the status bit");
    check_known("at the end");

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  // Cycle watchdog
  initial begin
    #(WATCHDOG_NS);
    $display("TEST FAILED: watchdog at %t", $realtime);
    $finish;
  end

endmodule
