// Cycle model of the fault unit for the unit testbench
package fault_model_pkg;
  import wtb_pkg::*;

  // Inputs as sampled on one clk_ref edge
  typedef struct {
    fault_vec_t ref_faults;
    fault_vec_t sys_faults;
    logic [FAULT_EXT_N-1:0] fault_in;
    fault_cfg_t fault_cfg[FAULT_N];
    int unsigned err_period;
    int unsigned err_sev;
    logic [NS_W-1:0] time_ns;
    fault_vec_t fault_clear;
    bit log_retire;
  } fault_in_t;

  typedef struct {
    fault_vec_t vec;
    logic [NS_W-1:0] time_ns;
    int unsigned seq;
  } log_entry_t;

  class fault_model;
    // The same two-flop delay as the pin synchronizer
    logic [FAULT_EXT_N-1:0] pin_meta;
    logic [FAULT_EXT_N-1:0] pin_sync;

    bit was_armed[FAULT_N];
    bit live[FAULT_N];
    bit confirmed[FAULT_N];
    bit sticky[FAULT_N];
    bit sensitive;
    bit irq;
    bit nmi;
    bit reset_req;
    bit safe_state;
    bit failover_req;
    bit failover_req_other;
    int unsigned err_cycles;
    bit error_out;
    log_entry_t entries[$];
    int unsigned next_seq;
    int unsigned overflow;

    // Count of log entries written and dropped, for the tests
    int unsigned written;
    int unsigned dropped;

    function new();
      reset();
    endfunction

    function void reset();
      pin_meta = '0;
      pin_sync = '0;
      foreach (was_armed[i]) begin
        was_armed[i] = 0;
        live[i] = 0;
        confirmed[i] = 0;
        sticky[i] = 0;
      end
      sensitive = 0;
      irq = 0;
      nmi = 0;
      reset_req = 0;
      safe_state = 0;
      failover_req = 0;
      failover_req_other = 0;
      err_cycles = 0;
      error_out = 0;
      entries.delete();
      next_seq = 0;
      overflow = 0;
    endfunction

    // Which bits come from which source
    static function bit from_pin(int unsigned i);
      return i >= FAULT_N - FAULT_EXT_N;
    endfunction

    static function bit from_sys(int unsigned i);
      return SYS_FAULT_MASK[i];
    endfunction

    function fault_vec_t level_vec(const ref fault_in_t in);
      fault_vec_t v;
      for (int unsigned i = 0; i < FAULT_N; i++) begin
        if (from_pin(i)) v[i] = pin_sync[i-(FAULT_N-FAULT_EXT_N)];
        else if (i == F_REG_INTEGRITY) v[i] = in.sys_faults[i] | in.ref_faults[i];
        else if (from_sys(i)) v[i] = in.sys_faults[i];
        else v[i] = in.ref_faults[i];
      end
      return v;
    endfunction

    // One clk_ref edge
    function void step(const ref fault_in_t in);
      fault_vec_t levels;
      fault_vec_t old_confirm;
      bit rise[FAULT_N];
      bit armed_now[FAULT_N];
      bit severe;

      levels = level_vec(in);
      old_confirm = confirm_vec();

      // Log of the cycle whose confirmations are reported now
      if (in.log_retire && entries.size() > 0) void'(entries.pop_front());
      if (old_confirm != '0) begin
        if (entries.size() < LOG_DEPTH) begin
          entries.push_back('{vec: old_confirm, time_ns: in.time_ns, seq: next_seq});
          next_seq = (next_seq + 1) % 256;
          written++;
        end else begin
          if (overflow < 255) overflow++;
          dropped++;
        end
      end

      // Confirmations and status
      sensitive = 0;
      for (int unsigned i = 0; i < FAULT_N; i++) begin
        armed_now[i] = levels[i] && in.fault_cfg[i].enable;
        rise[i] = armed_now[i] && !was_armed[i];
        if (rise[i]) begin
          sticky[i] = 1;
        end else if (in.fault_clear[i] && !levels[i] && !confirmed[i]) begin
          sticky[i] = 0;
        end
        if (rise[i] && in.fault_cfg[i].cfg_sensitive) sensitive = 1;
      end

      // Reactions
      irq = 0;
      nmi = 0;
      reset_req = 0;
      failover_req = 0;
      failover_req_other = 0;
      severe = 0;
      for (int unsigned i = 0; i < FAULT_N; i++) begin
        if (sticky[i] && in.fault_cfg[i].react.irq) irq = 1;
        if (sticky[i] && in.fault_cfg[i].react.nmi) nmi = 1;
        if (sticky[i] && in.fault_cfg[i].react.reset) reset_req = 1;
        if (sticky[i] && in.fault_cfg[i].react.safe) safe_state = 1;
        if (armed_now[i] && in.fault_cfg[i].react.failover) begin
          failover_req = 1;
          if (i != F_XC_BAND) failover_req_other = 1;
        end
        if (sticky[i] && in.fault_cfg[i].sev >= in.err_sev) severe = 1;
      end

      // Error pin
      if (severe || in.err_period == 0) begin
        err_cycles = 0;
      end else begin
        err_cycles++;
        if (err_cycles >= in.err_period) begin
          error_out  = !error_out;
          err_cycles = 0;
        end
      end

      for (int unsigned i = 0; i < FAULT_N; i++) begin
        was_armed[i] = armed_now[i];
        live[i] = levels[i];
        confirmed[i] = rise[i];
      end
      pin_sync = pin_meta;
      pin_meta = in.fault_in;
    endfunction

    function fault_vec_t confirm_vec();
      fault_vec_t v;
      foreach (confirmed[i]) v[i] = confirmed[i];
      return v;
    endfunction

    function fault_vec_t status_vec();
      fault_vec_t v;
      foreach (sticky[i]) v[i] = sticky[i];
      return v;
    endfunction

    function fault_vec_t live_vec();
      fault_vec_t v;
      foreach (live[i]) v[i] = live[i];
      return v;
    endfunction

    function react_t react();
      react_t r;
      r.irq = irq;
      r.nmi = nmi;
      r.failover = failover_req;
      r.reset = reset_req;
      r.safe = safe_state;
      return r;
    endfunction

    // Log as read through the index, zero past the last entry
    function log_entry_t read(int unsigned index);
      log_entry_t e;
      if (index < entries.size()) return entries[index];
      e.vec = '0;
      e.time_ns = '0;
      e.seq = 0;
      return e;
    endfunction
  endclass

endpackage
