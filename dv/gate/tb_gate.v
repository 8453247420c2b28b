// Top-level test of a synthesized or routed netlist, in plain Verilog
`timescale 1ns / 1ps

module tb_gate;

  localparam real SYS_HALF = 1.389;
  localparam real REF_HALF = 10.0;

  // clk_net at 250 MHz, with its edges between those of clk_ref
  localparam real NET_HALF = 2.0;
  localparam real NET_PHASE = 0.37;

  // Register offsets and values of the specification
  localparam [11:0] R_ID = 12'h000;
  localparam [11:0] R_BUILD = 12'h004;
  localparam [11:0] R_LOCK = 12'h008;
  localparam [11:0] R_CTRL = 12'h00C;
  localparam [11:0] R_STATUS = 12'h010;
  localparam [11:0] R_SYS_IRQ_EN = 12'h018;
  localparam [11:0] R_FAULT_CFG_32 = 12'h280;
  localparam [11:0] ACTIVE_OFS = 12'h300;
  localparam [11:0] R_FAULT_STATUS_LO = 12'hA00;
  localparam [11:0] R_FAULT_STATUS_HI = 12'hA04;
  localparam [11:0] R_REF_SCRATCH = 12'hAF0;
  localparam [11:0] R_NET_CTRL = 12'h15C;
  localparam [11:0] R_NET_STATUS = 12'hAA0;
  localparam [11:0] R_VOTE_NET = 12'hAC0;
  localparam [31:0] ID_VALUE = 32'h5754_4231;
  localparam [31:0] BUILD_DEFAULT = 32'h000F_0100;
  localparam [31:0] BUILD_MINIMAL = 32'h0000_0100;
  localparam [31:0] KEY1 = 32'hA5C3_0F96;
  localparam [31:0] KEY2 = 32'h5A3C_F069;
  localparam [31:0] STATUS_PENDING = 32'h10;
  localparam [31:0] STATUS_CODE = 32'hF;
  localparam [31:0] SYS_IRQ_EN_RESET = 32'h1;
  localparam [95:0] PRI_INC = 96'h02_C71C_71C7;
  localparam [31:0] NET_CTRL_RESET = 32'h0014_0000;
  localparam [31:0] NET_CTRL_ENABLE = 32'h0014_0001;
  localparam integer SLOT_TICKS = 1024;

  // NET_STATUS of a running network input: off or qualify, net_valid high, and in reset with
  // clk_net lost and fault 28 while rst_net_n is low
  localparam [31:0] NET_STATUS_OFF = 32'h04;
  localparam [31:0] NET_STATUS_QUALIFY = 32'h05;
  localparam [31:0] NET_STATUS_RESET = 32'h9D;
  localparam [1:0] NET_QUALIFY = 2'd1;
  localparam integer FAULT_NET_LOST = 28;

  // PTP time at the start, 30 us before a second boundary
  localparam [63:0] NET_EPOCH_NS = 64'd1_700_000_000_999_970_000;

  // fault_in[0] is fault 32: enabled, severity 0, reaction reset_req only
  localparam [31:0] FAULT_CFG_RESET_REQ = 32'h0000_0041;

  // Limits of the test
  localparam integer VALID_WAIT_CYCLES = 40000;
  localparam integer COMMIT_WAIT_POLLS = 400;
  localparam integer RATE_CYCLES = 2000;
  localparam integer WATCHDOG_NS = 400000;
  localparam integer RESET_REF_CYCLES = 8;
  localparam integer REF_RETRY_LIMIT = 20;
  localparam integer REF_TIMEOUT_RESET = 64;
  localparam integer REF_RESET_SEEN_CYCLES = 8;
  localparam integer ERROR_LINES = 20;
  localparam integer NET_RESET_REF_CYCLES = 32;
  localparam integer NET_RESET_SEEN_CYCLES = 8;
  localparam integer NET_RECOVER_POLLS = 24;
  localparam integer NET_POLL_REF_CYCLES = 128;

  // Values written before a reset, told apart from the reset values
  localparam [31:0] SYS_IRQ_EN_TEST = 32'h7E;
  localparam [31:0] SCRATCH_BEFORE = 32'h0BAD_CAFE;
  localparam [31:0] SCRATCH_KEPT = 32'h1234_5678;

  reg clk_sys = 1'b0;
  reg clk_ref = 1'b0;
  reg clk_net = 1'b0;
  reg rst_sys_n = 1'b0;
  reg rst_ref_n = 1'b0;
  reg rst_net_n = 1'b0;
  reg [47:0] net_sec = 48'h0;
  reg [29:0] net_nsec = 30'h0;
  reg net_valid = 1'b1;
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

  // Build of the netlist, from +build=default or +build=minimal
  reg [8*8-1:0] build_name;
  reg [31:0] build_value;
  reg has_net;

  always #(SYS_HALF) clk_sys = ~clk_sys;
  always #(REF_HALF) clk_ref = ~clk_ref;

  initial begin
    #(NET_PHASE);
    forever #(NET_HALF) clk_net = ~clk_net;
  end

  // PTP time: the simulation time in ns from the epoch, changed half a ns after each clk_net edge
  reg [63:0] net_time;

  always @(posedge clk_net) begin
    #0.5;
    net_time = NET_EPOCH_NS + $rtoi($realtime);
    net_sec  = net_time / 64'd1_000_000_000;
    net_nsec = net_time % 64'd1_000_000_000;
  end

  wtb_top dut (
      .clk_sys(clk_sys),
      .rst_sys_n(rst_sys_n),
      .clk_ref(clk_ref),
      .rst_ref_n(rst_ref_n),
      .clk_net(clk_net),
      .rst_net_n(rst_net_n),
      .net_sec(net_sec),
      .net_nsec(net_nsec),
      .net_valid(net_valid),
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

  task fail(input [8*72-1:0] what);
    begin
      if (errors < ERROR_LINES) $display("ERROR at %t: %0s", $realtime, what);
      errors = errors + 1;
    end
  endtask

  // APB transfer
  //
  // Inputs change 0.2 ns after a clk_sys edge and the completer's outputs are sampled at the
  // falling edge, half a cycle before the edge that ends the transfer, so that no sample races
  // the flip-flops of the netlist.
  integer last_waits = 0;
  reg saw_reset = 1'b0;
  reg sampled_after_reset;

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
      last_waits = 0;
      @(negedge clk_sys);
      while (pready !== 1'b1) begin
        @(negedge clk_sys);
        last_waits = last_waits + 1;
      end
      read_data = prdata;
      error = pslverr;
      sampled_after_reset = saw_reset;
      @(posedge clk_sys);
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

  task unlock;
    begin
      write_ok(R_LOCK, KEY1);
      write_ok(R_LOCK, KEY2);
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

  // Reset values
  //
  // A domain's outputs hold their reset values from the first edge of its clock at which the
  // reset pin is low up to the first edge after the pin rises. The domain leaves reset at the
  // second edge. These edges also mark a transfer of the traffic below as one that met a reset.
  integer sys_release_edges = 0;
  integer ref_release_edges = 0;
  integer sys_reset_edges = 0;
  integer ref_reset_edges = 0;

  always @(posedge clk_sys) begin
    if (!rst_sys_n) sys_release_edges = 0;
    else if (sys_release_edges < 2) sys_release_edges = sys_release_edges + 1;
    if (sys_release_edges < 2) begin
      sys_reset_edges = sys_reset_edges + 1;
      saw_reset = 1'b1;
      #0.5;
      if ({prdata, pready, pslverr, sys_irq} !== 35'h0)
        fail("APB or sys_irq not at reset value in reset");
      if ({tb_time, tb_valid, tb_status} !== 103'h0)
        fail("timebase outputs not at reset value in reset");
    end
  end

  always @(posedge clk_ref) begin
    if (!rst_ref_n) ref_release_edges = 0;
    else if (ref_release_edges < 2) ref_release_edges = ref_release_edges + 1;
    if (ref_release_edges < 2) begin
      ref_reset_edges = ref_reset_edges + 1;
      saw_reset = 1'b1;
      #1;
      if ({irq, nmi, reset_req, safe_state, error_out} !== 5'h0)
        fail("reaction outputs not at reset value in the clk_ref reset");
    end
  end

  // clk_net has no output, so its edges only mark the traffic
  integer net_release_edges = 0;

  always @(posedge clk_net) begin
    if (!rst_net_n) net_release_edges = 0;
    else if (net_release_edges < 2) net_release_edges = net_release_edges + 1;
    if (net_release_edges < 2) saw_reset = 1'b1;
  end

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
    last_time   = tb_time;
    last_valid  = (tb_valid === 1'b1);
    last_status = tb_status;
  end

  integer count;
  integer edges;
  reg [31:0] data;
  reg error;
  reg [95:0] start_time;

  task wait_valid;
    begin
      count = 0;
      while (tb_valid !== 1'b1 && count < VALID_WAIT_CYCLES) begin
        @(posedge clk_sys);
        count = count + 1;
      end
      if (tb_valid !== 1'b1) fail("tb_valid did not rise");
      $display("tb_valid high after %0d clk_sys cycles", count);
    end
  endtask

  // fault_in[0]: reset_req rises at the third clk_ref edge that samples the pin high
  task fault_pulse;
    begin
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
    end
  endtask

  // Traffic during a reset of one domain
  //
  // Reads go on until traffic_on falls. Every read is checked against the values that the
  // specification allows for it. A read whose completer outputs were sampled after a reset edge
  // of either domain counts as one that met the reset.
  reg traffic_on = 1'b0;
  integer reads_in_reset;
  integer errors_in_reset;
  integer held_waits;
  integer ref_low_cycles = 0;
  reg ref_seen_low;

  // clk_sys edges since rst_ref_n fell
  always @(posedge clk_sys) begin
    if (rst_ref_n) ref_low_cycles = 0;
    else ref_low_cycles = ref_low_cycles + 1;
  end

  // clk_ref edges in all and since rst_net_n fell
  integer ref_cycles = 0;
  integer net_low_cycles = 0;
  reg net_seen_low;

  always @(posedge clk_ref) begin
    ref_cycles = ref_cycles + 1;
    if (rst_net_n) net_low_cycles = 0;
    else net_low_cycles = net_low_cycles + 1;
  end

  task traffic_read(input [11:0] address);
    begin
      saw_reset = 1'b0;
      ref_seen_low = ref_low_cycles >= REF_RESET_SEEN_CYCLES;
      apb(1'b0, address, 32'h0, data, error);
      if (sampled_after_reset) reads_in_reset = reads_in_reset + 1;
      if (error === 1'b1) errors_in_reset = errors_in_reset + 1;
      if (sampled_after_reset && last_waits > held_waits) held_waits = last_waits;
    end
  endtask

  task traffic_expect(input [11:0] address, input [31:0] expected);
    begin
      traffic_read(address);
      if (error !== 1'b0 || data !== expected) begin
        $display("read of %h gave %h with PSLVERR %b", address, data, error);
        fail("read of a register the reset must not touch failed");
      end
    end
  endtask

  // clk_ref in reset: ref-window reads end OKAY with the value clk_ref held, or with PSLVERR
  // and zero, and without a wait state once clk_sys has had time to see the reset. clk_sys
  // registers work normally.
  task ref_reset_traffic;
    begin
      while (traffic_on) begin
        traffic_read(R_REF_SCRATCH);
        if (error === 1'b1 && data !== 32'h0) fail("ref-window PSLVERR with read data not zero");
        if (error === 1'b1 && last_waits >= REF_TIMEOUT_RESET)
          fail("ref-window read timed out instead of ending at the clk_ref reset");
        if (error === 1'b0 && data !== SCRATCH_BEFORE)
          fail("ref-window read OKAY with a value clk_ref did not hold");
        if (ref_seen_low && (error !== 1'b1 || last_waits != 0))
          fail("ref-window read in the clk_ref reset did not end at once with PSLVERR");
        traffic_expect(R_SYS_IRQ_EN, SYS_IRQ_EN_TEST);
        traffic_expect(R_ID, ID_VALUE);
      end
    end
  endtask

  // clk_sys in reset: a transfer that meets the reset is held and completes after it, with
  // the reset values. clk_ref keeps its registers.
  task sys_reset_traffic;
    begin
      while (traffic_on) begin
        traffic_read(R_SYS_IRQ_EN);
        if (error !== 1'b0) fail("SYS_IRQ_EN read ended with PSLVERR");
        if (data !== (sampled_after_reset ? SYS_IRQ_EN_RESET : SYS_IRQ_EN_TEST))
          fail("SYS_IRQ_EN read a value other than the one in force");
        traffic_expect(R_REF_SCRATCH, SCRATCH_KEPT);
        traffic_expect(R_ID, ID_VALUE);
      end
    end
  endtask

  // clk_net in reset: every read ends OKAY with the value in force, and NET_STATUS shows the
  // reset once clk_ref has had time to see the pin and the held activity code
  integer net_reset_reads;

  task net_reset_traffic;
    begin
      while (traffic_on) begin
        net_seen_low = net_low_cycles >= NET_RESET_SEEN_CYCLES;
        traffic_read(R_NET_STATUS);
        if (error !== 1'b0) fail("NET_STATUS read ended with PSLVERR in the clk_net reset");
        if (net_seen_low) begin
          net_reset_reads = net_reset_reads + 1;
          if (data !== (has_net ? NET_STATUS_RESET : 32'h0)) begin
            $display("NET_STATUS %h in the clk_net reset", data);
            fail("NET_STATUS does not show the clk_net reset");
          end
        end
        traffic_expect(R_REF_SCRATCH, SCRATCH_BEFORE);
        traffic_expect(R_SYS_IRQ_EN, SYS_IRQ_EN_TEST);
      end
    end
  endtask

  // rst_ref_n or rst_net_n low from a point between two clk_ref edges, and the traffic ends
  // while it is still low
  task reset_in_traffic(input net, input real delay, input integer cycles);
    begin
      repeat (10) @(posedge clk_ref);
      #(delay);
      if (net) rst_net_n = 1'b0;
      else rst_ref_n = 1'b0;
      repeat (cycles) @(posedge clk_ref);
      traffic_on = 1'b0;
    end
  endtask

  task start_traffic;
    begin
      reads_in_reset = 0;
      errors_in_reset = 0;
      held_waits = 0;
      traffic_on = 1'b1;
    end
  endtask

  // Network input
  //
  // The commit enables the vote, which then qualifies the network source. One slot after the
  // load the network checks have evaluated in qualify with the boundary sample of clk_net. The
  // minimal build stores no NET word and reads zero in all of them.
  integer commit_ref_cycle;

  task net_expect(input [11:0] address, input [31:0] expected, input [8*72-1:0] what);
    begin
      read_ok(address, data);
      if (data !== (has_net ? expected : 32'h0)) begin
        $display("read of %h gave %h", address, data);
        fail(what);
      end
    end
  endtask

  task net_after_evaluation;
    begin
      while (ref_cycles - commit_ref_cycle < SLOT_TICKS + 48) @(posedge clk_ref);
      net_expect(R_NET_STATUS, NET_STATUS_QUALIFY, "NET_STATUS not in qualify after an evaluation");
      net_expect(R_VOTE_NET, 32'h0, "VOTE_NET counts a loss or blame of a running network");
      read_ok(R_FAULT_STATUS_LO, data);
      if (data[FAULT_NET_LOST] !== 1'b0) fail("fault 28 set with a running network input");
      $display("network input in qualify %0d clk_ref cycles after the load", ref_cycles -
               commit_ref_cycle);
    end
  endtask

  // clk_net reset alone, in mid-traffic, and the first access after it. A boundary sample
  // missing after the release can raise fault 28 again, so one or two losses are counted.
  task net_reset;
    begin
      read_ok(R_FAULT_STATUS_LO, data);
      if (data !== 32'h0) fail("a fault status bit of 31:0 set before the clk_net reset");
      start_traffic;
      net_reset_reads = 0;
      fork
        net_reset_traffic;
        reset_in_traffic(1'b1, 4.1, NET_RESET_REF_CYCLES);
      join
      $display("clk_net reset: %0d reads met it, %0d NET_STATUS reads after clk_ref saw it",
               reads_in_reset, net_reset_reads);
      if (net_reset_reads == 0) fail("no NET_STATUS read came after clk_ref saw the clk_net reset");
      @(negedge clk_net);
      rst_net_n = 1'b1;

      apb(1'b0, R_NET_STATUS, 32'h0, data, error);
      if (error !== 1'b0) fail("first NET_STATUS read after the clk_net reset ended with PSLVERR");
      if (has_net ? data[1:0] !== NET_QUALIFY : data !== 32'h0)
        fail("network source not in qualify after the clk_net reset");

      count = 0;
      while (data !== (has_net ? NET_STATUS_QUALIFY : 32'h0) && count < NET_RECOVER_POLLS) begin
        repeat (NET_POLL_REF_CYCLES) @(posedge clk_ref);
        read_ok(R_NET_STATUS, data);
        count = count + 1;
      end
      if (data !== (has_net ? NET_STATUS_QUALIFY : 32'h0)) begin
        $display("NET_STATUS %h after the clk_net reset", data);
        fail("NET_STATUS not back in qualify without fault 28 after the clk_net reset");
      end
      $display("NET_STATUS back to %h after %0d polls of %0d clk_ref cycles", data, count,
               NET_POLL_REF_CYCLES);

      read_ok(R_VOTE_NET, data);
      if (has_net ? data[31:16] < 1 || data[31:16] > 2 || data[15:0] != 0 : data !== 32'h0) begin
        $display("VOTE_NET %h after the clk_net reset", data);
        fail("VOTE_NET does not count the clk_net reset as a network loss");
      end
      read_ok(R_FAULT_STATUS_LO, data);
      if (data !== (has_net ? 32'h1 << FAULT_NET_LOST : 32'h0))
        fail("FAULT_STATUS_LO does not hold fault 28 alone after the clk_net reset");
      if (irq !== has_net) fail("irq does not follow the status of fault 28");
    end
  endtask

  // Scenario of the default run: commit, output rate and the fault_in reaction
  task fault_scenario;
    begin
      start_time = tb_time;
      repeat (RATE_CYCLES) @(posedge clk_sys);
      if (rate_cycles < RATE_CYCLES) fail("too few cycles with the rate checked");
      $display("rate checked over %0d cycles, tb_time %0d ns", rate_cycles, tb_time[95:32]);
      fault_pulse;
    end
  endtask

  // Scenario of +resets: each domain reset alone in mid-traffic, and an access in the first
  // cycle after each reset ends
  task resets_scenario;
    begin
      unlock;
      write_ok(R_SYS_IRQ_EN, SYS_IRQ_EN_TEST);
      write_ok(R_REF_SCRATCH, SCRATCH_BEFORE);
      fault_pulse;
      net_reset;

      // clk_ref reset alone
      ref_reset_edges = 0;
      start_traffic;
      fork
        ref_reset_traffic;
        reset_in_traffic(1'b0, 7.3, RESET_REF_CYCLES);
      join
      $display("clk_ref reset: %0d reads met it, %0d ended with PSLVERR", reads_in_reset,
               errors_in_reset);
      if (errors_in_reset == 0) fail("no ref-window read ended with PSLVERR in the clk_ref reset");
      @(negedge clk_ref);
      rst_ref_n = 1'b1;
      repeat (2) @(posedge clk_ref);

      // first cycle after the clk_ref reset: PSLVERR or the reset value, until clk_ref answers
      count = 0;
      error = 1'b1;
      while (error === 1'b1 && count < REF_RETRY_LIMIT) begin
        apb(1'b0, R_REF_SCRATCH, 32'h0, data, error);
        if (data !== 32'h0) fail("REF_SCRATCH not zero after the clk_ref reset");
        if (count == 0)
          $display(
              "first ref-window read after the clk_ref reset: %0s after %0d wait states",
              error ? "PSLVERR" : "OKAY",
              last_waits
          );
        count = count + 1;
      end
      if (error !== 1'b0) fail("ref-window reads still fail after the clk_ref reset");
      if (ref_reset_edges < RESET_REF_CYCLES + 1) fail("clk_ref reset window shorter than the pin");
      read_ok(R_FAULT_STATUS_HI, data);
      if (data !== 32'h0) fail("FAULT_STATUS_HI not cleared by the clk_ref reset");
      if ({irq, nmi, reset_req, safe_state} !== 4'h0)
        fail("reaction outputs set after the clk_ref reset");
      if (tb_status[0] !== 1'b0) fail("output left the primary at the clk_ref reset");
      write_ok(R_REF_SCRATCH, SCRATCH_KEPT);

      // clk_sys reset alone, in mid-traffic
      read_ok(R_FAULT_STATUS_LO, data);
      if (data !== 32'h0 || irq !== 1'b0) begin
        $display("FAULT_STATUS_LO %h before the clk_sys reset", data);
        fail("irq or a fault status bit set before the clk_sys reset");
      end
      sys_reset_edges = 0;
      start_traffic;
      fork
        sys_reset_traffic;
        begin
          repeat (40) @(posedge clk_sys);
          #0.9;
          rst_sys_n = 1'b0;
          repeat (RESET_REF_CYCLES) @(posedge clk_ref);
          #1;
          if (irq !== 1'b1) fail("fault 2 did not raise irq during the clk_sys reset");
          traffic_on = 1'b0;
          @(negedge clk_sys);
          rst_sys_n = 1'b1;
        end
      join
      $display("clk_sys reset: %0d reads met it, the longest held for %0d wait states",
               reads_in_reset, held_waits);
      if (reads_in_reset == 0 || held_waits == 0)
        fail("no transfer was held over the clk_sys reset");
      if (sys_reset_edges < 2 * RESET_REF_CYCLES) fail("clk_sys reset window shorter than the pin");

      // clk_sys reset alone, setup phase in the first cycle after it
      unlock;
      write_ok(R_SYS_IRQ_EN, SYS_IRQ_EN_TEST);
      repeat (20) @(posedge clk_sys);
      #0.9;
      rst_sys_n = 1'b0;
      repeat (RESET_REF_CYCLES) @(posedge clk_ref);
      @(negedge clk_sys);
      rst_sys_n = 1'b1;
      @(posedge clk_sys);
      apb(1'b0, R_SYS_IRQ_EN, 32'h0, data, error);
      if (error !== 1'b0 || last_waits != 0)
        fail("first-cycle read after the clk_sys reset waited or failed");
      if (data !== SYS_IRQ_EN_RESET)
        fail("SYS_IRQ_EN not at its reset value after the clk_sys reset");
      read_ok(R_REF_SCRATCH, data);
      if (data !== SCRATCH_KEPT) fail("REF_SCRATCH not kept across the second clk_sys reset");
      read_ok(R_FAULT_STATUS_LO, data);
      if (data[2] !== 1'b1) fail("fault 2 not set by the clk_sys reset");

      // the output runs again on the primary
      wait_valid;
      repeat (16) @(posedge clk_sys);
      count = rate_cycles;
      repeat (RATE_CYCLES) @(posedge clk_sys);
      if (rate_cycles - count < RATE_CYCLES)
        fail("too few cycles with the rate checked after the resets");
      $display("rate checked over %0d cycles in all", rate_cycles);
    end
  endtask

  initial begin
    $timeformat(-9, 1, " ns", 0);
    if (!$value$plusargs("build=%s", build_name)) build_name = "";
    has_net = build_name == "default";
    if (build_name == "default") build_value = BUILD_DEFAULT;
    else if (build_name == "minimal") build_value = BUILD_MINIMAL;
    else begin
      $display("TEST FAILED: no +build=default or +build=minimal given");
      $finish;
    end
    if ($test$plusargs("resets"))
      $display(
          "gate-level test: each domain reset alone in mid-traffic, first accesses after them"
      );
    else
      $display(
          "gate-level test: reset, unlock, commit, timebase, fault_in reaction, network input"
      );

    // All three domains in reset for five clk_ref cycles
    #80;
    check_known("in reset");
    #20.3;
    rst_ref_n = 1'b1;
    #3.1;
    rst_sys_n = 1'b1;
    #1.7;
    rst_net_n = 1'b1;
    repeat (3) @(posedge clk_ref);
    repeat (3) @(posedge clk_sys);
    #0.5;
    check_known("after reset");

    // ID reads its value in the first transfers, BUILD that of the netlist's build
    read_ok(R_ID, data);
    if (data !== ID_VALUE) fail("ID does not read its value");
    read_ok(R_BUILD, data);
    if (data !== build_value) begin
      $display("BUILD reads %h, the %0s build has %h", data, build_name, build_value);
      fail("BUILD does not read the value of the build");
    end

    // Wait for the primary load
    wait_valid;
    repeat (16) @(posedge clk_sys);
    rate_check = 1'b1;
    net_expect(R_NET_STATUS, NET_STATUS_OFF, "NET_STATUS not off with net_valid after reset");
    net_expect(R_NET_CTRL, NET_CTRL_RESET, "NET_CTRL does not read its reset value");

    // Unlock, enable fault 32 with reset_req and the vote, commit
    unlock;
    write_ok(R_FAULT_CFG_32, FAULT_CFG_RESET_REQ);
    write_ok(R_NET_CTRL, NET_CTRL_ENABLE);
    write_ok(R_CTRL, 32'h1);
    count = 0;
    data  = STATUS_PENDING;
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
    commit_ref_cycle = ref_cycles;
    net_expect(R_NET_CTRL + ACTIVE_OFS, NET_CTRL_ENABLE,
               "active NET_CTRL does not hold the commit");
    net_expect(R_NET_STATUS, NET_STATUS_QUALIFY,
               "network source not in qualify after the commit");

    if ($test$plusargs("resets")) resets_scenario;
    else begin
      fault_scenario;
      net_after_evaluation;
    end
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
