# Tests that are known to fail. They still run and are reported, but do not fail CI.
# Each entry needs a reason comment here and a row in doc/known_issues.rst, e.g.
#   KNOWN_FAIL += some_test  # reason in one line
# KNOWN_FAIL_ALT lists tests that fail in the second simulator only.
KNOWN_FAIL += servo_hold_fast  # fault 100 slots after the loop starts, the restore lands in its settling: 1.075 ppm against 1 ppm
KNOWN_FAIL += top_net_v4_holdover_ref  # the reference is blamed and the controller falls back from lockout to the primary, a move the time model does not allow
KNOWN_FAIL += top_net_step_failback  # the same fall back from lockout to the primary that the time model does not allow, as in top_net_v4_holdover_ref
KNOWN_FAIL += top_cov_vote_reset_lost  # NET_STATUS shows clk_net lost while a running clk_net is held in reset, the network model expects it clear
KNOWN_FAIL += top_cov_vote_failback  # the time model takes the immediate failback from a distrusted secondary in holdover for an illegal controller move
KNOWN_FAIL += fo_ctrl_nested  # proof: a clk_ref outage inside the hold of the last one holds the live distrust, which the vote has forgotten after a clk_ref reset, so a pending request selects the distrusted secondary
