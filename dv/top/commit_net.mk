# Commit runs with the network fields and the vote
