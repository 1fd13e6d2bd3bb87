# Timing repair after clock tree synthesis and after global routing.
# Every input of a unit run takes a change at the clock edge, so each
# input-to-flop path needs about 70 ps of hold delay at the fast corner. The
# platform bars its hold buffers with every other cell under unit drive, and
# with plain buffers alone the repair stalls at the stock limit of 20% new
# instances. The repair may use HB2xp67 to HB4xp67 and add up to as many
# buffers as the design has instances.
set ::mtc_hold_buffers {HB2xp67_ASAP7_75t_R HB3xp67_ASAP7_75t_R HB4xp67_ASAP7_75t_R}

if {[llength [info procs ::repair_timing_stock]] == 0} {
  rename ::repair_timing_helper ::repair_timing_stock

  proc ::repair_timing_helper {args} {
    set cells [get_lib_cells -quiet [lmap cell $::mtc_hold_buffers { string cat */ $cell }]]
    unset_dont_use $cells
    repair_timing_stock -max_buffer_percent 100 {*}$args
    set_dont_use $cells
  }
}
