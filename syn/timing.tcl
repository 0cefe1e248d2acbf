foreach lib $env(LHN_LIBS) {
  read_liberty $lib
}
foreach netlist $env(LHN_NETLISTS) {
  read_verilog $netlist
}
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

# instance of the top module that a pin belongs to, "top" for a cell of the
# top module itself, or "port"
proc unit_of {name} {
  if {[regexp {^(u_[A-Za-z0-9_]+)[./]} $name -> unit]} {
    return $unit
  } elseif {[string first / $name] >= 0} {
    return top
  }
  return port
}

proc is_reset_start {name} {
  return [string match {u_rst_sync[./]*} $name]
}

# worst paths by start and end point
foreach group {reg2reg in2reg reg2out in2out} {
  foreach path [find_timing_paths -path_delay max -path_group $group -group_path_count 10 -endpoint_path_count 1] {
    puts [format "PATH %-8s %9.1f  %s -> %s" $group [get_property $path slack] \
      [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
  }
}

# The synchronized reset is one unbuffered net until placement, so paths that
# start at the synchronizer are listed above but kept out of the figures below.
set data_starts [all_inputs -no_clocks]
foreach reg $registers {
  if {![is_reset_start [get_full_name $reg]]} {
    lappend data_starts $reg
  }
}
set data_setup 1e9
set failing 0
set path_limit 2000
set worst_by_units [dict create]
foreach path [find_timing_paths -path_delay max -from $data_starts -group_path_count $path_limit -endpoint_path_count 1] {
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  set slack [get_property $path slack]
  set data_setup [expr {min($data_setup, $slack)}]
  if {$slack < 0} {
    incr failing
  }
  set key "[unit_of $start] -> [unit_of $end]"
  if {![dict exists $worst_by_units $key] || $slack < [lindex [dict get $worst_by_units $key] 0]} {
    dict set worst_by_units $key [list $slack $start $end]
  }
}

# worst data path for each pair of units, among the 2,000 worst endpoints of each group
foreach key [lsort [dict keys $worst_by_units]] {
  lassign [dict get $worst_by_units $key] slack start end
  puts [format "UNITS %-36s %9.1f  %s -> %s" $key $slack $start $end]
}

report_checks -path_delay max -group_path_count 3 -endpoint_path_count 1 -fields {fanout cap slew}
report_checks -path_delay min -group_path_count 5 -endpoint_path_count 1 -format end
report_tns

# instances and flops, macros counted apart
set flops 0
set macros [dict create]
set cells 0
foreach cell [get_cells -hierarchical *] {
  set lib_cell [get_property $cell ref_name]
  if {[string match fake* $lib_cell]} {
    dict incr macros $lib_cell
  } elseif {[get_property $cell is_hierarchical]} {
    continue
  } elseif {[string match *DFF* $lib_cell]} {
    incr flops
  }
  incr cells
}
puts [format "RESULT CELLS %d flops %d" $cells $flops]
foreach macro [lsort [dict keys $macros]] {
  puts [format "RESULT MACRO %s %d" $macro [dict get $macros $macro]]
}

set setup [worst_slack -max]
# the count stops at the number of endpoints examined
set failing_text [expr {$failing >= $path_limit ? "$path_limit or more" : $failing}]
puts [format "RESULT DATA setup %.1f ps, %s endpoints failing, excluding the reset synchronizer" \
  $data_setup $failing_text]
set hold [worst_slack -min]
set verdict [expr {$data_setup < 0 || $hold < 0 ? "VIOLATED" : "MET"}]
puts [format "RESULT TIMING setup %.1f ps hold %.1f ps %s" $setup $hold $verdict]
