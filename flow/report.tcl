# Timing and layout figures of a block, run by OpenROAD inside the flow's environment.
# OPAH_REPORT_STAGE synth: the netlist before placement; final: the routed block and its checks.
source $::env(SCRIPTS_DIR)/load.tcl

set stage $::env(OPAH_REPORT_STAGE)
set report_file $::env(OPAH_REPORT_FILE)
set lines {}
set failures {}

proc note {text} {
  global lines
  lappend lines $text
  puts $text
}

proc fail {text} {
  global failures
  lappend failures $text
  note "FAIL: $text"
}

# Cell stages on the data path: driving pins after the launching flop's output (the pin list runs
# from the endpoint back through the launching flop to the clock source).
proc path_levels {path_end} {
  global launch_clock_pins
  set levels 0
  foreach pin [[$path_end path] pins] {
    if {[dict exists $launch_clock_pins [get_full_name $pin]]} {
      return [expr {$levels - 1}]
    }
    if {[get_property $pin direction] eq "output" && ![$pin is_top_level_port]} {
      incr levels
    }
  }
  return $levels
}

proc worst_path {min_max corner endpoints} {
  set ends [find_timing_paths -path_delay $min_max -corner $corner -to $endpoints \
    -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
  if {[llength $ends] == 0} {
    fail "no constrained $min_max path at the $corner corner"
    return {}
  }
  return [lindex $ends 0]
}

# The path's startpoint: the launching flop's clock pin, or the input port.
proc launch_pin {path_end} {
  global launch_clock_pins
  set pins [[$path_end path] pins]
  foreach pin $pins {
    if {[dict exists $launch_clock_pins [get_full_name $pin]]} {
      return $pin
    }
  }
  return [lindex $pins end]
}

proc describe {label path_end} {
  set path [$path_end path]
  set pins [$path pins]
  set slack_ns [expr {[$path_end slack] * 1e9}]
  set arrival_ns [expr {[$path_end data_arrival_time] * 1e9}]
  note [format "%s: slack %.3f ns, arrival %.3f ns, %d cell levels" $label $slack_ns $arrival_ns \
    [path_levels $path_end]]
  note "  to   [get_full_name [lindex $pins 0]]"
  note "  from [get_full_name [launch_pin $path_end]]"
  return $slack_ns
}

# The flops' D and enable pins: all their timed inputs but the asynchronous clear and set.
proc flop_inputs {} {
  set async_pins [dict create]
  foreach pin [all_registers -async_pins] {
    dict set async_pins [get_full_name $pin] 1
  }
  set pins {}
  foreach pin [all_registers -data_pins] {
    if {![dict exists $async_pins [get_full_name $pin]]} {
      lappend pins $pin
    }
  }
  return $pins
}

if {$stage eq "synth"} {
  load_design 1_synth.odb 1_synth.sdc
  note "stage: synthesized netlist, ideal clock, no wire parasitics (before placement)"
  # Resets are still unbuffered here, so only the data pins of the flops and the output ports
  # are timed; the recovery and removal checks come with the placed design.
  set endpoints [concat [flop_inputs] [all_outputs]]
} elseif {$stage eq "final"} {
  load_design 6_final.odb 6_final.sdc
  set_propagated_clock [all_clocks]
  set spef $::env(RESULTS_DIR)/6_final.spef
  if {![file exists $spef]} {
    fail "no extracted parasitics ($spef)"
  } else {
    read_spef $spef
  }
  # The parasitics come from the flow's final report step; its log names the rules file OpenRCX
  # read (RCX-0435). flow/flow.mk passes the kit's nominal rules as OPAH_RCX_RULES.
  set kit_rules [expr {[info exists ::env(OPAH_RCX_RULES)] ? $::env(OPAH_RCX_RULES) : ""}]
  set extraction_log $::env(LOG_DIR)/6_report.log
  set rcx_rules ""
  if {[file exists $extraction_log]} {
    set handle [open $extraction_log r]
    regexp {RCX-0435\] Reading extraction model file (\S+)} [read $handle] -> rcx_rules
    close $handle
  }
  note "stage: routed block, propagated clock, parasitics extracted by OpenRCX with $rcx_rules"
  if {$rcx_rules eq ""} {
    fail "no extraction rules file named in $extraction_log"
  } elseif {$kit_rules eq "" || $rcx_rules ne $kit_rules} {
    fail "extraction rules are not the kit's nominal rules ($kit_rules)"
  }
  set endpoints [concat [all_registers -data_pins] [all_outputs]]
} else {
  error "OPAH_REPORT_STAGE must be synth or final"
}

set launch_clock_pins [dict create]
foreach pin [all_registers -clock_pins] {
  dict set launch_clock_pins [get_full_name $pin] 1
}

set block [ord::get_db_block]
set cells 0
set physical 0
foreach inst [$block getInsts] {
  set master [[$inst getMaster] getName]
  if {[regexp {__(tapvpwrvgnd|fill|decap|diode)} $master]} {
    incr physical
  } else {
    incr cells
  }
}
note "cells: $cells logic cells ($physical tap, fill, decap and diode cells besides)"
note "design area: [sta::format_area [rsz::design_area] 0] um^2"

# An endpoint without a constraint has no slack to report: the checks below list them.
sta::redirect_string_begin
check_setup -verbose -unconstrained_endpoints -multiple_clock -no_clock -loops -generated_clocks
set setup_check [string trim [sta::redirect_string_end]]
if {$setup_check ne ""} {
  note "constraint check:"
  foreach line [split $setup_check "\n"] {
    note "  $line"
  }
  fail "constraint check found unclocked, unconstrained or looping logic"
}

foreach corner {slow fast} {
  set setup_end [worst_path max $corner $endpoints]
  if {$setup_end ne {}} {
    if {[describe "setup, $corner corner" $setup_end] < 0} {
      fail "negative setup slack at the $corner corner"
    }
  }
  set hold_end [worst_path min $corner $endpoints]
  if {$hold_end ne {}} {
    if {[describe "hold, $corner corner" $hold_end] < 0} {
      fail "negative hold slack at the $corner corner"
    }
  }
}

# Paths a block reports on their own, whatever the overall worst path is (flow/<b>/report_paths.tcl,
# sourced here with the procedures above).
if {[info exists ::env(OPAH_REPORT_PATHS)] && $::env(OPAH_REPORT_PATHS) ne ""} {
  source $::env(OPAH_REPORT_PATHS)
}

note ""
note "worst setup path at the slow corner, in full:"
sta::redirect_string_begin
report_checks -path_delay max -corner slow -to $endpoints -format full_clock_expanded \
  -fields {fanout cap slew} -digits 3
set detail [sta::redirect_string_end]
foreach line [split $detail "\n"] {
  note $line
}

if {$stage eq "final"} {
  if {[design_is_routed]} {
    note "routing: every net routed"
  } else {
    fail "unrouted nets"
  }
  set route_metrics $::env(LOG_DIR)/5_2_route.json
  set drc_errors ""
  if {[file exists $route_metrics]} {
    set handle [open $route_metrics r]
    set text [read $handle]
    close $handle
    regexp {"detailedroute__route__drc_errors"\s*:\s*([0-9]+)} $text -> drc_errors
  }
  if {$drc_errors eq ""} {
    fail "no detailed-route DRC count in $route_metrics"
  } elseif {$drc_errors != 0} {
    fail "$drc_errors detailed-route DRC violations"
  } else {
    note "detailed-route DRC violations: 0"
  }
}

if {[llength $failures] == 0} {
  note "verdict: pass"
} else {
  note "verdict: fail ([llength $failures] findings)"
}
set handle [open $report_file w]
puts $handle [join $lines "\n"]
close $handle
