# The 60 ps hold uncertainty leaves most short register-to-register paths
# below zero at the fast corner, more than the default buffer allowance of
# hold repair covers, so hold is repaired once more here with a larger one.
# Reaching that allowance is not fatal here, since the final report still
# fails every hold path that remains.
if {[catch {repair_timing -hold -hold_margin 5 -max_buffer_percent 100 -verbose} message]} {
  puts "hold repair stopped: $message"
}
detailed_placement
check_placement
