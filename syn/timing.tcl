foreach lib $env(LHN_LIBS) {
  read_liberty $lib
}
read_verilog $env(LHN_NETLIST)
link_design $env(LHN_TOP)
read_sdc $env(LHN_SDC)

# data pins only, because the reset net is not yet buffered
set sta_recovery_removal_checks_enabled 0

# report groups
set registers [all_registers]
group_path -name in2out -from [all_inputs] -to [all_outputs]
group_path -name in2reg -from [all_inputs] -to $registers
group_path -name reg2out -from $registers -to [all_outputs]
group_path -name reg2reg -from $registers -to $registers

report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -format end

# worst paths by start and end point
foreach group {reg2reg in2reg reg2out in2out} {
  foreach path [find_timing_paths -path_delay max -path_group $group -group_path_count 10 -endpoint_path_count 1] {
    puts [format "PATH %-8s %9.1f  %s -> %s" $group [get_property $path slack] \
      [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
  }
}

report_checks -path_delay max -group_path_count 3 -endpoint_path_count 1 -fields {fanout cap slew}
report_checks -path_delay min -group_path_count 5 -endpoint_path_count 1 -format end
report_tns

set setup [worst_slack -max]

# the synchronized reset is one unbuffered net until placement, so paths from
# the synchronizer are listed above but kept out of the figure below
set data_setup 1e9
foreach path [find_timing_paths -path_delay max -group_path_count 20 -endpoint_path_count 1] {
  set start [get_full_name [get_property $path startpoint]]
  if {![string match u_rst_sync.* $start]} {
    set data_setup [expr {min($data_setup, [get_property $path slack])}]
  }
}
puts [format "RESULT DATA setup %.1f ps, excluding the reset synchronizer" $data_setup]
set hold [worst_slack -min]
set verdict [expr {$setup < 0 || $hold < 0 ? "VIOLATED" : "MET"}]
puts [format "RESULT TIMING setup %.1f ps hold %.1f ps %s" $setup $hold $verdict]
