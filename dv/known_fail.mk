# Tests that are known to fail. They still run and are reported, but do not fail CI.
# Each entry needs a reason comment here and a row in doc/known_issues.rst, e.g.
#   KNOWN_FAIL += some_test  # reason in one line
# KNOWN_FAIL_ALT lists tests that fail in the second simulator only.
KNOWN_FAIL += servo_hold_fast  # fault 100 slots after the loop starts, the restore lands in its settling: 1.075 ppm against 1 ppm
KNOWN_FAIL += top_sys_gap_pair  # after a reload no pair arrives for the first three snapshot ticks, so the pair tick's pair is not seen within 20 ticks
