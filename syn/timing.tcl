# =============================================================================
# timing.tcl : setup and hold report of the synthesized netlist
# =============================================================================

define_corners WC BC
foreach lib $::env(WC_LIB_FILES) { read_liberty -corner WC $lib }
foreach lib $::env(BC_LIB_FILES) { read_liberty -corner BC $lib }
read_db $::env(TIMING_ODB)
read_sdc $::env(TIMING_SDC)

# Path groups by start and end point
set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_ni]]
group_path -name in2reg  -from $data_inputs -to [all_registers -data_pins]
group_path -name reg2out -from [all_registers -clock_pins] -to [all_outputs]
group_path -name in2out  -from $data_inputs -to [all_outputs]
group_path -name reg2reg -from [all_registers -clock_pins] -to [all_registers -data_pins]

# Worst slack per group, setup and hold, at both corners
foreach corner {WC BC} {
  puts "TIMING corner $corner"
  report_checks -corner $corner -path_delay max -group_path_count 1 -format end
  report_checks -corner $corner -path_delay min -group_path_count 1 -format end
}

# Ten worst setup paths at the slow corner
puts "TIMING worst setup paths, slow corner"
report_checks -corner WC -path_delay max -group_path_count 10 -endpoint_path_count 1 -digits 1

# Port sections for the boundary times of a layout run only, because they
# take hours on the whole block
if {![info exists ::env(TIMING_PORTS)]} { exit }

# Port-to-port paths of a unit, worst path from each input to each output bit
puts "TIMING port to port"
set input_names {}
foreach port $data_inputs {
  regsub {\[[0-9]+\]$} [get_full_name $port] {} name
  dict set input_names $name 1
}
foreach name [dict keys $input_names] {
  set ports [get_ports -quiet [list $name "$name\\\[*\\\]"]]
  foreach path [find_timing_paths -corner WC -path_delay max -from $ports -to [all_outputs] \
                  -group_path_count 100000 -endpoint_path_count 1 -unique_paths_to_endpoint] {
    regsub {\[[0-9]+\]$} [get_full_name [get_property $path endpoint]] {} target
    puts [format "THROUGH %s %s %.1f" $name $target [get_property $path slack]]
  }
}

# Worst slow-corner delay per port, for the boundary times of syn/port_budget.txt:
# from the clock at a register to each output, from each input to a register
puts "TIMING port delays"
set port_names {}
foreach port [concat $data_inputs [all_outputs]] {
  regsub {\[[0-9]+\]$} [get_full_name $port] {} name
  dict set port_names $name 1
}
foreach name [dict keys $port_names] {
  set ports [get_ports -quiet [list $name "$name\\\[*\\\]"]]
  if {[get_property [lindex $ports 0] direction] == "output"} {
    set paths [find_timing_paths -corner WC -path_delay max -from [all_registers -clock_pins] -to $ports]
    set kind OUT
  } else {
    set paths [find_timing_paths -corner WC -path_delay max -from $ports -to [all_registers -data_pins]]
    set kind IN
  }
  foreach path $paths {
    puts [format "PORT %s %s %.1f" $kind $name [get_property $path slack]]
  }
}
