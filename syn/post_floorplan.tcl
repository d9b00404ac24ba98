# Timing from placement on

# Turn the reset's recovery and removal checks back on before the floorplan writes its constraints.
# The written constraints keep the setting, and every later stage reads them, so without this the
# checks stay off to the end.
set ::sta_recovery_removal_checks_enabled 1
