# FIGURES BY CORNER
# The flow's reports give the worst of the two corners only
foreach corner $::env(CORNERS) {
  puts [format "corner %s setup_ws %.1f setup_tns %.1f hold_ws %.1f hold_tns %.1f" $corner \
    [worst_slack -max -corner $corner] [total_negative_slack -max -corner $corner] \
    [worst_slack -min -corner $corner] [total_negative_slack -min -corner $corner]]
}

# REGISTERS AND WIRING
# The macros have clock pins, so they are left out of the register count
set flip_flops 0
foreach cell [all_registers -cells] {
  if {![string match fake* [get_property $cell ref_name]]} {
    incr flip_flops
  }
}
puts "flip_flops $flip_flops"
puts "wiring_faults [check_wiring]"
report_failing_paths -slack_max 0 -max_count 100 -file $::env(REPORTS_DIR)/6_failing_paths.json
