# the stock repair after clock tree synthesis, with a larger buffer budget
repair_timing -setup_margin 0 -hold_margin 0 -repair_tns 100 -max_buffer_percent 50 -verbose

detailed_placement
check_placement -verbose
