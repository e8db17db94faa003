# The discriminator's own report paths, sourced by flow/report.tcl: the s2 decision, from the slot
# through c(n) and the crossing test into the arming flops, and the divider's stages, one adder
# each, reported on their own whatever the overall worst path is.
set arming_ends {}
set divider_ends {}
foreach pin [flop_inputs] {
  set name [get_full_name $pin]
  if {[regexp {u_arming\.} $name]} {
    lappend arming_ends $pin
  } elseif {[regexp {u_divider\.g_stage\[[0-9]+\]} $name]} {
    lappend divider_ends $pin
  }
}
if {[llength $arming_ends] == 0 || [llength $divider_ends] == 0} {
  fail "no arming or divider stage register found for the path report"
}
foreach corner {slow fast} {
  if {[llength $arming_ends] > 0} {
    set arming_end [worst_path max $corner $arming_ends]
    if {$arming_end ne {}} {
      describe "s2 decision into the arming registers, setup, $corner corner" $arming_end
    }
  }
  if {[llength $divider_ends] > 0} {
    set divider_end [worst_path max $corner $divider_ends]
    if {$divider_end ne {}} {
      describe "divider stage, setup, $corner corner" $divider_end
    }
  }
}
