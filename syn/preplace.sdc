# ==============================================================================
# preplace.sdc : exceptions for synthesis only, before placement
# ==============================================================================

# The synchronized reset is one unbuffered net until placement builds its tree,
# so recovery to the asynchronous clears is timed in layout, not here.
set_false_path -to [all_registers -async_pins]

# The synchronized reset is also read as data. Its net likewise has no buffers
# before placement, so paths from the synchronizer are timed in layout.
set_false_path -from [get_cells -quiet u_rst_sync.*]

# In a unit run the synchronized reset arrives at the port rst_n with the same
# unbuffered net, so its paths wait for layout too.
set_false_path -from [get_ports rst_n]
