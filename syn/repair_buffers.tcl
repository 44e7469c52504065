# Repair without the buffer cap

# Lift the cap of the flow's repair calls in clock-tree synthesis and global routing. The piece
# needs thousands of hold buffers on its input-port paths, and the default cap of 20 % of the
# instances stopped clock-tree synthesis with RSZ-0060.
rename repair_timing_helper capped_repair_timing_helper

proc repair_timing_helper { args } {
  capped_repair_timing_helper {*}$args -max_buffer_percent 100
}
