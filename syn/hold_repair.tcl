# Hold repair after the clock tree, without the flow's limit on buffers
#
# Every input has only 20 ps of minimum delay against a clock tree of up to
# about 370 ps, so in a pin-heavy unit most inputs need hold buffers. The
# flow's own repair stops at a buffer count of a fifth of the cells and leaves
# these paths open. We repair again, up to three times, each pass allowed as
# many buffers as there are cells. The repair ends with an error when it
# reaches that count, so the error is caught and the next pass goes on.
for {set pass 0} {$pass < 3 && [worst_slack -min] < $::env(HOLD_SLACK_MARGIN)} {incr pass} {
  if {[catch {repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose} message]} {
    puts "hold repair pass $pass: $message"
  }
}
detailed_placement
check_placement -verbose
