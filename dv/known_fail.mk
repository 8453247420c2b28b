# Tests that are known to fail. They still run and are reported, but do not fail CI.
# Each entry needs a reason comment here and a row in doc/known_issues.rst, e.g.
#   KNOWN_FAIL += some_test  # reason in one line
# KNOWN_FAIL_ALT lists tests that fail in the second simulator only.
KNOWN_FAIL += servo_hold_fast  # fault 100 slots after the loop starts, the restore lands in its settling: 1.075 ppm against 1 ppm
KNOWN_FAIL += top_fo_refreset  # the model does not yet return the controller to holdover at the band excursion after a clk_ref outage
KNOWN_FAIL += top_fo_both  # the model does not yet return the controller to holdover at the band excursion after a clk_ref reset
KNOWN_FAIL += top_cov_op_resets  # the time model expects a step of zero at the output and does not end a slew at a reset
KNOWN_FAIL += top_cov_bus  # after the fix that keeps tb_valid high through a clk_ref reset, the time model misses a 7 ns step there, cause open
