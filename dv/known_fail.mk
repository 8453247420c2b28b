# Tests that are known to fail. They still run and are reported, but do not fail CI.
# Each entry needs a reason comment here and a row in doc/known_issues.rst, e.g.
#   KNOWN_FAIL += some_test  # reason in one line
# KNOWN_FAIL_ALT lists tests that fail in the second simulator only.
KNOWN_FAIL += servo_hold_fast  # fault 100 slots after the loop starts, the restore lands in its settling: 1.075 ppm against 1 ppm
KNOWN_FAIL += fresh_random  # with every process seeded from +seed, channel 5 shows no late alarm where the channel model raises one, cause open
KNOWN_FAIL += top_fo_refreset  # the design drops tb_valid on the primary during a clk_ref reset and leaves the lockout at a clk_ref outage
KNOWN_FAIL += top_fo_both  # the design leaves the lockout at a clk_ref outage after a manual switch
KNOWN_FAIL += top_cov_held  # the snapshot crossing's checker flags snap_valid longer than one cycle across rapid clk_sys resets
KNOWN_FAIL += top_cov_op_resets  # the time model expects a step of zero at the output and does not end a slew at a reset
