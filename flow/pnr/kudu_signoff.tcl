# Sign-off figures of the finished layout, per corner, on extracted parasitics: worst setup and
# hold slack at WC and BC, the failing paths if any, and nets that have pins but no wire.
# Run through the stock flow's "run" target; prints KUDU lines that flow/pnr/pnr_check.py reads.
# KUDU_ODB, KUDU_SDC and KUDU_ESTIMATE let it look at an earlier stage; the checker rejects that.
source $::env(SCRIPTS_DIR)/load.tcl
set kudu_odb [expr {[info exists ::env(KUDU_ODB)] ? $::env(KUDU_ODB) : "6_final.odb"}]
set kudu_sdc [expr {[info exists ::env(KUDU_SDC)] ? $::env(KUDU_SDC) : "6_final.sdc"}]
load_design $kudu_odb $kudu_sdc
set_propagated_clock [all_clocks]

# Slack on the extracted SPEF only: an estimate would not be sign-off.
set kudu_spef $::env(RESULTS_DIR)/6_final.spef
if { [file exists $kudu_spef] } {
  read_spef $kudu_spef
  puts "KUDU parasitics spef"
} elseif { [info exists ::env(KUDU_ESTIMATE)] } {
  estimate_parasitics -placement
  puts "KUDU parasitics placement_estimate"
} else {
  puts "KUDU error no 6_final.spef"
}

# The stated clock, and delays on every port: check_setup writes nothing when all is constrained.
foreach clock [all_clocks] {
  puts "KUDU clock [get_full_name $clock] period [get_property $clock period]"
}
set setup_report $::env(REPORTS_DIR)/kudu_check_setup.rpt
check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints -no_clock \
  -multiple_clock -loops -generated_clocks > $setup_report
set report_file [open $setup_report]
set constraint_issues 0
foreach line [split [read $report_file] "\n"] {
  if { [string trim $line] != "" } {
    incr constraint_issues
    puts "KUDU constraint_issue $line"
  }
}
close $report_file
puts "KUDU constraint_issues $constraint_issues"

proc kudu_worst_slack { scene delay args } {
  set worst ""
  foreach path_end [find_timing_paths -path_delay $delay -scenes [get_scenes $scene] {*}$args] {
    set slack [$path_end slack]
    if { $worst == "" || $slack < $worst } {
      set worst $slack
    }
  }
  if { $worst == "" } {
    return "none"
  }
  return [sta::format_time $worst 3]
}

# Port hold: without a -min delay the -max one also bounds hold, and a port hold check passes
# by that margin whatever the logic. The final SDC must give every data input and every output
# a -min delay; the worst hold slack from the inputs and to the outputs is shown on its own.
set kudu_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set sdc_file [open $::env(RESULTS_DIR)/$kudu_sdc]
set sdc_text [read $sdc_file]
close $sdc_file
foreach {kind ports} [list input $kudu_inputs output [all_outputs]] {
  set min_ports [dict create]
  set pattern [format {^set_%s_delay .* -min .*\[get_ports \{([^\}]*)\}\]} $kind]
  foreach {line names} [regexp -all -inline -line $pattern $sdc_text] {
    foreach name $names {
      dict set min_ports $name 1
    }
  }
  set with_min 0
  foreach port $ports {
    incr with_min [dict exists $min_ports [get_full_name $port]]
  }
  puts "KUDU port_min_delay $kind $with_min of [llength $ports]"
}

foreach scene $::env(CORNERS) {
  puts "KUDU slack $scene setup [kudu_worst_slack $scene max]"
  puts "KUDU slack $scene hold [kudu_worst_slack $scene min]"
  puts "KUDU port_hold $scene inputs [kudu_worst_slack $scene min -from $kudu_inputs]"
  puts "KUDU port_hold $scene outputs [kudu_worst_slack $scene min -to [all_outputs]]"
  # The worst paths of each kind, kept in the log for whoever has to fix them.
  foreach delay {max min} {
    puts "KUDU paths $scene $delay"
    report_checks -path_delay $delay -scenes [get_scenes $scene] -group_path_count 3 \
      -sort_by_slack -fields {slew cap fanout} -format full_clock_expanded
  }
}

# A signal net with two or more pins and no routed wire is unrouted.
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] == "NULL" } {
    incr unrouted
    if { $unrouted <= 20 } {
      puts "KUDU unrouted_net [$net getName]"
    }
  }
}
puts "KUDU nets signal $signal_nets unrouted $unrouted"
puts "KUDU done"
