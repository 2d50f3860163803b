# RESET TIMING
# The first repair after global placement has built the reset tree, so from
# the clock tree on the release of the reset is timed as recovery and
# removal and repaired with the data paths.
set ::sta_recovery_removal_checks_enabled 1
