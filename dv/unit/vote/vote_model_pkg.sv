// Cycle model of the vote for the unit testbench
package vote_model_pkg;
  import wtb_pkg::*;

  // Inputs of one clk_ref cycle
  typedef struct {
    bit det[NET_KINDS];
    bit band;
    bit excursion_tgl;
    bit net_valid;
    bit lost;
    bit in_reset;
    bit eval;
    int nr[NET_KINDS];
    int pn[NET_KINDS];
    bit nr_over_on[NET_KINDS];
    bit pn_over_on[NET_KINDS];
    bit nr_conf[NET_KINDS];
    bit pn_conf[NET_KINDS];
    bit slot_counted;
    bit sample_missing;
    bit load;
    bit set_reload;
    net_state_e kept;
    // active set as the vote sees it in this cycle
    bit net_enable;
    bit net_rearm;
    int unsigned off[NET_KINDS];
    int unsigned slow_win;
    int unsigned fast_win;
  } vote_in_t;

  // Outputs of the same cycle
  typedef struct {
    bit fault[EPISODE_KINDS];
    bit ref_outlier;
    bit net_outlier;
    bit net_lost;
    bit sec_distrusted;
    bit pri_blamed;
    bit excursion_tgl;
    bit vote_valid;
    net_state_e state;
    bit restart;
    logic [31:0] net_status;
    logic [31:0] vote_blames;
    logic [31:0] vote_net;
  } vote_out_t;

  // One episode of a primary-reference check
  typedef struct {
    bit open;
    bit pending;
    bit on_reference;
  } episode_t;

  // Noise floor of the band evidence in ns
  localparam int BAND_NOISE_NS = 14;
  localparam int BAND_COMMON_NS = 16;

  class vote_model;
    net_state_e state;
    bit restart;
    bit vote_valid;
    int unsigned calm_evals;
    bit missing;
    bit valid_fell;
    episode_t episode[EPISODE_KINDS];
    bit excursion_last;
    bit excursion_out;
    int unsigned pri_blames;
    int unsigned ref_blames;
    int unsigned net_blames;
    int unsigned lost_rises;
    bit lost_before;
    // thresholds and window of the slot being judged: the set before a load is kept until the
    // evaluation after the load has passed
    int unsigned off_before[NET_KINDS];
    int unsigned slow_win_before;
    int unsigned fast_win_before;
    int unsigned off_previous[NET_KINDS];
    int unsigned slow_win_previous;
    int unsigned fast_win_previous;
    bit load_pending;

    // next-cycle values worked out by evaluate and taken by commit
    net_state_e state_next;
    bit restart_next;
    int unsigned calm_next;
    bit valid_fell_next;
    episode_t episode_next[EPISODE_KINDS];
    bit lost_now;
    int unsigned pri_now;
    int unsigned ref_now;
    bit blame_net_now;
    bit distrusted_now;

    function new();
      reset();
    endfunction

    function void reset();
      cfg_t init;
      init = cfg_reset();
      state = NET_OFF;
      restart = 0;
      vote_valid = 0;
      calm_evals = 0;
      missing = 0;
      settle = 0;
      valid_fell = 0;
      foreach (episode[k]) episode[k] = '{open: 0, pending: 0, on_reference: 0};
      excursion_last = 0;
      excursion_out = 0;
      pri_blames = 0;
      ref_blames = 0;
      net_blames = 0;
      lost_rises = 0;
      lost_before = 0;
      off_before[KIND_FAST] = init.net_fast_off;
      off_before[KIND_SLOW] = init.net_slow_off;
      off_before[KIND_PHASE] = init.net_phase_off;
      slow_win_before = init.det_slow_win;
      fast_win_before = init.det_fast_win;
      off_previous = off_before;
      slow_win_previous = slow_win_before;
      fast_win_previous = fast_win_before;
      load_pending = 0;
    endfunction

    static function longint unsigned magnitude(int value);
      return (value < 0) ? longint'(-longint'(value)) : longint'(value);
    endfunction

    static function int unsigned bounded(int unsigned win);
      if (win < 10) return 10;
      if (win > 16) return 16;
      return win;
    endfunction

    // Evaluations of calm network checks needed to admit
    function int unsigned window_evals();
      return 1 << (bounded(slow_win_before) - 10);
    endfunction

    // A detector episode blames the reference when NR is the larger deviation
    function bit reference_larger(vote_in_t i, int k);
      return magnitude(i.nr[k]) > magnitude(i.pn[k]);
    endfunction

    // Band evidence of one series: the rate change (the fast value less the slow value scaled
    // to the fast window) above its noise floor, or the larger rate change of the two while
    // their sum is above its floor, the phase above the noise floor, or the slow value above
    // its OFF threshold
    function int rate_shift();
      int shift;
      shift = int'(bounded(slow_win_before)) - int'(bounded(fast_win_before));
      return (shift < 0) ? 0 : shift;
    endfunction

    function longint rate_change(int fast, int slow);
      return longint'(fast) - (longint'(slow) >>> rate_shift());
    endfunction

    function bit deviates(int fast, int slow, int phase, int other_fast, int other_slow);
      longint rate;
      longint other;
      longint common;
      bit rate_over;
      bit rate_more;
      bit phase_over;
      bit slow_over;
      rate   = rate_change(fast, slow);
      other  = rate_change(other_fast, other_slow);
      common = rate + other;
      if (rate < 0) rate = -rate;
      if (other < 0) other = -other;
      if (common < 0) common = -common;
      rate_over  = rate > BAND_NOISE_NS + (BAND_NOISE_NS >> rate_shift());
      rate_more  = common > BAND_COMMON_NS + (BAND_COMMON_NS >> rate_shift()) && rate > other;
      phase_over = magnitude(phase) > BAND_NOISE_NS;
      slow_over  = magnitude(slow) > off_before[KIND_SLOW];
      return rate_over || rate_more || phase_over || slow_over;
    endfunction

    function bit nr_deviates(vote_in_t i);
      return deviates(i.nr[KIND_FAST], i.nr[KIND_SLOW], i.nr[KIND_PHASE], i.pn[KIND_FAST],
                      i.pn[KIND_SLOW]);
    endfunction

    function bit pn_deviates(vote_in_t i);
      return deviates(i.pn[KIND_FAST], i.pn[KIND_SLOW], i.pn[KIND_PHASE], i.nr[KIND_FAST],
                      i.nr[KIND_SLOW]);
    endfunction

    // A reference blame moves to the primary at an evaluation in admitted on a confirmed PN
    // check larger than the NR value of its kind, while the NR check of that kind is clear
    function bit move_evidence(vote_in_t i);
      bit found;
      found = 0;
      for (int k = 0; k < NET_KINDS; k++) begin
        found |= i.pn_conf[k] && !i.nr_conf[k] && magnitude(i.pn[k]) > magnitude(i.nr[k]);
      end
      return i.eval && state == NET_ADMITTED && found;
    endfunction

    // evaluations after a reload in which a lost clk_net or a missing sample is no event
    int settle;

    function bit network_event(vote_in_t i);
      return i.in_reset || !i.net_valid || missing || (settle == 0 && i.lost);
    endfunction

    // Outputs of this cycle, and the state for the next one
    function void evaluate(vote_in_t i, output vote_out_t o);
      bit admitted;
      bit level[EPISODE_KINDS];
      bit blamed_pri[EPISODE_KINDS];
      bit blamed_ref[EPISODE_KINDS];
      bit outlier;
      bit over;
      bit move;

      admitted = state == NET_ADMITTED;
      move = move_evidence(i);
      for (int k = 0; k < NET_KINDS; k++) level[k] = i.det[k];
      level[KIND_BAND] = i.band;
      pri_now = 0;
      ref_now = 0;

      // Episodes. A band episode that falls while pending is decided in the fall cycle and
      // counts as open there.
      for (int k = 0; k < EPISODE_KINDS; k++) begin
        episode_t e;
        bit decided_now;
        bit open_now;
        e = episode[k];
        decided_now = 0;
        open_now = level[k] || (e.open && e.pending);
        if (level[k] && !e.open) begin
          e = '{open: 1, pending: 0, on_reference: 0};
          decided_now = 1;
          if (k != KIND_BAND) begin
            e.on_reference = admitted && reference_larger(i, k);
          end else if (admitted) begin
            if (nr_deviates(i) != pn_deviates(i)) begin
              e.on_reference = nr_deviates(i);
            end else begin
              e.pending   = 1;
              decided_now = 0;
            end
          end
        end else if (e.open && e.pending) begin
          e.pending   = 0;
          decided_now = 1;
          if (!admitted) e.on_reference = 0;
          else if (i.eval || !level[k]) e.on_reference = nr_deviates(i) && !pn_deviates(i);
          else begin
            e.pending   = 1;
            decided_now = 0;
          end
        end
        if (move && open_now && e.open && !e.pending && e.on_reference) begin
          e.on_reference = 0;
          if (!decided_now) pri_now++;
        end
        blamed_pri[k] = open_now && e.open && !e.pending && !e.on_reference;
        blamed_ref[k] = open_now && e.open && !e.pending && e.on_reference;
        if (decided_now) begin
          if (e.on_reference) ref_now++;
          else pri_now++;
        end
        if (!level[k]) e = '{open: 0, pending: 0, on_reference: 0};
        episode_next[k] = e;
      end

      o.fault = blamed_pri;
      o.ref_outlier = 0;
      o.pri_blamed = 0;
      foreach (blamed_ref[k]) o.ref_outlier |= blamed_ref[k];
      foreach (blamed_pri[k]) o.pri_blamed |= blamed_pri[k];
      o.sec_distrusted = o.ref_outlier;
      distrusted_now = o.sec_distrusted;

      // Admission
      outlier = 0;
      over = 0;
      for (int k = 0; k < NET_KINDS; k++) begin
        outlier |= i.nr_conf[k] && i.pn_conf[k] && !i.det[k];
        over |= i.nr_over_on[k] || i.pn_over_on[k];
      end
      lost_now = (state != NET_OFF) && network_event(i);
      blame_net_now = 0;
      state_next = state;
      restart_next = 0;
      calm_next = calm_evals;
      if (i.set_reload) begin
        if (!i.net_enable) state_next = NET_OFF;
        else if (i.kept == NET_OFF) state_next = NET_QUALIFY;
        else state_next = i.kept;
        restart_next = state_next == NET_QUALIFY;
        calm_next = 0;
      end else if (!i.net_enable) begin
        state_next = NET_OFF;
      end else begin
        case (state)
          NET_OFF:
          if (i.load) begin
            state_next = NET_QUALIFY;
            restart_next = 1;
            calm_next = 0;
          end
          NET_QUALIFY:
          if (network_event(i)) begin
            restart_next = 1;
            calm_next = 0;
          end else if (i.eval && over) begin
            calm_next = 0;
          end else if (i.eval && i.slot_counted) begin
            calm_next = calm_evals + 1;
            if (calm_next >= window_evals()) begin
              state_next = NET_ADMITTED;
              calm_next  = 0;
            end
          end
          NET_ADMITTED:
          if (outlier) begin
            state_next = NET_EXCLUDED;
            blame_net_now = 1;
          end else if (network_event(i)) begin
            state_next = NET_QUALIFY;
            restart_next = 1;
            calm_next = 0;
          end
          NET_EXCLUDED:
          if ((i.load && i.net_rearm) || (valid_fell && i.net_valid)) begin
            state_next = NET_QUALIFY;
            restart_next = 1;
            calm_next = 0;
          end
          default: ;
        endcase
      end
      if (state_next != NET_QUALIFY) calm_next = 0;
      valid_fell_next = (state == NET_EXCLUDED) && (valid_fell || !i.net_valid);

      o.net_outlier = state == NET_EXCLUDED;
      o.net_lost = lost_now;
      o.excursion_tgl = excursion_out;
      o.vote_valid = vote_valid;
      o.state = state;
      o.restart = restart;
      o.net_status = '0;
      o.net_status[1:0] = state;
      o.net_status[2] = i.net_valid;
      o.net_status[3] = i.lost;
      o.net_status[4] = i.in_reset;
      o.net_status[5] = o.sec_distrusted;
      o.net_status[6] = episode[KIND_BAND].pending;
      o.net_status[7] = lost_now;
      for (int k = 0; k < EPISODE_KINDS; k++) begin
        o.net_status[8+k]  = level[k];
        o.net_status[12+k] = blamed_ref[k];
      end
      for (int k = 0; k < NET_KINDS; k++) begin
        o.net_status[16+k] = i.nr_conf[k];
        o.net_status[19+k] = i.pn_conf[k];
      end
      o.vote_blames = {16'(saturate(ref_blames)), 16'(saturate(pri_blames))};
      o.vote_net = {16'(saturate(lost_rises)), 16'(saturate(net_blames))};
    endfunction

    static function int unsigned saturate(int unsigned count);
      return (count > 65535) ? 65535 : count;
    endfunction

    // Clock edge at the end of the cycle
    function void commit(vote_in_t i);
      if (state == NET_OFF) missing = 0;
      else if (i.eval) missing = i.sample_missing && settle == 0;
      state = state_next;
      restart = restart_next;
      calm_evals = calm_next;
      valid_fell = valid_fell_next;
      episode = episode_next;
      if (i.set_reload) vote_valid = 1;
      if (i.set_reload) settle = 2;
      else if (i.eval && settle > 0) settle--;
      if (i.excursion_tgl != excursion_last && !distrusted_now) excursion_out = !excursion_out;
      excursion_last = i.excursion_tgl;
      pri_blames += pri_now;
      ref_blames += ref_now;
      net_blames += blame_net_now;
      lost_rises += lost_now && !lost_before;
      lost_before = lost_now;
      if (i.load) begin
        load_pending = 1;
        off_before = off_previous;
        slow_win_before = slow_win_previous;
        fast_win_before = fast_win_previous;
      end else if (i.eval) begin
        load_pending = 0;
      end
      if (!load_pending) begin
        off_before = i.off;
        slow_win_before = i.slow_win;
        fast_win_before = i.fast_win;
      end
      off_previous = i.off;
      slow_win_previous = i.slow_win;
      fast_win_previous = i.fast_win;
    endfunction

  endclass

endpackage
