# READ
yosys read_slang -f rtl/prs_top.f --top prs_top -G BUILD_R=$::env(BUILD_R) -G LANES=$::env(LANES)
yosys hierarchy -check -top prs_top

# CHECKS
# The layout flow only warns on a latch or a combinational loop, so both fail
# here, with undriven and multiply driven nets.
# The clock gate's model is the one latch allowed, and in the cone check it
# cuts like a flop.
yosys proc
yosys select -assert-none t:\$dlatch t:\$adlatch %u t:\$dlatchsr %u t:\$sr %u a:src=*prs_clk_gate.v* %d
yosys flatten
yosys opt_clean
yosys check -assert

# COMBINATIONAL PATHS
# No output may depend on an input in the same cycle. Cones are followed
# through logic and memory read ports and stop at every pin of a flop or memory
# write port, clock and asynchronous reset pins included. Every read port here
# is asynchronous, and a clocked one would be reported as a path too. The clock
# and rst_n stay in the start set. rst_n drives only the reset pins of the
# synchronizer, so its asynchronous assertion reaches the outputs through flops
# and is not reported, while any use of either input in logic is.
set comb_types {
  $not $pos $neg $buf $and $or $xor $xnor $reduce_and $reduce_or $reduce_xor
  $reduce_xnor $reduce_bool $logic_not $logic_and $logic_or $shl $shr $sshl
  $sshr $shift $shiftx $lt $le $eq $ne $eqx $nex $ge $gt $add $sub $mul
  $div $mod $divfloor $modfloor $pow $mux $pmux $bmux $demux $bwmux $bweqx
  $concat $slice $memrd $memrd_v2
}
set seq_types {
  $dff $dffe $adff $adffe $aldff $aldffe $sdff $sdffe $sdffce $memwr $memwr_v2
  $meminit $meminit_v2 $dlatch
}

# A flop is a cut only if it loads a constant on reset, a memory write only if
# it is clocked, and a cell type in neither list fails.
set unknown "t:*"
foreach type [concat $comb_types $seq_types] {
  append unknown " t:$type %d"
}
yosys select -assert-none {*}$unknown
yosys select -assert-none t:\$aldff t:\$aldffe %u %ci1:+\[AD\] w:* %i
yosys select -assert-none t:\$memwr t:\$memwr_v2 %u r:CLK_ENABLE=0 %i
yosys select -assert-none i:* %co*:+[join $comb_types ,] o:* %i
