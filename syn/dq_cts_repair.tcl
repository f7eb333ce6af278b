# HOLD REPAIR
# The flow's repair after clock tree synthesis, with room for hold buffers
# on 40 % of the instances in place of 20 %. After clock tree synthesis
# dequantize misses hold at 3,989 endpoints, by up to 195 ps into the
# 512-bit scale beat FIFO, and the flow's limit stopped repair short.
repair_timing_helper -max_buffer_percent 40
detailed_placement
check_placement -verbose
