# Time data pins only before placement

# The synchronized resets reach thousands of clear pins through one net until
# the resizer buffers them after global placement. Recovery and removal on that
# net would steer repair and timing-driven placement, so we leave them out here.
set ::sta_recovery_removal_checks_enabled 0
