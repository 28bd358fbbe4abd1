# Hold repair after the clock tree, without the default buffer limit
#
# Every input port carries a 20 ps minimum delay against a clock tree of 40 to
# 60 ps, so in a pin-heavy unit most inputs need a hold buffer. The flow's own
# repair stops at a buffer count of a fifth of the cells, which leaves these
# paths open, so we run the hold repair once more with a higher limit.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
