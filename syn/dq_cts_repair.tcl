# HOLD REPAIR
# The flow's repair after clock tree synthesis, with room for hold buffers
# on 40 % of the instances in place of 20 %. Dequantize's gated register
# groups, 512 bits wide at the scale port, take their clock up to about
# 200 ps after the ungated registers that the port delays refer to.
repair_timing_helper -max_buffer_percent 40
detailed_placement
check_placement -verbose
