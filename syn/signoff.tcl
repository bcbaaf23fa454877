# Sign-off figures of one routed unit: slack and clock insertion delay at both corners with the
# extracted parasitics, unrouted nets, cells and area
set results $env(DFY_RESULTS)
set lib_dir $env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib

define_corners slow fast
read_liberty -corner slow $lib_dir/sg13g2_stdcell_slow_1p08V_125C.lib
read_liberty -corner fast $lib_dir/sg13g2_stdcell_fast_1p32V_m40C.lib
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
set_propagated_clock [all_clocks]
read_spef -corner slow $results/6_final.spef
read_spef -corner fast $results/6_final.spef

# Slack
foreach corner {slow fast} {
  puts [format "signoff setup_%s %.3f" $corner [worst_slack -max -corner $corner]]
  puts [format "signoff hold_%s %.3f" $corner [worst_slack -min -corner $corner]]
}

# Clock insertion delay
# We take the rising clock arrival at every register clock pin, late at the slow corner and early at
# the fast corner, the ones the setup and hold checks use there.
set clock_pins [all_registers -clock_pins]
if {[llength $clock_pins] == 0} {
  error "no register clock pins"
}
foreach corner {slow fast} {
  set arrivals {}
  foreach pin $clock_pins {
    sta::redirect_string_begin
    report_arrival -scene $corner -digits 4 $pin
    set text [sta::redirect_string_end]
    if {![regexp {\(clk \^\) r ([-0-9.]+):([-0-9.]+)} $text -> early late]} {
      error "no rising clock arrival at [get_full_name $pin]: $text"
    }
    lappend arrivals [expr {$corner eq "slow" ? $late : $early}]
  }
  set arrivals [lsort -real $arrivals]
  set sum 0.0
  foreach arrival $arrivals {
    set sum [expr {$sum + $arrival}]
  }
  puts [format "signoff insertion_min_%s %.3f" $corner [lindex $arrivals 0]]
  puts [format "signoff insertion_mean_%s %.3f" $corner [expr {$sum / [llength $arrivals]}]]
  puts [format "signoff insertion_max_%s %.3f" $corner [lindex $arrivals end]]
}
puts "signoff clock_pins [llength $clock_pins]"

# Unrouted nets: a signal net with two or more pins and no wire
set block [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "signoff unrouted_nets $unrouted"

# Cells and area, fill and decap cells left out
set cells 0
set area 0.0
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[string match sg13g2_fill_* [$master getName]] ||
      [string match sg13g2_decap_* [$master getName]]} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]
puts "signoff cells $cells"
puts [format "signoff area_um2 %.0f" $area]
puts [format "signoff core_um2 %.0f" $core_area]
puts [format "signoff utilization %.3f" [expr {$area / $core_area}]]
