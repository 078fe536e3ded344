# Hold repair after clock tree synthesis, with a larger buffer budget
#
# The flow's own repair stops once its buffers reach a fifth of the design's
# instances. A small unit whose ports feed wide macro write ports and many
# flip-flops needs more, because every port has a minimum input delay of only
# 50 ps, so the repair is run again with room for more buffers.
estimate_parasitics -placement
repair_timing -hold -hold_margin 0 -max_buffer_percent 50
detailed_placement
check_placement -verbose
