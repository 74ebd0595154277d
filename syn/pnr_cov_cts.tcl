# CLOCK WIRES
# Clock nets with wires over 60 um get buffers before hold repair. The tree
# leaves such wires unbuffered where a leaf cluster sits far from its branch,
# and their delay turns straight into hold violations on port-fed flops.
repair_clock_nets -max_wire_length 60
estimate_parasitics -placement

source $::env(SYN_DIR)/pnr_hold.tcl
