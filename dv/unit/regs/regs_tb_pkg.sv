// APB agent, check counting and the expected register map of the register testbench
package regs_tb_pkg;
  import wtb_pkg::*;

  int unsigned checks = 0;
  int unsigned failures = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      failures++;
      $display("CHECK FAILED at %0t: %s", $time, what);
    end
  endfunction

  // One finished transfer
  typedef struct {
    logic [31:0] rdata;
    logic        err;
    int unsigned waits;
  } apb_result_t;

  // Drives on the falling edge and looks at PREADY after the inputs have settled, so the
  // value seen is the one the completer samples on the next rising edge.
  class apb_agent;
    virtual tb_apb_port vif;
    int unsigned wait_limit = 4000;
    int unsigned idle_max = 0;
    bit keep_selected = 1'b0;
    int unsigned transfers = 0;

    function new(virtual tb_apb_port vif);
      this.vif = vif;
    endfunction

    task automatic reset_pins();
      vif.psel    = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite  = 1'b0;
      vif.paddr   = '0;
      vif.pwdata  = '0;
      vif.pstrb   = '0;
      vif.pprot   = 3'b001;
    endtask

    task automatic idle(int unsigned cycles);
      repeat (cycles) begin
        @(negedge vif.clk);
        vif.psel    = 1'b0;
        vif.penable = 1'b0;
      end
    endtask

    task automatic transfer(input bit write, input reg_addr_t addr, input logic [31:0] wdata,
                            input logic [3:0] strb, input logic [2:0] prot,
                            output apb_result_t result);
      int unsigned gap;
      gap = (idle_max == 0) ? 0 : $urandom_range(idle_max);
      if (!keep_selected || gap != 0) idle(gap);

      // setup phase
      @(negedge vif.clk);
      vif.psel    = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite  = write;
      vif.paddr   = addr;
      vif.pwdata  = write ? wdata : $urandom();
      vif.pstrb   = write ? strb : 4'h0;
      vif.pprot   = prot;

      // access phase until PREADY
      @(negedge vif.clk);
      vif.penable  = 1'b1;
      result.waits = 0;
      #1ps;
      while (vif.pready !== 1'b1) begin
        check(vif.pslverr !== 1'b1, "PSLVERR without PREADY");
        result.waits++;
        if (result.waits > wait_limit) begin
          $display("TEST FAILED: PREADY never came for 0x%03h", addr);
          $fatal(1);
        end
        @(negedge vif.clk);
        #1ps;
      end
      result.rdata = vif.prdata;
      result.err   = vif.pslverr;
      transfers++;

      // leave the bus idle unless the next transfer follows at once
      if (!keep_selected) begin
        @(negedge vif.clk);
        vif.psel    = 1'b0;
        vif.penable = 1'b0;
      end
    endtask
  endclass

  // Register kinds of the expected map
  typedef enum int {
    K_RO,
    K_RW,
    K_CMD,
    K_W1C,
    K_LOCK
  } kind_e;

  typedef struct {
    reg_addr_t   addr;
    logic [31:0] reset;
    kind_e       kind;
    logic [31:0] mask;
    bit          protect;
  } reg_entry_t;

  // Field layout of the configuration words, written from the register notes
  localparam int unsigned CFG_WORDS = 128;
  localparam int unsigned FRESH_WORD0 = 32;
  localparam int unsigned FAULT_WORD0 = 64;

  typedef logic [31:0] words_t[CFG_WORDS];

  // Cleared by a testbench of the build without the self-test, whose control word is not stored
  bit selftest_built = 1'b1;
  localparam int unsigned SELFTEST_WORD = 22;

  // Likewise for the build without the network input and its five words
  bit net_built = 1'b1;
  localparam int unsigned NET_WORD0 = 23;
  localparam int unsigned NET_WORDS = 5;

  function automatic bit is_net_word(int unsigned i);
    return i >= NET_WORD0 && i < NET_WORD0 + NET_WORDS;
  endfunction

  function automatic words_t cfg_words(cfg_t c);
    words_t w;
    foreach (w[i]) w[i] = '0;
    w[0] = c.pri_inc[31:0];
    w[1] = {24'd0, c.pri_inc[39:32]};
    w[2] = c.sec_inc[31:0];
    w[3] = {24'd0, c.sec_inc[39:32]};
    w[4] = {21'd0, c.slew_rate};
    w[5] = c.det_expect;
    w[6] = {19'd0, 5'(c.det_slow_win), 3'd0, 5'(c.det_fast_win)};
    w[7] = {c.det_fast_off, c.det_fast_on};
    w[8] = {c.det_slow_off, c.det_slow_on};
    w[9] = {c.det_phase_off, c.det_phase_on};
    w[10] = {16'd0, c.det_phase_leak};
    w[11] = {
      8'd0, c.det_phase_m, c.det_phase_n, c.det_slow_m, c.det_slow_n, c.det_fast_m, c.det_fast_n
    };
    w[12] = {27'd0, c.lost_ref_limit};
    w[13] = c.xc_latency;
    w[14] = c.xc_band;
    w[15] = {24'd0, c.xc_m, c.xc_n};
    w[16] = {11'd0, c.servo_kp_shift, c.servo_kp};
    w[17] = {11'd0, c.servo_ki_shift, c.servo_ki};
    w[18] = c.servo_clamp;
    w[19] = {15'd0, c.fo_sel_secondary, c.fo_lockout};
    w[20] = {16'd0, c.grace_slots};
    w[21] = {14'd0, c.err_sev, c.err_period};
    w[22] = {15'd0, c.selftest_en, c.selftest_period};
    w[23] = {c.net_latency, 14'd0, c.net_rearm, c.net_enable};
    w[24] = {c.net_fast_off, c.net_fast_on};
    w[25] = {c.net_slow_off, c.net_slow_on};
    w[26] = {c.net_phase_off, c.net_phase_on};
    w[27] = {16'd0, c.net_phase_leak};
    for (int ch = 0; ch < FRESH_N; ch++) begin
      w[FRESH_WORD0+3*ch] = c.fresh[ch].min_interval;
      w[FRESH_WORD0+3*ch+1] = c.fresh[ch].max_interval;
      w[FRESH_WORD0+3*ch+2] = {
        16'd0,
        c.fresh[ch].crc_limit,
        5'd0,
        c.fresh[ch].seq_check,
        c.fresh[ch].heartbeat,
        c.fresh[ch].enable
      };
    end
    for (int id = 0; id < FAULT_N; id++) begin
      w[FAULT_WORD0+id] = {
        23'd0,
        c.fault[id].cfg_sensitive,
        c.fault[id].react.safe,
        c.fault[id].react.reset,
        c.fault[id].react.failover,
        c.fault[id].react.nmi,
        c.fault[id].react.irq,
        c.fault[id].sev,
        c.fault[id].enable
      };
    end
    if (!selftest_built) w[SELFTEST_WORD] = '0;
    if (!net_built) for (int unsigned i = NET_WORD0; i < NET_WORD0 + NET_WORDS; i++) w[i] = '0;
    return w;
  endfunction

  function automatic logic [31:0] cfg_word_mask(int unsigned i);
    logic [31:0] general[28] = '{
        32'hFFFF_FFFF,
        32'h0000_00FF,
        32'hFFFF_FFFF,
        32'h0000_00FF,
        32'h0000_07FF,
        32'hFFFF_FFFF,
        32'h0000_1F1F,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'h0000_FFFF,
        32'h00FF_FFFF,
        32'h0000_001F,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'h0000_00FF,
        32'h001F_FFFF,
        32'h001F_FFFF,
        32'hFFFF_FFFF,
        32'h0001_FFFF,
        32'h0000_FFFF,
        32'h0003_FFFF,
        32'h0001_FFFF,
        32'hFFFF_0003,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'h0000_FFFF
    };
    if (i < 28) return general[i];
    if (i >= FRESH_WORD0 && i < FRESH_WORD0 + 3 * FRESH_N) begin
      return ((i - FRESH_WORD0) % 3 == 2) ? 32'h0000_FF07 : 32'hFFFF_FFFF;
    end
    if (i >= FAULT_WORD0 && i < FAULT_WORD0 + FAULT_N) return 32'h0000_01FF;
    return '0;
  endfunction

  // Bits a shadow write keeps
  function automatic logic [31:0] cfg_word_stored_mask(int unsigned i);
    if (!selftest_built && i == SELFTEST_WORD) return '0;
    if (!net_built && is_net_word(i)) return '0;
    return cfg_word_mask(i);
  endfunction

endpackage
