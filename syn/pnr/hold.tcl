# Hold buffer limit

# Pass a higher buffer limit to every repair_timing of the step. The default
# of 20% of the instances stops hold repair with an error on modules whose
# ports mostly feed flops straight, because each such input needs its own delay.
rename repair_timing_helper msl_repair_timing_helper
proc repair_timing_helper {args} {
  msl_repair_timing_helper {*}$args -max_buffer_percent $::env(MSL_HOLD_BUFFERS)
}
