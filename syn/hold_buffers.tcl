# Hook before clock tree synthesis (PRE_CTS_TCL) for a piece whose macros take their write data
# straight from its ports. Each such bit needs hold buffers: its minimum input delay of 50 ps is
# less than the macro's own hold time of 50 ps with the 20 ps of hold uncertainty, so the repair
# needs about two buffers on every write-data bit. On a small piece that is more than the repair's
# default budget of buffers, a fifth of its instances, so this hook sets the budget to
# SF_HOLD_BUFFER_PERCENT for the repair after the clock tree. Nothing else of the repair changes.
rename repair_timing_helper sf_repair_timing_helper
proc repair_timing_helper {args} {
  sf_repair_timing_helper {*}$args -max_buffer_percent $::env(SF_HOLD_BUFFER_PERCENT)
}
