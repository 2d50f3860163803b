# Recovery and removal checks on the unbuffered reset net would drive the
# repairs before placement, so they are left to the later stages.
set ::sta_recovery_removal_checks_enabled 0
