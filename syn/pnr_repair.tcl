# Every output must hold for 94 ps after the clock edge, and a flop drives an output in about
# 64 ps at the fast corner, so each output bit takes hold buffers. A unit with wide outputs
# needs more of them than the repairer adds by default (20% of the instances).
#
# Hold is repaired against global-route parasitics, and the detailed routing and the final
# extraction can take some of it back, so it is repaired to a margin of 20 ps at each corner.
if {[info procs orfs_repair_timing_helper] eq ""} {
  rename repair_timing_helper orfs_repair_timing_helper
  proc repair_timing_helper {args} {
    orfs_repair_timing_helper -max_buffer_percent 100 -hold_margin 20 {*}$args
  }
}
