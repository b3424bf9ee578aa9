# Timing repair after the clock tree

# Repair setup and hold with the flow's own settings, and room for more hold buffers. Every core input must
# hold until 5% of the period after the clock edge at the port, while the unit's own clock tree
# reaches its flops up to about 650 ps later at the slow corner. Each input that enters a flop
# directly therefore needs a chain of hold buffers, more than the 20% of the instance count that
# repair_timing inserts by default.
repair_timing_helper -max_buffer_percent $::env(AFA_HOLD_BUFFER_PERCENT)

# Legalize the inserted buffers. The hold buffers of the inputs crowd the die edge near their
# pins, so they may move further than the default 500 sites and 100 rows.
if { [catch { detailed_placement -max_displacement {2000 400} } message] } {
  save_progress 4_1_error
  error "Detailed placement failed after the timing repair: $message"
}
check_placement -verbose
