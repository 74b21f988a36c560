# =============================================================================
# synth.tcl : gatesyn run of one top at one corner
# =============================================================================

# Words

set top       ""
set out_dir   ""
set sdc       ""
set reset     ""
set threads   1
set libraries {}
set lefs      {}
set overrides {}
set keeps     {}
set sources   {}

for {set index 0} {$index < [llength $argv]} {incr index} {
  set word [lindex $argv $index]
  if {$word eq "--"} {
    set sources [lrange $argv [expr {$index + 1}] end]
    break
  }
  set value [lindex $argv [incr index]]
  switch -- $word {
    -top       { set top $value }
    -out       { set out_dir $value }
    -sdc       { set sdc $value }
    -reset     { set reset $value }
    -threads   { set threads $value }
    -lib       { lappend libraries $value }
    -lef       { lappend lefs $value }
    -parameter { lappend overrides $value }
    -keep      { lappend keeps $value }
    default    { error "synth.tcl: unknown word $word" }
  }
}

foreach {name value} [list -top $top -out $out_dir -sdc $sdc -lib $libraries -lef $lefs] {
  if {$value eq ""} {
    error "synth.tcl: $name is missing"
  }
}
if {[llength $sources] == 0} {
  error "synth.tcl: no sources"
}

# =============================================================================
# Libraries and design
# =============================================================================

# The standard cells come first, because the first library sets the units.
foreach library $libraries {
  read_liberty $library
}
foreach lef $lefs {
  read_lef -tech $lef
}

set_thread_count $threads
set_design_rules -same_polarity
if {$reset ne ""} {
  set_reset_inputs $reset
}

set rtl_options [list -top $top]
foreach override $overrides {
  lappend rtl_options -parameter $override
}
read_rtl {*}$rtl_options {*}$sources

# Kept modules give the cell report a row each, at the cost of optimisation
# across their borders.
if {[llength $keeps] > 0} {
  set_keep_hierarchy {*}$keeps
}

read_sdc $sdc

# =============================================================================
# Build and reports
# =============================================================================

synthesize

report_results > $out_dir/results.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_cell_usage > $out_dir/cells.txt
report_checks -path_count 20 > $out_dir/checks.txt

write_netlist $out_dir/$top.v
