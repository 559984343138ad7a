# Hold repair without the buffer cap
# The 50 ps clock uncertainty counts against hold too, and unit inputs have a
# minimum delay of zero against the propagated clock, so the decoder alone needs
# more hold buffers than the stock step allows.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 100 -verbose
detailed_placement
check_placement -verbose
