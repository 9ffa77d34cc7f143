# ==============================================================================
# cts_post.tcl : hold repair of register file inputs
# ==============================================================================

# Every register file data pin needs about 30 ps more delay at the fast corner.
# In a unit with few cells beside its macros that is more buffers than the
# resizer's default share of the instance count, so the limit is lifted here.
repair_timing -hold -hold_margin 0 -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
