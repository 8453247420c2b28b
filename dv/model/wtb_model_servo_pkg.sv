// Discipline servo loop, exact in integer arithmetic and as a real-valued loop
package wtb_model_servo_pkg;

  class wtb_servo_model;
    // integrator with 16 guard bits below the trim LSB
    logic signed [127:0] integrator;
    longint              trim;
    real                 integrator_real;
    real                 trim_real;
    int                  updates;
    real                 max_real_error;

    function new();
      integrator = '0;
      trim = 0;
      integrator_real = 0.0;
      trim_real = 0.0;
      updates = 0;
      max_real_error = 0.0;
      running_sum = 0;
    endfunction

    // Error of a pair: the Q32.16 offset saturated to signed 32 bits
    static function longint error_of(logic [47:0] offset);
      longint value;
      value = longint'($signed(offset));
      if (value > 64'sh7FFF_FFFF) return 64'sh7FFF_FFFF;
      if (value < -64'sh8000_0000) return -64'sh8000_0000;
      return value;
    endfunction

    // Gain times error in units of 2^-16 trim LSB, exact up to a shift of 16, rounded down beyond
    static function logic signed [127:0] product(logic [31:0] gain_word, longint error);
      logic signed [127:0] value;
      int shift;
      value = 128'(signed'({1'b0, gain_word[15:0]})) * 128'(error);
      shift = int'(gain_word[20:16]);
      if (shift <= 16) return value <<< (16 - shift);
      return value >>> (shift - 16);
    endfunction

    static function real gain_of(logic [31:0] gain_word);
      return real'(gain_word[15:0]) / real'(longint'(1) << gain_word[20:16]);
    endfunction

    // One PI step: trim = clamp(round((Kp * e + I) / 2^16)), I = clamp(I + Ki * e)
    function void update(longint error, logic [31:0] kp_word, logic [31:0] ki_word, logic [31:0] clamp_word);
      logic signed [127:0] bound;
      logic signed [127:0] sum;
      logic signed [127:0] rounded;
      logic signed [127:0] next_integrator;
      real                 bound_real;
      real                 error_real;
      bound = (clamp_word > 32'h7FFF_FFFF) ? 128'sh7FFF_FFFF : 128'(clamp_word);
      bound_real = real'(longint'(bound));

      sum = product(kp_word, error) + integrator;
      rounded = (sum + 128'sh8000) >>> 16;
      if (rounded > bound) rounded = bound;
      if (rounded < -bound) rounded = -bound;
      trim = longint'(rounded);
      next_integrator = integrator + product(ki_word, error);
      if (next_integrator > (bound <<< 16)) next_integrator = bound <<< 16;
      if (next_integrator < -(bound <<< 16)) next_integrator = -(bound <<< 16);
      integrator = next_integrator;

      error_real = real'(error);
      trim_real = gain_of(kp_word) * error_real + integrator_real;
      if (trim_real > bound_real) trim_real = bound_real;
      if (trim_real < -bound_real) trim_real = -bound_real;
      integrator_real = integrator_real + gain_of(ki_word) * error_real;
      if (integrator_real > bound_real) integrator_real = bound_real;
      if (integrator_real < -bound_real) integrator_real = -bound_real;
      updates++;
    endfunction

    // One history entry per trim period, the trim visible from position 41 of a slot: h is the
    // trim, g the integrator in force beside it, rounded half up to the trim LSB, and sum the
    // running sum of h before the period. The model takes no load shift, so Z is zero throughout.
    localparam int HISTORY_DEPTH = 84;
    longint running_sum;
    longint trim_history[$];
    longint estimate_history[$];
    longint sum_history[$];

    function void record_period(longint trim_in_force);
      longint estimate;
      estimate = longint'((integrator + 128'sh8000) >>> 16);
      trim_history.push_back(trim_in_force);
      estimate_history.push_back(estimate);
      sum_history.push_back(running_sum);
      running_sum += trim_in_force;
      while (trim_history.size() > HISTORY_DEPTH) begin
        void'(trim_history.pop_front());
        void'(estimate_history.pop_front());
        void'(sum_history.pop_front());
      end
    endfunction

    // Holdover entry at the decision of a slot, before that slot's period is recorded. The newest
    // entry is the period in force, and the entry n slots back holds the integrator from before
    // the last n updates, so n = 1 undoes the last update. The correction counts the n newest
    // periods and is returned in Q16.16 ns, the restored trim in trim LSB.
    function void enter_holdover(input int slots_back, input logic [31:0] clamp_word, output longint restored,
                                 output longint hold_corr, output bit limited, output int used);
      longint bound;
      longint excess_sum;
      longint scaled;
      int     index;
      used = slots_back;
      limited = 1'b0;
      if (used > trim_history.size() - 1) begin
        used = trim_history.size() - 1;
        limited = 1'b1;
      end
      index = trim_history.size() - 1 - used;
      bound = (clamp_word > 32'h7FFF_FFFF) ? 64'sh7FFF_FFFF : longint'(clamp_word);
      restored = estimate_history[index];
      excess_sum = sum_history[$] + trim_history[$] - sum_history[index] - trim_history[index] -
          longint'(used) * estimate_history[index];
      // 1,024 ticks of 2^-32 ns to Q16.16 ns is a division by 64, rounded half up
      scaled = (-excess_sum + 64'sd32) >>> 6;
      if (scaled > 64'sh7FFF_FFFF) scaled = 64'sh7FFF_FFFF;
      if (scaled < -64'sh8000_0000) scaled = -64'sh8000_0000;
      hold_corr = scaled;
      if (restored > bound) restored = bound;
      if (restored < -bound) restored = -bound;
      trim = restored;
      integrator = 128'(restored) <<< 16;
      trim_real = real'(restored);
      integrator_real = real'(restored);
    endfunction

    // Age of a check at a decision, one entry per evaluation: slots since the start of its
    // episode, the latest evaluation over its on-threshold with none of the M evaluations before it
    // over. The start does not move while the check is confirmed. 255 from 128 on.
    static function int age_of(bit over_history[$], bit level_history[$], int window_count);
      int start;
      int age;
      start = -1;
      for (int i = 0; i < over_history.size(); i++) begin
        bit quiet;
        quiet = 1'b1;
        for (int j = i - window_count; j < i; j++) if (j >= 0 && over_history[j]) quiet = 1'b0;
        if (over_history[i] && quiet && !(i > 0 && level_history[i-1])) start = i;
      end
      if (start < 0) return 0;
      age = over_history.size() - 1 - start;
      if (age >= 128) age = 255;
      return age;
    endfunction

    // Distance of a trim from the real-valued loop, in trim LSB
    function real real_error(longint value);
      real difference;
      difference = real'(value) - trim_real;
      if (difference < 0.0) difference = -difference;
      if (difference > max_real_error) max_real_error = difference;
      return difference;
    endfunction
  endclass

endpackage
