# Tests that are known to fail. They still run and are reported, but do not fail CI.
# Each entry needs a reason comment here and a row in doc/known_issues.rst, e.g.
#   KNOWN_FAIL += some_test  # reason in one line
KNOWN_FAIL += servo_hold_fast  # restores the integrator from inside the loop's settling, 1.075 ppm against 1 ppm
# The freshness monitors are not merged into this branch yet, so their registers read zero and
# these tests fail on every check of a channel.
KNOWN_FAIL += top_fresh_limits  # freshness monitors not merged
KNOWN_FAIL += top_fresh_heartbeat  # freshness monitors not merged
KNOWN_FAIL += top_fresh_reconfig  # freshness monitors not merged
KNOWN_FAIL += top_fresh_timebase  # freshness monitors not merged
KNOWN_FAIL += top_fresh_resets  # freshness monitors not merged
KNOWN_FAIL += top_fresh_failover  # freshness monitors not merged
KNOWN_FAIL += top_fresh_random  # freshness monitors not merged
KNOWN_FAIL += top_opt_minimal  # freshness words still stored in the minimal build
KNOWN_FAIL += selftest_pair  # fault checker of the fault-core copy fires at power-on, case with lockstep
