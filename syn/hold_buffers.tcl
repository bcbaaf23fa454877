# Hold repair budget of the register bank
# Nearly every configuration flop holds its value through a feedback mux, and with the clock
# uncertainty and the flow's hold margin each of those short loops needs a hold buffer. That is more
# than the resizer's default budget of 20 % of the instances, so we raise the budget to 50 %.
rename repair_timing_helper dfy_stock_repair_timing_helper
proc repair_timing_helper {args} {
  dfy_stock_repair_timing_helper {*}$args -max_buffer_percent 50
}
