# Nellore-CABAC synthesis constraints, times in ps

# Read the layout's constraints
source [file join [file dirname [info script]] nel.sdc]

# Ask for 33 ps of setup margin beyond the layout's uncertainty. Synthesis trades
# the slack that a path leaves for smaller cells, so the margin that the layout
# and later RTL changes need is asked for here, where the netlist is sized.
set_clock_uncertainty -setup 83 [get_clocks clk]
