# An input that drives a RAM macro's data pin gets a hold buffer per bit,
# because its minimum input delay is taken from the ideal clock while the
# macro's clock comes through the tree. Those can pass the repair's default
# limit of 20% of the instances, so the limit is raised.
rename repair_timing_helper stock_repair_timing_helper
proc repair_timing_helper { args } {
  stock_repair_timing_helper -max_buffer_percent 100 {*}$args
}
