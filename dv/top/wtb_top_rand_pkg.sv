// Constrained-random transactions of the top-level testbench
package wtb_top_rand_pkg;
  timeunit 1ns; timeprecision 1ps;

  import wtb_model_pkg::*;

  // Configuration set
  //
  // A set is either nominal (safe for the clocks in force), valid with every field near an end
  // of its range, invalid by one chosen commit rule, or valid but too tight for the clocks in
  // force, so that a configuration-sensitive fault confirms within its grace period.
  typedef enum {
    SET_NOMINAL,
    SET_EDGE,
    SET_INVALID,
    SET_SENSITIVE
  } cfg_kind_e;

  typedef enum {
    CAUSE_BAND,
    CAUSE_SLOW
  } cfg_cause_e;

  typedef struct {
    logic [11:0] address;
    logic [31:0] value;
  } set_word_t;

  class wtb_cfg_set;
    rand cfg_kind_e      kind;
    rand commit_status_e rule;
    rand cfg_cause_e     cause;

    rand bit [39:0] pri_inc;
    rand bit [39:0] sec_inc;
    rand bit [10:0] slew_rate;
    rand bit [31:0] det_expect;
    rand bit [4:0]  fast_window;
    rand bit [4:0]  slow_window;
    rand bit [15:0] fast_on, fast_off;
    rand bit [15:0] slow_on, slow_off;
    rand bit [15:0] phase_on, phase_off;
    rand bit [15:0] phase_leak;
    rand bit [3:0]  fast_n, fast_m, slow_n, slow_m, phase_n, phase_m;
    rand bit [4:0]  lost_ref;
    rand bit [31:0] xc_band;
    rand bit [3:0]  band_n, band_m;
    rand bit [31:0] clamp;
    rand bit [15:0] lockout;
    rand bit [15:0] grace;
    rand bit [15:0] err_period;
    rand bit [1:0]  err_sev;
    rand bit [2:0]  fresh_channel;
    rand bit [31:0] fresh_min, fresh_max;
    rand bit [7:0]  crc_limit;

    // rule results, tied to the fields by the constraints below
    rand bit inc_ok, window_ok, thresh_ok, nofm_ok, slew_ok, lost_ok, fresh_ok, servo_ok;

    // State of the bench at randomization: whether the freshness rule is checked, and the
    // magnitude of the slow window value the model expects at the next evaluations
    bit fresh_checked = 1'b1;
    int slow_level = 0;

    constraint rule_results_c {
      inc_ok == (pri_inc inside {[40'h02_B000_0000 : 40'h02_E000_0000]} &&
                 sec_inc inside {[40'h13_0000_0000 : 40'h15_0000_0000]});
      window_ok == (fast_window inside {[10 : 16]} && slow_window inside {[10 : 16]} &&
                    det_expect inside {[32'h1770_0000 : 32'h2328_0000]});
      thresh_ok == (fast_on != 0 && fast_off < fast_on && slow_on != 0 && slow_off < slow_on &&
                    phase_on != 0 && phase_off < phase_on && xc_band != 0 && lockout != 0 &&
                    grace != 0 && err_period >= 2);
      nofm_ok == (fast_n != 0 && fast_n <= fast_m && fast_m <= 8 && slow_n != 0 && slow_n <= slow_m &&
                  slow_m <= 8 && phase_n != 0 && phase_n <= phase_m && phase_m <= 8 && band_n != 0 &&
                  band_n <= band_m && band_m <= 8);
      slew_ok == (slew_rate inside {[1 : 1048]});
      lost_ok == (lost_ref inside {[10 : 24]});
      fresh_ok == (fresh_min < fresh_max && crc_limit != 0);
      servo_ok == (clamp inside {[1 : 85_899_345]});
    }

    // An invalid set breaks its rule and passes every rule before it. Later rules are free. The
    // freshness words are written only for that rule, and the shadow keeps their reset values
    // otherwise.
    constraint invalid_c {
      if (kind == SET_INVALID) {
        rule inside {CS_BAD_INC, CS_BAD_WINDOW, CS_BAD_THRESH, CS_BAD_NOFM, CS_BAD_SLEW, CS_BAD_LOST,
                     CS_BAD_FRESH, CS_BAD_SERVO};
        !fresh_checked -> rule != CS_BAD_FRESH;
        (rule == CS_BAD_INC) -> !inc_ok;
        (rule == CS_BAD_WINDOW) -> inc_ok && !window_ok;
        (rule == CS_BAD_THRESH) -> inc_ok && window_ok && !thresh_ok;
        (rule == CS_BAD_NOFM) -> inc_ok && window_ok && thresh_ok && !nofm_ok;
        (rule == CS_BAD_SLEW) -> inc_ok && window_ok && thresh_ok && nofm_ok && !slew_ok;
        (rule == CS_BAD_LOST) -> inc_ok && window_ok && thresh_ok && nofm_ok && slew_ok && !lost_ok;
        (rule == CS_BAD_FRESH) -> inc_ok && window_ok && thresh_ok && nofm_ok && slew_ok && lost_ok && !fresh_ok;
        (rule == CS_BAD_SERVO) -> inc_ok && window_ok && thresh_ok && nofm_ok && slew_ok && lost_ok && !servo_ok;
      } else {
        rule == CS_OK;
        inc_ok && window_ok && thresh_ok && nofm_ok && slew_ok && lost_ok && servo_ok;
      }
    }

    // Invalid values stay close to the range they leave
    constraint invalid_near_c {
      pri_inc inside {[40'h02_A000_0000 : 40'h02_F000_0000]};
      sec_inc inside {[40'h12_0000_0000 : 40'h16_0000_0000]};
      det_expect inside {[32'h1000_0000 : 32'h3000_0000]};
      clamp <= 32'd100_000_000;
    }

    // Every field at or next to an end of its range, or anywhere in it
    constraint edge_c {
      if (kind == SET_EDGE) {
        pri_inc dist {40'h02_B000_0000 :/ 1, 40'h02_E000_0000 :/ 1, [40'h02_B000_0001 : 40'h02_DFFF_FFFF] :/ 1};
        sec_inc dist {40'h13_0000_0000 :/ 1, 40'h15_0000_0000 :/ 1, [40'h13_0000_0001 : 40'h14_FFFF_FFFF] :/ 1};
        slew_rate dist {1 :/ 1, 1048 :/ 1, [2 : 1047] :/ 1};
        det_expect dist {32'h1770_0000 :/ 1, 32'h2328_0000 :/ 1, [32'h1770_0001 : 32'h2327_FFFF] :/ 1};
        fast_window dist {10 :/ 1, 16 :/ 1, [11 : 15] :/ 1};
        slow_window dist {10 :/ 1, 16 :/ 1, [11 : 15] :/ 1};
        fast_on dist {1 :/ 1, 16'hFFFF :/ 1, [2 : 16'hFFFE] :/ 1};
        slow_on dist {1 :/ 1, 16'hFFFF :/ 1, [2 : 16'hFFFE] :/ 1};
        phase_on dist {1 :/ 1, 16'hFFFF :/ 1, [2 : 16'hFFFE] :/ 1};
        fast_off dist {0 :/ 1, fast_on - 1 :/ 2};
        slow_off dist {0 :/ 1, slow_on - 1 :/ 2};
        phase_off dist {0 :/ 1, phase_on - 1 :/ 2};
        fast_m dist {1 :/ 1, 8 :/ 2};
        slow_m dist {1 :/ 1, 8 :/ 2};
        phase_m dist {1 :/ 1, 8 :/ 2};
        band_m dist {1 :/ 1, 8 :/ 2};
        fast_n dist {1 :/ 1, fast_m :/ 1};
        slow_n dist {1 :/ 1, slow_m :/ 1};
        phase_n dist {1 :/ 1, phase_m :/ 1};
        band_n dist {1 :/ 1, band_m :/ 1};
        lost_ref dist {10 :/ 1, 24 :/ 1, [11 : 23] :/ 1};
        xc_band dist {1 :/ 1, 32'hFFFF_FFFF :/ 1, [2 : 32'hFFFF_FFFE] :/ 1};
        clamp dist {1 :/ 1, 85_899_345 :/ 1, [2 : 85_899_344] :/ 1};
        lockout dist {1 :/ 1, 16'hFFFF :/ 1};
        grace dist {1 :/ 1, 16'hFFFF :/ 1};
        err_period dist {2 :/ 1, 16'hFFFF :/ 1, [3 : 16'hFFFE] :/ 1};
      }
    }

    // Nominal and sensitive sets keep the timebase running as after reset: the increments, slew,
    // lost limit and servo stay at their reset values, and the detector expects the nominal count
    // within 20 ppm. At the largest offset a slot deviates by 0.8 counts, so a window of 2^W
    // ticks sees about 2^(W-10) counts and the leak of at least 1.5 counts keeps the phase sum
    // at zero. Every ON is at least twice the window value plus 20, and every OFF lies above it.
    constraint nominal_c {
      if (kind inside {SET_NOMINAL, SET_SENSITIVE}) {
        pri_inc == PRI_INC_RESET;
        sec_inc == SEC_INC_RESET;
        slew_rate == 11'h418;
        lost_ref == 16;
        clamp == 32'h0106_24DD;
        det_expect inside {[32'h1CCC_CCCD - 9664 : 32'h1CCC_CCCD + 9664]};
        fast_window inside {[10 : 13]};
        slow_window inside {[14 : 16]};
        fast_on inside {[(1 << (fast_window - 9)) + 20 : 400]};
        fast_off inside {[(1 << (fast_window - 10)) + 8 : fast_on - 1]};
        phase_on inside {[64 : 1000]};
        phase_off inside {[8 : phase_on - 1]};
        phase_leak inside {[16'h0180 : 16'h0400]};
        fast_m inside {[1 : 8]};
        slow_m inside {[1 : 8]};
        phase_m inside {[1 : 8]};
        band_m inside {[1 : 8]};
        lockout inside {[1 : 64]};
        err_period inside {[2 : 16'hFFFF]};
        fresh_min == 0;
        fresh_max == 32'hFFFF_FFFF;
        crc_limit == 4;
      }
      if (kind == SET_NOMINAL) {
        slow_on inside {[(1 << (slow_window - 9)) + 20 : 600]};
        slow_off inside {[(1 << (slow_window - 10)) + 8 : slow_on - 1]};
        xc_band inside {[32'h0032_0000 : 32'h03E8_0000]};
        grace inside {[1 : 4]};
      }
    }

    // Too tight for the clocks in force: a band below 1 ps, which nearly every pair leaves, or a
    // slow check that goes over at its first evaluation under the new set. That evaluation comes
    // one slot after the load, so the grace period covers it only from two slots on.
    constraint sensitive_c {
      if (kind == SET_SENSITIVE) {
        slow_level < 12 -> cause == CAUSE_BAND;
        if (cause == CAUSE_BAND) {
          xc_band inside {[1 : 32'h40]};
          slow_on inside {[(1 << (slow_window - 9)) + 20 : 600]};
          slow_off inside {[(1 << (slow_window - 10)) + 8 : slow_on - 1]};
          grace inside {[1 : 4]};
        } else {
          slow_window == 16;
          slow_on inside {[1 : slow_level - 6]};
          slow_off < slow_on;
          slow_n == 1;
          slow_m == 1;
          xc_band inside {[32'h0032_0000 : 32'h03E8_0000]};
          grace inside {[2 : 4]};
        }
      }
    }

    function void pack(ref set_word_t writes[$]);
      writes.delete();
      writes.push_back('{A_PRI_INC_LO, pri_inc[31:0]});
      writes.push_back('{A_PRI_INC_HI, 32'(pri_inc[39:32])});
      writes.push_back('{A_SEC_INC_LO, sec_inc[31:0]});
      writes.push_back('{A_SEC_INC_HI, 32'(sec_inc[39:32])});
      writes.push_back('{A_SLEW_RATE, 32'(slew_rate)});
      writes.push_back('{A_DET_EXPECT, det_expect});
      writes.push_back('{A_DET_WIN, 32'({slow_window, 3'b000, fast_window})});
      writes.push_back('{A_DET_FAST_THR, {fast_off, fast_on}});
      writes.push_back('{A_DET_SLOW_THR, {slow_off, slow_on}});
      writes.push_back('{A_DET_PHASE_THR, {phase_off, phase_on}});
      writes.push_back('{A_DET_PHASE_LEAK, 32'(phase_leak)});
      writes.push_back('{A_DET_NOFM, 32'({phase_m, phase_n, slow_m, slow_n, fast_m, fast_n})});
      writes.push_back('{A_LOST_REF, 32'(lost_ref)});
      writes.push_back('{A_XC_BAND, xc_band});
      writes.push_back('{A_XC_NOFM, 32'({band_m, band_n})});
      writes.push_back('{A_SERVO_CLAMP, clamp});
      writes.push_back('{A_FO_CTRL, 32'(lockout)});
      writes.push_back('{A_GRACE, 32'(grace)});
      writes.push_back('{A_ERR_OUT, 32'({err_sev, err_period})});
      if (kind == SET_INVALID && rule == CS_BAD_FRESH) begin
        writes.push_back('{A_FRESH + 12'(12 * fresh_channel), fresh_min});
        writes.push_back('{A_FRESH + 12'(12 * fresh_channel) + 12'd4, fresh_max});
        writes.push_back('{A_FRESH + 12'(12 * fresh_channel) + 12'd8, {16'h0, crc_limit, 8'h01}});
      end
    endfunction

    function string describe();
      return $sformatf("%s rule %s cause %s: inc %h/%h slew %0d expect %h win %0d/%0d fast %0d/%0d slow %0d/%0d phase %0d/%0d leak %h nofm %0d/%0d %0d/%0d %0d/%0d lost %0d band %h %0d/%0d clamp %0d lockout %0d grace %0d err %0d",
                       kind.name(), rule.name(), cause.name(), pri_inc, sec_inc, slew_rate, det_expect,
                       fast_window, slow_window, fast_on, fast_off, slow_on, slow_off, phase_on, phase_off,
                       phase_leak, fast_n, fast_m, slow_n, slow_m, phase_n, phase_m, lost_ref, xc_band,
                       band_n, band_m, clamp, lockout, grace, err_period);
    endfunction
  endclass

  // Oscillator scenario, offsets in ppm against nominal
  typedef enum {
    OSC_WITHIN,
    OSC_BEYOND,
    OSC_RAMP,
    OSC_STOP
  } osc_kind_e;

  class wtb_osc_scenario;
    rand osc_kind_e   kind;
    // offsets in units of 0.1 ppm
    rand int          sys_offset;
    rand int          ref_offset;
    rand int          ramp_per_ms;
    rand int unsigned sys_jitter_rms_ps;
    rand int unsigned ref_jitter_bound_ps;
    rand bit          stop_sys;
    rand int unsigned stop_ns;
    // delay before the stop in ps, so the stop falls at a random phase of both clocks
    rand int unsigned stop_phase_ps;

    // Fixed offset between the clocks, in 0.1 ppm, or zero to leave it free
    int fixed_difference = 0;

    constraint offset_c {
      ref_offset inside {[-300 : 300]};
      sys_jitter_rms_ps inside {[0 : 30]};
      ref_jitter_bound_ps inside {[0 : 200]};
      ramp_per_ms == 0 || kind == OSC_RAMP;
      if (fixed_difference != 0) {
        sys_offset - ref_offset == fixed_difference;
      } else if (kind == OSC_BEYOND) {
        sys_offset - ref_offset inside {[3000 : 300000], [-300000 : -3000]};
      } else {
        sys_offset - ref_offset inside {[-1000 : 1000]};
      }
      sys_offset inside {[-310000 : 310000]};
    }

    // A ramp stays within tolerance over 2 ms
    constraint ramp_c {
      if (kind == OSC_RAMP) {
        ramp_per_ms inside {[-200 : 200]};
        ramp_per_ms != 0;
        sys_offset - ref_offset inside {[-500 : 500]};
      }
    }

    constraint stop_c {
      stop_ns inside {[200 : 2000]};
      stop_phase_ps inside {[0 : 19999]};
    }

    function real sys_ppm();
      return real'(sys_offset) / 10.0;
    endfunction

    function real ref_ppm();
      return real'(ref_offset) / 10.0;
    endfunction

    function real ramp_ppm_per_us();
      return real'(ramp_per_ms) / 10.0 / 1000.0;
    endfunction

    function string describe();
      return $sformatf("%s clk_sys %.1f ppm, clk_ref %.1f ppm, ramp %.4f ppm/us, jitter %0d ps rms and %0d ps bound",
                       kind.name(), sys_ppm(), ref_ppm(), ramp_ppm_per_us(), sys_jitter_rms_ps,
                       ref_jitter_bound_ps);
    endfunction
  endclass

  // fault_in injection: a pulse or a level on one input, with its configuration word
  class wtb_fault_injection;
    rand bit [4:0]    input_index;
    rand bit          level;
    rand int unsigned high_ticks;
    rand int unsigned gap_ticks;
    rand bit          enable;
    rand bit [1:0]    severity;
    rand bit          irq, nmi, failover, reset, safe;

    // Inputs whose reaction would disturb the rest of a test can be held off
    bit               allow_failover = 1'b0;
    bit               allow_safe = 1'b0;

    constraint shape_c {
      enable dist {1 :/ 7, 0 :/ 1};
      if (level) high_ticks inside {[100 : 600]};
      else high_ticks inside {[2 : 20]};
      gap_ticks inside {[20 : 300]};
      !allow_failover -> !failover;
      !allow_safe -> !safe;
    }

    function logic [31:0] cfg_word();
      return {23'h0, 1'b0, safe, reset, failover, nmi, irq, severity, enable};
    endfunction
  endclass

  // One slot of APB traffic. The transfers are filled in post_randomize, so a whole burst
  // costs a single call of the solver.
  typedef struct {
    logic [11:0] address;
    bit          write;
    logic [31:0] wdata;
    logic [3:0]  strobe;
    logic [2:0]  prot;
    int          gap;
    bit          unlock;
  } apb_item_t;

  class wtb_apb_burst;
    rand int unsigned count;
    rand int unsigned read_percent;
    rand int unsigned ref_percent;
    rand int unsigned max_gap;
    rand int unsigned error_percent;

    logic [11:0] sys_addresses[$];
    logic [11:0] ref_addresses[$];
    apb_item_t   items[];

    constraint burst_c {
      count inside {[4 : 24]};
      read_percent inside {[40 : 90]};
      ref_percent inside {[0 : 40]};
      max_gap inside {[0 : 12]};
      error_percent inside {[0 : 15]};
    }

    function void post_randomize();
      items = new[count];
      foreach (items[i]) begin
        int roll;
        roll = $urandom_range(0, 99);
        items[i].gap = $urandom_range(0, max_gap);
        items[i].unlock = ($urandom_range(0, 19) == 0);
        items[i].write = (roll >= read_percent);
        items[i].address = ($urandom_range(0, 99) < ref_percent) ?
            ref_addresses[$urandom_range(0, ref_addresses.size() - 1)] :
            sys_addresses[$urandom_range(0, sys_addresses.size() - 1)];
        items[i].wdata = $urandom();
        items[i].strobe = 4'hF;
        items[i].prot = 3'b001;
        if ($urandom_range(0, 99) < error_percent) begin
          if ($urandom_range(0, 1)) items[i].strobe = 4'(1 + $urandom_range(0, 13));
          else items[i].prot = 3'($urandom_range(0, 7)) & 3'b110;
        end
      end
    endfunction
  endclass

  // Step or slew
  typedef enum {
    OP_STEP,
    OP_SLEW,
    OP_NEGATIVE_STEP,
    OP_BAD_SLEW
  } op_kind_e;

  class wtb_time_op;
    rand op_kind_e kind;
    rand longint   amount;

    constraint amount_c {
      kind dist {OP_STEP :/ 4, OP_SLEW :/ 4, OP_NEGATIVE_STEP :/ 1, OP_BAD_SLEW :/ 1};
      if (kind == OP_STEP) amount inside {[0 : 5000]};
      if (kind == OP_SLEW) amount inside {[-3000 : -1], [1 : 3000]};
      if (kind == OP_NEGATIVE_STEP) amount inside {[-5000 : -1]};
      if (kind == OP_BAD_SLEW) amount inside {[64'sh8000_0001 : 64'sh8000_1000], [-64'sh8000_1000 : -64'sh8000_0001]};
    }

    function logic [1:0] ctrl_kind();
      return (kind == OP_SLEW || kind == OP_BAD_SLEW) ? 2'd2 : 2'd1;
    endfunction
  endclass

  // Manual switch request with the slots to hold it
  class wtb_manual_switch;
    rand bit          to_secondary;
    rand int unsigned hold_slots;

    constraint hold_c {
      hold_slots inside {[1 : 4]};
    }
  endclass

  // Reset of one domain in mid-traffic
  class wtb_reset_event;
    rand bit          sys_domain;
    rand int unsigned length_ns;
    rand int unsigned delay_ns;
    rand int unsigned access_edge;

    constraint reset_c {
      length_ns inside {[200 : 2000]};
      delay_ns inside {[0 : 3000]};
      // setup phase of the first access, at the third edge (first cycle after the reset) or later
      access_edge inside {[3 : 6]};
      access_edge dist {3 :/ 2, [4 : 6] :/ 1};
    }
  endclass

  // One step of the random run of the network source
  typedef enum {
    NET_COMMIT,
    NET_REARM,
    NET_RESET,
    NET_VALID_FLAP,
    NET_STEP,
    NET_STEP_UNGUARDED,
    NET_STOP,
    NET_PERIOD,
    NET_RATE,
    NET_OUTLIER
  } net_action_e;

  class wtb_net_action;
    rand net_action_e kind;
    rand bit          enable;
    rand bit          valid_set;
    rand bit [15:0]   latency;
    rand bit [15:0]   fast_on, fast_off, slow_on, slow_off, phase_on, phase_off;
    rand bit [15:0]   leak;
    rand int unsigned reset_ticks;
    rand int unsigned length_ns;
    rand int          step_ns;
    rand int unsigned period_ps;
    rand int          ppm;
    rand int unsigned wait_slots;

    constraint kind_c {
      kind dist {NET_COMMIT :/ 3, NET_REARM :/ 1, NET_RESET :/ 2, NET_VALID_FLAP :/ 2, NET_STEP :/ 2,
                 NET_STEP_UNGUARDED :/ 1, NET_STOP :/ 1, NET_PERIOD :/ 1, NET_RATE :/ 2, NET_OUTLIER :/ 1};
      enable dist {1 :/ 5, 0 :/ 1};
      valid_set dist {1 :/ 9, 0 :/ 1};
      wait_slots inside {[1 : 4]};
    }

    // Thresholds well above the sample noise and the in-tolerance window values, so that only
    // the faults of the run cross them. An invalid set has one OFF at or above its ON.
    constraint fields_c {
      latency inside {[0 : 64]};
      fast_on inside {[150 : 1500]};
      slow_on inside {[150 : 1500]};
      phase_on inside {[400 : 3000]};
      leak inside {[16'h0800 : 16'h2000]};
      if (valid_set) {
        fast_off inside {[60 : fast_on - 1]};
        slow_off inside {[60 : slow_on - 1]};
        phase_off inside {[200 : phase_on - 1]};
      } else {
        fast_off inside {[fast_on : fast_on + 100]};
        slow_off inside {[60 : slow_on - 1]};
        phase_off inside {[200 : phase_on - 1]};
      }
    }

    // Steps stay clear of the thresholds in both directions: small ones pass unseen, large ones
    // exceed every ON
    constraint shape_c {
      reset_ticks inside {[3 : 40]};
      length_ns inside {[200 : 30000]};
      if (kind == NET_STEP_UNGUARDED) step_ns inside {[-3000 : -1600], [-20 : 20], [1600 : 3000]};
      else step_ns inside {[-2_000_000 : -5000], [-20 : 20], [5000 : 2_000_000]};
      period_ps inside {[4000 : 10000]};
      ppm inside {[-40 : 40]};
    }

    function logic [31:0] net_ctrl(bit rearm);
      return {latency, 14'h0, rearm, enable};
    endfunction
  endclass

endpackage
