# Words: OUT_DIR FILE_LIST SDC TOP NUM_CHANNELS RESET DONT_USE_PATTERNS LIBERTY_FILES..
lassign $argv out_dir file_list sdc_file top num_channels reset dont_use
set liberty_files [lrange $argv 7 end]

# FILE LIST
# A nested list (-F) counts its paths from its own folder.
proc read_file_list {path} {
  set folder [file dirname [file normalize $path]]
  set channel [open $path r]
  set text [read $channel]
  close $channel
  set sources {}
  foreach line [split $text "\n"] {
    set line [string trim [regsub {//.*$|#.*$} $line ""]]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^-F\s+(\S+)$} $line -> nested]} {
      lappend sources {*}[read_file_list [file join $folder $nested]]
    } elseif {[string index $line 0] in {- +}} {
      error "$path: option '$line' is not supported in a file list"
    } else {
      lappend sources [file join $folder $line]
    }
  }
  return $sources
}

# LIBRARIES
# The first library sets the time unit, so the macro libraries must come last.
read_liberty {*}$liberty_files
foreach pattern $dont_use {
  set_dont_use -quiet $pattern
}

# DESIGN
read_rtl -top $top -parameter NUM_CHANNELS=$num_channels {*}[read_file_list $file_list]
set_design_rules -same_polarity
set_reset_inputs $reset
read_sdc $sdc_file
if {[info exists ::env(DH_SYNTH_AIM)] && $::env(DH_SYNTH_AIM) ne ""} {
  set_layout_estimate -figures [list aim $::env(DH_SYNTH_AIM)]
}
# The inner stages guide the equivalence check and leave the netlist as it is
synthesize -dump wopt=$out_dir/words.v -stages $out_dir/stages

# REPORTS
write_netlist $out_dir/netlist.v
report_results > $out_dir/results.txt
report_cell_usage -flat > $out_dir/cells.txt
report_memories > $out_dir/memories.txt
report_estimate > $out_dir/estimate.txt
report_checks -path_count 10 -group_path_count 10 > $out_dir/timing.txt

# FIGURES
# A plain key and value per line, so the summary reads no report of the tool itself.
set figures [open $out_dir/figures.txt w]

# Macros have clock pins too, so they are taken out of the register count
set registers {}
foreach cell [all_registers -cells] {
  if {![get_property $cell is_macro]} {
    lappend registers $cell
  }
}
puts $figures "flip_flops [llength $registers]"
array set per_instance {}
foreach cell $registers {
  set name [get_full_name $cell]
  set instance [expr {[string first . $name] > 0 ? [lindex [split $name .] 0] : "(top)"}]
  incr per_instance($instance)
}
foreach instance [lsort [array names per_instance]] {
  puts $figures "flip_flops_in $instance $per_instance($instance)"
}

set area 0.0
array set macros {}
foreach cell [get_cells *] {
  set area [expr {$area + [get_property $cell area]}]
  if {[get_property $cell is_macro]} {
    incr macros([get_property $cell ref_name])
  }
}
puts $figures [format "area_um2 %.1f" $area]
foreach macro [lsort [array names macros]] {
  puts $figures "macro $macro $macros($macro)"
}

set period [get_property [lindex [all_clocks] 0] period]
puts $figures "clock_period_ps $period"

# Latest paths by the estimate of the layout, which buffers wide nets and adds the clock tree
set channel [open $out_dir/estimate.txt r]
set estimate [read $channel]
close $channel
set estimated_worst {}
foreach {line from to slack} [regexp -all -inline -line {^Path from (\S+) to (\S+): .*, slack (-?[0-9.]+)$} $estimate] {
  puts $figures "estimated_path $slack $from $to"
  if {$estimated_worst eq {} || $slack < $estimated_worst} {
    set estimated_worst $slack
  }
}
if {$estimated_worst ne {}} {
  puts $figures "estimated_setup_slack_ps $estimated_worst"
}

# Unrepaired netlist: ideal clock, wide nets not yet buffered
puts $figures "worst_setup_slack_ps [worst_slack -max]"
puts $figures "total_negative_slack_ps [total_negative_slack -max]"

# Worst endpoints: register data pins and output ports
set endpoints {}
foreach pin [concat [all_registers -data_pins] [all_outputs]] {
  set slack [get_property $pin slack_max]
  if {$slack < 0} {
    lappend endpoints [list $slack [get_full_name $pin]]
  }
}
puts $figures "failing_endpoints [llength $endpoints]"
foreach entry [lrange [lsort -real -index 0 $endpoints] 0 9] {
  puts $figures [format "failing_endpoint %.1f %s" {*}$entry]
}
close $figures
