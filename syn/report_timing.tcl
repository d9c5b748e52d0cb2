# Worst setup and hold slack of one flow stage

source $::env(SCRIPTS_DIR)/load.tcl
load_design $::env(PMD_STAGE_DB) $::env(PMD_STAGE_SDC)

# Use extracted parasitics after routing
set spef $::env(RESULTS_DIR)/6_final.spef
if { [env_var_equals PMD_STAGE_PARASITICS routed] } {
  if { ![file exists $spef] } {
    error "pmd_timing: $spef is missing"
  }
  read_spef $spef

  # Count signal nets with two or more pins, and those with no routing
  set routable 0
  set unrouted 0
  foreach net [[ord::get_db_block] getNets] {
    if { [$net getSigType] in {POWER GROUND} } {
      continue
    }
    if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
      continue
    }
    incr routable
    if { [$net getWire] == "NULL" } {
      incr unrouted
    }
  }
  puts "pmd_timing: routable nets $routable"
  puts "pmd_timing: unrouted nets $unrouted"
}

proc report_slack { label args } {
  foreach scene [sta::scenes] {
    foreach {check delay} {setup max hold min} {
      set paths [find_timing_paths -path_delay $delay -scenes $scene -group_path_count 1 {*}$args]
      if { [llength $paths] == 0 } {
        puts "pmd_timing: $label corner $scene worst $check slack none (no constrained path)"
        continue
      }
      set path [lindex $paths 0]
      puts [format "pmd_timing: %s corner %s worst %s slack %.1f ps at %s" $label $scene $check \
        [get_property $path slack] [get_full_name [get_property $path endpoint]]]
    }
  }
}

report_slack "all paths"

# Before placement the reset net is one unbuffered net with the fanout of
# every flop, so paths from rst_n are also reported apart.
set data_starts [all_registers -clock_pins]
foreach port [all_inputs -no_clocks] {
  if { [get_full_name $port] != "rst_n" } {
    lappend data_starts $port
  }
}
report_slack "paths from flops and inputs other than rst_n" -from $data_starts

report_checks -path_delay max -format full_clock_expanded -digits 1
report_checks -path_delay min -format full_clock_expanded -digits 1

# Clock gate enables, checked by the setup and hold arcs of the ICG cells
set gate_enables {}
foreach cell [get_cells -hierarchical *] {
  if { [string match ICG* [get_property $cell ref_name]] } {
    lappend gate_enables [get_pins [get_full_name $cell]/ENA]
  }
}
puts "pmd_timing: clock gates [llength $gate_enables]"
if { [llength $gate_enables] > 0 } {
  report_slack "clock gate enables" -to $gate_enables
  report_checks -path_delay max -to $gate_enables -format full_clock_expanded -digits 1
  report_checks -path_delay min -to $gate_enables -format full_clock_expanded -digits 1
}
