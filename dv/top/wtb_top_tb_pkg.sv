// Classes of the top-level testbench
package wtb_top_tb_pkg;
  // The driver samples 0.05 ns after an edge, so the package sets its own unit and does not
  // take the simulator's default, which can round that delay to zero.
  timeunit 1ns; timeprecision 1ps;

  import wtb_model_pkg::*;
  import wtb_top_cov_pkg::*;

  class apb_txn;
    logic [11:0] address;
    bit          write;
    logic [31:0] wdata;
    logic [3:0]  strobe;
    logic [2:0]  prot;
    logic [31:0] rdata;
    bit          error;
    int          waits;
    realtime     end_time;

    function string describe();
      return $sformatf("%s 0x%03h wdata=%h strb=%h prot=%0d -> rdata=%h err=%0d waits=%0d",
                       write ? "write" : "read", address, wdata, strobe, prot, rdata, error, waits);
    endfunction
  endclass

  // Drives one transfer at a time with a random idle gap in front of it
  class apb_driver;
    virtual wtb_apb_vif vif;
    int unsigned        max_gap;
    int unsigned        rng;

    function new(virtual wtb_apb_vif bus, int unsigned seed);
      vif = bus;
      max_gap = 3;
      rng = seed | 1;
    endfunction

    function int unsigned next_random();
      rng ^= rng << 13;
      rng ^= rng >> 17;
      rng ^= rng << 5;
      return rng;
    endfunction

    task idle();
      vif.psel    <= 1'b0;
      vif.penable <= 1'b0;
      vif.pwrite  <= 1'b0;
      vif.paddr   <= '0;
      vif.pwdata  <= '0;
      vif.pstrb   <= '0;
      vif.pprot   <= 3'b001;
    endtask

    // Inputs change at the falling edge and outputs are sampled just after it, so both
    // are stable at the rising edge that completes the transfer.
    task run(apb_txn t, bit no_gap = 1'b0);
      int gap;
      gap = no_gap ? 0 : int'(next_random() % (max_gap + 1));
      repeat (gap) @(negedge vif.clk);
      @(negedge vif.clk);
      vif.psel    <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite  <= t.write;
      vif.paddr   <= t.address;
      vif.pwdata  <= t.write ? t.wdata : 32'(next_random());
      vif.pstrb   <= t.write ? t.strobe : 4'h0;
      vif.pprot   <= t.prot;
      @(negedge vif.clk);
      vif.penable <= 1'b1;
      t.waits = 0;
      forever begin
        #0.05;
        if (vif.pready === 1'b1) break;
        @(negedge vif.clk);
        t.waits++;
      end
      t.rdata = vif.prdata;
      t.error = vif.pslverr;
      @(posedge vif.clk);
      t.end_time = $realtime;
      #0.05;
      idle();
    endtask
  endclass

  // Compares every completed transfer with the model
  class scoreboard;
    wtb_model model;
    int       checks;
    int       errors;
    int       unknown_outcomes;
    bit       quiet;
    top_coverage cov;

    function new(wtb_model m);
      model = m;
    endfunction

    function void check(apb_txn t);
      apb_expect_t expected;
      if (cov != null) cov.before_transfer(t.address, t.write, t.wdata, t.strobe, t.prot, t.error, t.waits);
      expected = model.transfer(t.address, t.write, t.wdata, t.strobe, t.prot);
      if (cov != null) begin
        cov.after_transfer(t.address, t.write, t.wdata, t.rdata, t.prot, t.error, t.waits);
        if (t.write) cov.fault_status_write(t.address, t.wdata, t.error);
      end
      if (expected.error_known) begin
        checks++;
        if (t.error !== expected.error) begin
          errors++;
          $display("ASSERTION FAILED: PSLVERR %0d, expected %0d: %s", t.error, expected.error,
                 t.describe());
        end
      end else begin
        unknown_outcomes++;
      end
      if (!t.write && expected.care != 32'h0 && (!t.error || expected.error_known)) begin
        checks++;
        if (((t.rdata ^ expected.data) & expected.care) != 32'h0) begin
          errors++;
          $display("ASSERTION FAILED: read 0x%03h = %h, expected %h (mask %h)", t.address, t.rdata,
                 expected.data, expected.care);
        end
      end
    endfunction
  endclass

  // APB agent: driver plus the scoreboard hook of its monitor
  class apb_agent;
    apb_driver driver;
    scoreboard board;
    int        transfers;

    function new(virtual wtb_apb_vif bus, wtb_model m, int unsigned seed);
      driver = new(bus, seed);
      board = new(m);
    endfunction

    task access(input logic [11:0] address, input bit write, input logic [31:0] wdata,
                output logic [31:0] rdata, output bit error, input logic [3:0] strobe = 4'hF,
                input logic [2:0] prot = 3'b001, input bit no_gap = 1'b0);
      apb_txn t;
      t = new();
      t.address = address;
      t.write = write;
      t.wdata = wdata;
      t.strobe = strobe;
      t.prot = prot;
      driver.run(t, no_gap);
      transfers++;
      board.check(t);
      rdata = t.rdata;
      error = t.error;
    endtask

    task write(logic [11:0] address, logic [31:0] wdata, logic [3:0] strobe = 4'hF,
               logic [2:0] prot = 3'b001);
      logic [31:0] rdata;
      bit error;
      access(address, 1'b1, wdata, rdata, error, strobe, prot);
    endtask

    task write_err(input logic [11:0] address, input logic [31:0] wdata, output bit error);
      logic [31:0] rdata;
      access(address, 1'b1, wdata, rdata, error);
    endtask

    task read(input logic [11:0] address, output logic [31:0] rdata);
      bit error;
      access(address, 1'b0, 32'h0, rdata, error);
    endtask

    task unlock();
      write(A_LOCK, UNLOCK_KEY1);
      write(A_LOCK, UNLOCK_KEY2);
    endtask
  endclass

  // Per-slot clk_sys counts for the detector model
  class slot_counter;
    longint sys_edges;
    longint edges_at_boundary;
    bit     have_boundary;
    int     slot_number;
    int     measured[$];

    function void reset();
      have_boundary = 1'b0;
      slot_number = 0;
      measured.delete();
    endfunction
  endclass

endpackage
