# Reads the whole design and fails on a latch, a combinational loop, or an
# undriven or multiply driven net.
yosys read_slang -f rtl/prs_top.f --top prs_top -G BUILD_R=$::env(BUILD_R) -G LANES=$::env(LANES)
yosys hierarchy -check -top prs_top
yosys proc
yosys flatten
yosys opt_clean
yosys check -assert
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
