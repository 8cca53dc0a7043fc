# Setup and hold repair after clock tree synthesis, in place of the flow's own
# (SKIP_CTS_REPAIR_TIMING), with room for more buffers than its default of 20% of the
# instances. The AXI port writes its return banks straight from its pins, and the hold
# repair of those macro inputs takes about 7,600 buffers, a third of the instances.
repair_timing_helper -max_buffer_percent $::env(CMB_REPAIR_BUFFER_PERCENT)

set result [catch { detailed_placement } msg]
if { $result != 0 } {
  save_progress 4_1_error
  error "Detailed placement failed in CTS: $msg"
}
check_placement -verbose
