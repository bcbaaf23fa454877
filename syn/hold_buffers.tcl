# Hold repair budget of the register bank
# Its first layout stopped in clock-tree synthesis when hold repair reached the resizer's default budget of
# 20 % of the instances, with the worst endpoints at configuration and counter flops, so we raise the
# budget to 50 %.
rename repair_timing_helper dfy_stock_repair_timing_helper
proc repair_timing_helper {args} {
  dfy_stock_repair_timing_helper {*}$args -max_buffer_percent 50
}
