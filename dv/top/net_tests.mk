# Top-level tests of the network input and the vote (uses top_test of test.mk)
