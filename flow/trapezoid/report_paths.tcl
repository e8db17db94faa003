# The trapezoidal filter's own report paths, sourced by flow/report.tcl: the worst path into each
# pipeline stage's registers at the slow corner, whatever the overall worst path is. The last
# stage (the s accumulator's 3:2 row and adder, and both scales hanging off it) is the longest
# logic of the block; the s2 stage is the pole-zero multiply, the s1 stage the comb.
set stage_patterns [dict create \
  "s stage: accumulator s" {^u_accum\.accum_s_q} \
  "s stage: trapezoid scale" {^u_trap_scale\.} \
  "s stage: energy scale" {^u_energy_scale\.} \
  "p stage: accumulator p" {^u_accum\.accum_p_q} \
  "p stage: pole-zero multiply" {^u_pz_mult\.mult_md_s3} \
  "comb stage: d" {^u_comb\.comb_d_s2}]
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
