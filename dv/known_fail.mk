# Tests that are known to fail. They still run and are reported, but do not fail CI.
# Each entry needs a reason comment here and a row in doc/known_issues.rst, e.g.
#   KNOWN_FAIL += some_test  # reason in one line
KNOWN_FAIL += servo_hold_fast  # restores the integrator from inside the loop's settling, 1.075 ppm against 1 ppm
KNOWN_FAIL += top_servo_model  # reads an XC_OFFSET that disagrees with the model from slot 25 on, cause open
