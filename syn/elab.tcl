# READ
yosys read_slang -f rtl/prs_top.f --top prs_top -G BUILD_R=$::env(BUILD_R) -G LANES=$::env(LANES)
yosys hierarchy -check -top prs_top

# CHECKS
# The layout flow only warns on a latch or a combinational loop, so both fail
# here, with undriven and multiply driven nets.
yosys proc
yosys flatten
yosys opt_clean
yosys check -assert
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
