# Tests that are known to fail. They still run and are reported, but do not fail CI.
# Each entry needs a reason comment here and a row in doc/known_issues.rst, e.g.
#   KNOWN_FAIL += some_test  # reason in one line
# KNOWN_FAIL_ALT lists tests that fail in the second simulator only.
KNOWN_FAIL += servo_hold_fast  # fault 100 slots after the loop starts, the restore lands in its settling: 1.075 ppm against 1 ppm
KNOWN_FAIL += top_fresh_timebase  # the time model expects the new source's advance in the switch cycle, the specification the old one's
KNOWN_FAIL += top_failover_states  # the time model expects the new source's advance in the failback cycle, the specification the old one's
KNOWN_FAIL += top_interp_clamp  # the time model loses the interpolator after PRI_INC rises by 3% on the secondary, cause open
KNOWN_FAIL_ALT += top_holdover top_minimal_holdover top_holdover_model_slow  # time model: an output advance of 0.5555 ns fits no interpolator reading, cause open
KNOWN_FAIL_ALT += top_ref_reset random_start.top_ref_reset top_ref_stall top_random_mix  # time model: as above, after a clk_ref reset or stall
