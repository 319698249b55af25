# Floorplan set-up

# Bar the platform's don't-use cells before the floorplan's timing repair
# The stock flow bars them only from placement on, and the repair at
# floorplan otherwise swaps in cells of the barred xp family.
set_dont_use $::env(DONT_USE_CELLS)
