# Elaboration checks run by make elab
yosys hierarchy -check -top lg_top
yosys proc
yosys flatten
yosys opt_clean
# No latch may be inferred
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
# No undriven or multiply driven net, and no combinational loop
yosys check -assert -noinit
