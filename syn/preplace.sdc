# ==============================================================================
# preplace.sdc : exceptions for synthesis only, before placement
# ==============================================================================

# The synchronized reset is one unbuffered net until placement builds its tree,
# so recovery to the asynchronous clears is timed in layout, not here.
set_false_path -to [all_registers -async_pins]
