# Tests that are known to fail. They still run and are reported, but do not fail CI.
# Each entry needs a reason comment here and a row in doc/known_issues.rst, e.g.
#   KNOWN_FAIL += some_test  # reason in one line
KNOWN_FAIL += servo_hold_fast  # fault 100 slots after the loop starts, the restore lands in its settling: 1.075 ppm against 1 ppm
KNOWN_FAIL += selftest_pair  # second simulator only: its own APB driver sees protected writes refused near 754 us, cause open
KNOWN_FAIL += random_start.top_reg_access random_start.top_unlock random_start.top_commit  # register checker expects reset values one edge early
KNOWN_FAIL += random_start.top_sys_reset random_start.top_ref_reset  # register checker expects reset values one edge early
KNOWN_FAIL += random_start.top_minimal_sys_reset random_start.top_fresh_resets  # register checker expects reset values one edge early
KNOWN_FAIL += top_fresh_timebase  # output leaves the interpolator by a tick's jump when a tick starts right after a manual switch
KNOWN_FAIL += top_failover_states  # the failback cycle advances by the old source's tick jump, same cause as top_fresh_timebase
