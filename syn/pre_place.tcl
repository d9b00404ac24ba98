# Timing before placement

# Time the data pins only. The synchronized reset is one unbuffered net to every register until
# placement builds its tree, and its recovery checks would steer repair towards that net.
set ::sta_recovery_removal_checks_enabled 0
