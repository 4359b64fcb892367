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
