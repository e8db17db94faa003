# The baseline restorer's own report paths, sourced by flow/report.tcl: the worst path into each
# pipeline stage's registers at the slow corner, whatever the overall worst path is. The window's
# registers close the only loop (S + x - x', then the shift to b); the read register takes the
# macro's read data, which comes after the falling edge; the gate compares the s1 sample with b.
# Synthesis names the sum and baseline registers after the window's output ports they drive.
set stage_patterns [dict create \
  "window: read register (macro data)" {^u_window\.window_rd_word_q} \
  "window: running sum" {^u_window\.window_(sum_q|all_sum)\[} \
  "window: baseline" {^u_window\.window_(baseline_q|all_baseline)\[} \
  "gate: hold counter" {^u_gate\.gate_hold_q} \
  "line: decision slot" {^u_guard\.guard_s2_} \
  "restore: output registers" {^u_restore\.out_}]
set stage_ends [dict create]
foreach pin [flop_inputs] {
  set name [get_full_name $pin]
  dict for {label pattern} $stage_patterns {
    if {[regexp $pattern $name]} {
      dict lappend stage_ends $label $pin
    }
  }
}
dict for {label pattern} $stage_patterns {
  if {![dict exists $stage_ends $label]} {
    fail "no register found for the report of the $label"
    continue
  }
  set stage_end [worst_path max slow [dict get $stage_ends $label]]
  if {$stage_end ne {}} {
    describe "$label, setup, slow corner" $stage_end
  }
}
