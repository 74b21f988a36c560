# =============================================================================
# check.tcl : routing and timing checks of a finished layout
# =============================================================================

set results $::env(CHECK_RESULTS)
set out     $::env(CHECK_OUT)

set summary [open $out/check.txt w]
proc record {key value} {
  puts $::summary "$key $value"
  puts "check: $key $value"
}

# =============================================================================
# Libraries and layout
# =============================================================================

define_corners slow fast
foreach library $::env(SLOW_LIB_FILES) {
  read_liberty -corner slow $library
}
foreach library $::env(FAST_LIB_FILES) {
  read_liberty -corner fast $library
}

read_db $results/6_final.odb
read_sdc $results/6_final.sdc
set_propagated_clock [all_clocks]

set block [ord::get_db_block]

# =============================================================================
# Cells and area
# =============================================================================

set cells     0
set fillers   0
set macros    0
set cell_area 0.0
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  if {[$master isFiller] || [string match -nocase *decap* [$master getName]]} {
    incr fillers
    continue
  }
  if {[$master isBlock]} {
    incr macros
  } else {
    incr cells
  }
  set cell_area [expr {$cell_area + [$master getWidth] * [$master getHeight]}]
}
set unit [$block getDbUnitsPerMicron]
set die [$block getDieArea]
set die_area [expr {double([$die dx]) * [$die dy] / $unit / $unit}]
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $unit / $unit}]

record cells $cells
record macros $macros
record fillers $fillers
record cell_area_um2 [format %.0f [expr {$cell_area / $unit / $unit}]]
record die_area_um2 [format %.0f $die_area]
record core_area_um2 [format %.0f $core_area]

# =============================================================================
# Routing
# =============================================================================

# Power nets are drawn by the grid, and nets with a single pin need no wire.
set routed   0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    if {$unrouted <= 20} {
      puts "check: unrouted net [$net getName]"
    }
  } else {
    incr routed
  }
}
record nets_routed $routed
record nets_unrouted $unrouted

drt::check_drc -output_file $out/drc.rpt
set report [open $out/drc.rpt]
record drc_violations [regexp -all -line {^\s*violation type} [read $report]]
close $report

# A supply net whose shapes are not all joined counts as one fault.
set supply_faults 0
foreach supply {VDD VSS} {
  if {[catch {check_power_grid -net $supply -error_file $out/supply_$supply.rpt} joined] || !$joined} {
    incr supply_faults
    puts "check: supply $supply not joined"
  }
}

# The grid reaches a macro only through vias onto its supply pins, so each
# supply net of a macro must have a via inside the macro from the layer of
# its pins. A macro without one counts as a fault.
foreach instance [$block getInsts] {
  if {![[$instance getMaster] isBlock]} {
    continue
  }
  set outline [$instance getBBox]
  foreach iterm [$instance getITerms] {
    if {[[$iterm getMTerm] getSigType] ni {POWER GROUND}} {
      continue
    }
    set net [$iterm getNet]
    if {$net eq "NULL"} {
      incr supply_faults
      puts "check: [$instance getName] [[$iterm getMTerm] getName] not connected"
      continue
    }
    set pin_layers {}
    foreach mpin [[$iterm getMTerm] getMPins] {
      foreach shape [$mpin getGeometry] {
        lappend pin_layers [[$shape getTechLayer] getName]
      }
    }
    set vias 0
    foreach swire [$net getSWires] {
      foreach box [$swire getWires] {
        if {![$box isVia]} {
          continue
        }
        set via [$box getTechVia]
        if {$via eq "NULL"} {
          set via [$box getBlockVia]
        }
        if {[[$via getBottomLayer] getName] in $pin_layers
            && [$box xMin] >= [$outline xMin] && [$box xMax] <= [$outline xMax]
            && [$box yMin] >= [$outline yMin] && [$box yMax] <= [$outline yMax]} {
          incr vias
        }
      }
    }
    if {$vias == 0} {
      incr supply_faults
      puts "check: [$instance getName] [[$iterm getMTerm] getName] not reached by the grid"
    }
  }
}
record supply_faults $supply_faults

# =============================================================================
# Timing
# =============================================================================

# The flow extracts once, so both corners take the same wires.
read_spef -corner slow $results/6_final.spef
read_spef -corner fast $results/6_final.spef

foreach corner {slow fast} {
  record setup_slack_$corner [format %.3f [sta::worst_slack -corner [sta::find_corner $corner] -max]]
  record hold_slack_$corner [format %.3f [sta::worst_slack -corner [sta::find_corner $corner] -min]]
  report_checks -corner $corner -path_delay max -format full_clock_expanded > $out/setup_$corner.rpt
  report_checks -corner $corner -path_delay min -format full_clock_expanded > $out/hold_$corner.rpt
}

# =============================================================================
# Clock insertion
# =============================================================================

# The minimum input delay stands for a flip-flop of the same clock tree beyond
# the port, so it must not exceed the earliest clock at the flip-flops here.
# The SRAM macros are left out, because their data leaves the macro well over
# a nanosecond after their clock. The earliest arrival over both corners is
# that of the fast corner.
set register_clock_min {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  set library_cell [get_lib_cells -of_objects [get_cells -of_objects $pin]]
  if {[get_property $library_cell is_memory]} {
    continue
  }
  foreach edge {rise fall} {
    set arrival [get_property $pin arrival_min_$edge]
    if {$register_clock_min eq "" || $arrival < $register_clock_min} {
      set register_clock_min $arrival
    }
  }
}
record clock_latency_fast [format %.3f $register_clock_min]

set sdc_file [open $results/6_final.sdc]
set input_delays [regexp -all -inline -line {^set_input_delay ([-0-9.]+) .* -min } \
  [read $sdc_file]]
close $sdc_file
set input_mins {}
foreach {line delay} $input_delays {
  lappend input_mins $delay
}
record input_delay_min [format %.3f [tcl::mathfunc::max {*}$input_mins]]

# =============================================================================
# Port constraints
# =============================================================================

# A port that reaches logic must have a path of each kind, which it has only
# with both a minimum and a maximum delay. Inputs that drive nothing and
# outputs tied to a constant have no path and are counted apart.
proc is_constant_driver {iterm} {
  foreach mterm [[[$iterm getInst] getMaster] getMTerms] {
    if {[$mterm getSigType] eq "SIGNAL" && [$mterm getIoType] eq "INPUT"} {
      return 0
    }
  }
  return 1
}

set ports_timed    0
set ports_open     0
set ports_constant 0
foreach bterm [$block getBTerms] {
  set net [$bterm getNet]
  if {[$net getSigType] in {POWER GROUND CLOCK} || [llength [$net getITerms]] == 0} {
    continue
  }
  if {[$bterm getIoType] eq "OUTPUT"} {
    set drivers  0
    set constant 1
    foreach iterm [$net getITerms] {
      if {[$iterm isOutputSignal]} {
        incr drivers
        if {![is_constant_driver $iterm]} {
          set constant 0
        }
      }
    }
    if {$drivers > 0 && $constant} {
      incr ports_constant
      continue
    }
  }
  set port [get_ports [$bterm getName]]
  if {[$bterm getIoType] eq "INPUT"} {
    set direction -from
  } else {
    set direction -to
  }
  set timed 1
  foreach delay {max min} {
    if {[llength [find_timing_paths $direction $port -path_delay $delay]] == 0} {
      set timed 0
    }
  }
  if {$timed} {
    incr ports_timed
  } else {
    incr ports_open
    if {$ports_open <= 20} {
      puts "check: port without both delays [$bterm getName]"
    }
  }
}
record ports_timed $ports_timed
record ports_open $ports_open
record ports_constant $ports_constant

record complete 1
close $summary
