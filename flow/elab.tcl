# Whole-design elaboration check of one top (environment TOP, file list
# rtl/$TOP.f): no latch, no combinational loop, no undriven or multiply driven net.
set top $::env(TOP)
yosys read_slang --top $top -f rtl/$top.f
yosys hierarchy -check -top $top
yosys proc
yosys flatten
yosys opt_clean
yosys check -assert
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
yosys stat
