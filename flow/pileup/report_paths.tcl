# The pile-up rejector's own report paths, sourced by flow/report.tcl: the line's read, from the
# write pointer through the read-address subtract and the read multiplexer into the read register,
# and the decide unit's registers (stamp count, blank, decision flags), reported on their own
# whatever the overall worst path is.
set read_ends {}
set decide_ends {}
foreach pin [flop_inputs] {
  set name [get_full_name $pin]
  if {[regexp {u_line\.u_ram\..*rd_data} $name]} {
    lappend read_ends $pin
  } elseif {[regexp {u_decide\.} $name]} {
    lappend decide_ends $pin
  }
}
if {[llength $read_ends] == 0 || [llength $decide_ends] == 0} {
  fail "no line read register or decide register found for the path report"
}
foreach corner {slow fast} {
  if {[llength $read_ends] > 0} {
    set read_end [worst_path max $corner $read_ends]
    if {$read_end ne {}} {
      describe "line read into the read register, setup, $corner corner" $read_end
    }
  }
  if {[llength $decide_ends] > 0} {
    set decide_end [worst_path max $corner $decide_ends]
    if {$decide_end ne {}} {
      describe "decide registers, setup, $corner corner" $decide_end
    }
  }
}
