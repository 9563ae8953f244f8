source $::env(PLATFORM_DIR)/setRC.tcl

# The platform sets no RC on M8 and M9, so the estimate before extraction
# would take the array's wires on them as ideal. The resistance is that of
# the extraction rules, and the capacitance is M7's scaled by the ratio of
# the two layers in those rules at one free track of spacing.
set_layer_rc -layer M8 -resistance 8.44656E-03 -capacitance 1.228E-01
set_layer_rc -layer M9 -resistance 8.89465E-03 -capacitance 1.178E-01
