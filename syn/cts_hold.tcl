# SECOND HOLD REPAIR
# The flow's own repair after the clock tree stops at 20% new buffers, which
# the first layout build reached. Repeat it with a cap of 40%, so that a dense
# build is not left short of the hold margin.
set stock_buffers [rsz::hold_buffer_count]
repair_timing -hold -setup_margin $::env(SETUP_SLACK_MARGIN) \
  -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 40 -verbose
detailed_placement
check_placement -verbose

# The stage's metrics count only the last repair's buffers, so both are kept here.
set figures [open $::env(REPORTS_DIR)/4_cts_hold_buffers.txt w]
puts $figures "hold_buffers [expr {$stock_buffers + [rsz::hold_buffer_count]}]"
close $figures
