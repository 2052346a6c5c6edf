# Whole-design elaboration check: no latch, no combinational loop, no undriven
# or multiply driven net.
read_slang --top kudu_llrf -f rtl/kudu_llrf.f
hierarchy -check -top kudu_llrf
proc
flatten
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
stat
