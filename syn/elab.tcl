# Structural checks after elaboration: latches, loops, undriven and multiply driven nets
yosys hierarchy -check -top mtp_dfe
yosys proc
yosys flatten
yosys opt_clean
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
yosys check -assert
yosys stat
