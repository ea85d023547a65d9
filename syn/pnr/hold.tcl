# Post-CTS hook: hold repair again, with a higher cap on buffers

# The banks of sme_tss have over 850 output bits and as many flops behind enable muxes, and the
# stock repair stops once its buffers reach a fifth of the cells, which left the gw4q bank 5 ps
# short of hold at BC. We repeat it with a cap of 60% and legalize the new buffers.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose
