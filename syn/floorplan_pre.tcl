# Reset nets are buffered only at placement, so recovery and removal checks are left out of the
# floorplan step to keep its repair on data paths.
set ::sta_recovery_removal_checks_enabled 0
