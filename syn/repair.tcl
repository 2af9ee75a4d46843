# Timing repair limits, sourced before the clock tree and global route steps

# The SRAM data and address pins need about 0.4 ns of hold at the fast corner,
# and a unit feeds them from input ports whose minimum delay is zero. Fixing
# those takes three or four delay buffers per pin, more than the default cap
# of 20% of the instance count, so the cap is raised.
if {[info commands ura_repair_timing] == ""} {
  rename repair_timing ura_repair_timing
  proc repair_timing {args} {
    ura_repair_timing -max_buffer_percent 60 {*}$args
  }
}
