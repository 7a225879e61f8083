# Floorplan hook

# Keep the platform's small cells out of the floorplan's timing repair
# The flow sets the dont-use list only from global placement on, so without
# this the first repair sizes thousands of cells down to the xp variants that
# the list keeps out for pin access.
set_dont_use $::env(DONT_USE_CELLS)
