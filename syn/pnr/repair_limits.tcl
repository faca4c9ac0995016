# Hold repair limit of CTS and global routing
#
# Every input port has a minimum delay of 0, so each input path into a flop
# needs hold buffers against the clock tree's insertion delay. In a small unit
# that is more buffers than the resizer's default limit of 20% of the cells,
# and the flow stops. We let it add up to one buffer per cell.

if {[info procs orfs_repair_timing_helper] eq ""} {
  rename repair_timing_helper orfs_repair_timing_helper
  proc repair_timing_helper {args} {
    orfs_repair_timing_helper {*}$args -max_buffer_percent 100
  }
}
