# Raise the resizer's buffer limit for every repair_timing call of the flow
if {[info commands mct_flow_repair_timing_helper] eq ""} {
  rename repair_timing_helper mct_flow_repair_timing_helper
  proc repair_timing_helper {args} {
    mct_flow_repair_timing_helper {*}$args -max_buffer_percent $::env(MCT_MAX_BUFFER_PERCENT)
  }
}
