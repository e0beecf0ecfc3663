# Hold repair of the register file stops at the flow's buffer limit, because its thousands of write
# inputs reach bank macros whose clock arrives later than at the reference macro. Setup has about
# 1 ns to spare on these paths, so the repair is run again with a higher limit, and with a margin
# for the detours of routing.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
