# HOLD REPAIR AFTER THE CLOCK TREE
# A flop loaded straight from a unit's input port sees the tree's whole insertion
# delay against the port's 20 ps minimum delay, so units with many such flops need
# more hold buffers than the flow's default budget of a fifth of their cells. The
# repair runs here in place of the flow's own, with a larger budget.
repair_timing_helper -max_buffer_percent $::env(HOLD_BUFFER_PERCENT)

set result [catch { detailed_placement } message]
if { $result != 0 } {
  error "detailed placement after hold repair failed: $message"
}
check_placement -verbose
