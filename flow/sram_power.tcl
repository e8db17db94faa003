# Run before the platform's PDN script of a block with SRAM macros: the macro names its supply
# pins vdd and gnd, which the platform's global connections do not match, so they are tied to
# the core's VDD and VSS here.
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^vdd$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^gnd$} -ground
