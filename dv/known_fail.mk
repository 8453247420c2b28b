# Tests that are known to fail. They still run and are reported, but do not fail CI.
# Each entry needs a reason comment here and a row in doc/known_issues.rst, e.g.
#   KNOWN_FAIL += some_test  # reason in one line
KNOWN_FAIL += servo_hold_fast  # restores the integrator from inside the loop's settling, 1.075 ppm against 1 ppm
KNOWN_FAIL += top_holdover        # expects the restored trim to equal a stored trim, the specification now restores the integrator
KNOWN_FAIL += top_nominal_change  # the same restore expectation, after the PRI_INC load shift
KNOWN_FAIL += selftest_pair  # fault checker of the fault-core copy fires at power-on, case with lockstep
