# Commit runs with the network fields and the vote
#
# The CI run takes 200 commits, because the vote stays on for about 32 commits at a time and a
# 40-commit run rarely sees the network source admitted.
$(eval $(call top_test,commit_random_net,333,4000000,,commit_random))
top_commit_random_net_ARGS += +net +commits=200

# 1,000 commits against the requirement of at most one false fault per 1,000, outside CI like
# top_commit_random_long
$(eval $(call top_long_run,commit_random_net_long,+test=commit_random +net +seed=334 +watchdog=30000000 +commits=1000))

.PHONY: top_commit_random_net_long
top_commit_random_net_long: $(BUILD_DIR)/results/commit_random_net_long.res
	@cat $<
	@grep -q '^PASS' $<
