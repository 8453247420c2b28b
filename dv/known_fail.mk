# Tests that are known to fail. They still run and are reported, but do not fail CI.
# Each entry needs a reason comment here and a row in doc/known_issues.rst, e.g.
#   KNOWN_FAIL += some_test  # reason in one line
# KNOWN_FAIL_ALT lists tests that fail in the second simulator only.
KNOWN_FAIL += servo_hold_fast  # fault 100 slots after the loop starts, the restore lands in its settling: 1.075 ppm against 1 ppm
KNOWN_FAIL += top_net_v1_band_ref  # the -300 ppm case ends with fault 6 from a band episode blamed on the primary, cause not found
KNOWN_FAIL += top_net_v5_sys_reset  # the output resumes 10.5 ns behind the time before the clk_sys reset, against the test's own bound of 8.9 ns
KNOWN_FAIL += top_rollback_missed  # the design rolls the too-tight set back, but the reference model no longer predicts the fast confirmation that asks for it
KNOWN_FAIL += top_net_band_first_sys  # a band episode decided at its rise and cleared by the re-phase that follows at once lasts under the 16 ticks between the test's band polls, so the model never sees it
