// Top-level tests of the output time model

// PRI_INC 3% above the reset value (2.8611 ns)
localparam logic [39:0] CLAMP_PRI_INC = 40'h02_DC71_C71C;

// clk_sys 3% fast on the secondary with an increment that reaches the clamp before the next tick
task automatic test_interp_clamp();
  bit error;
  int latency;
  int clamp_loads_before;
  longint clamped_before;
  longint done_tick;
  logic [31:0] data;
  cfg_write_t writes[$];
  agent.unlock();
  failover_setup(4, 32'h0180);
  dut.u_chk.pri_inc = model.pri_inc();
  u_osc_sys.set_ppm(30000.0);
  measure_failover(4, latency);
  check(latency >= 0 && latency <= 32, $sformatf("failover %0d cycles after irq", latency));
  check(tb_status[0] === 1'b1, "output on the secondary after the failover");

  // Seven cycles of this increment pass 20 ns, so every tick that clk_sys observes eight cycles
  // after the one before is held at its clamp for a cycle.
  wait_tick_phase(300);
  writes.push_back(cw(A_PRI_INC_LO, CLAMP_PRI_INC[31:0]));
  writes.push_back(cw(A_PRI_INC_HI, 32'(CLAMP_PRI_INC[39:32])));
  commit(writes, error);
  check(!error, "PRI_INC commit accepted");
  wait_commit_done(2, done_tick);
  dut.u_chk.pri_inc = model.pri_inc();
  clamp_loads_before = tsb.interp.clamp_loads;
  clamped_before = tsb.interp.clamped_cycles;
  for (int i = 0; i < 3; i++) begin
    wait_slots(1);
    check(!tb_status[2], "no guard hold while clamped");
  end
  $display("interp clamp: %0d clamped cycles, %0d loads at the held clamp value, %0d exact cycles on the secondary",
           tsb.interp.clamped_cycles - clamped_before, tsb.interp.clamp_loads - clamp_loads_before,
           tsb.interp.exact_cycles);
  check(tsb.interp.clamp_loads - clamp_loads_before >= 100,
        "the interpolator held at its clamp and loaded that value at the next tick");
  rd(A_FAULT_STATUS_LO, data);
  check(!data[12], "monotonic guard fault not raised");
  u_osc_sys.set_ppm(0.0);
endtask
