# The shaper's own report paths, sourced by flow/report.tcl: the closing path of every section.
# The closing sum of each section ends in its y1 feedback register: the block's one
# single-cycle loop, reported on its own whatever the overall worst path is.
set closing_ends [dict create]
foreach pin [flop_inputs] {
  set name [get_full_name $pin]
  if {[regexp {g_section\[([0-9]+)\]\.u_biquad.*state_y1_q} $name -> section]} {
    dict lappend closing_ends $section $pin
  }
}
if {[dict size $closing_ends] == 0} {
  fail "no section y1 register found for the closing-path report"
}
foreach section [lsort -integer [dict keys $closing_ends]] {
  set closing_end [worst_path max slow [dict get $closing_ends $section]]
  if {$closing_end ne {}} {
    describe "closing path of section $section, setup, slow corner" $closing_end
  }
}

