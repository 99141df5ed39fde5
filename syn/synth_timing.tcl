foreach lef $env(STA_LEFS) {
  read_lef $lef
}
foreach lib $env(STA_LIBS) {
  read_liberty $lib
}
read_verilog $env(STA_NETLIST)
link_design $env(STA_TOP)
read_sdc $env(STA_SDC)

# worst and total slack of the clock group, failing endpoints and worst path by unit
proc clock_summary {label} {
  set wns 0.0
  set tns 0.0
  set count 0
  set failing [dict create]
  set worst [dict create]
  set path [dict create]
  foreach path_end [find_timing_paths -path_group clk -path_delay max -group_path_count 1000000 \
                      -endpoint_path_count 1 -slack_max 0] {
    set slack [get_property $path_end slack]
    set endpoint [get_full_name [get_property $path_end endpoint]]
    set unit [lindex [split $endpoint ./] 0]
    set tns [expr {$tns + $slack}]
    incr count
    dict incr failing $unit
    if {$slack < $wns} {
      set wns $slack
    }
    if {![dict exists $worst $unit] || $slack < [dict get $worst $unit]} {
      dict set worst $unit $slack
      dict set path $unit "[get_full_name [get_property $path_end startpoint]] -> $endpoint"
    }
  }
  puts [format "%s: clk group worst slack %.1f ps, total negative slack %.1f ps, failing endpoints %d" \
          $label $wns $tns $count]
  puts [format "%-24s %9s %11s  %s" unit endpoints worst_ps "worst path"]
  foreach unit [lsort -command {apply {{a b} {upvar worst w
      expr {[dict get $w $a] < [dict get $w $b] ? -1 : 1}}}} [dict keys $worst]] {
    puts [format "%-24s %9d %11.1f  %s" $unit [dict get $failing $unit] [dict get $worst $unit] \
            [dict get $path $unit]]
  }
}

# the asynchronous group is left to the layout, where the reset net is buffered
clock_summary "synthesized netlist"

# Yosys leaves nets with hundreds of loads unbuffered, which hides the logic paths behind
# wire-load delays, so the same summary is repeated after pre-placement gain buffering.
repair_design -pre_placement -buffer_gain 4.0
clock_summary "after pre-placement buffering"
report_checks -path_group clk -path_delay max -group_path_count 3 -fields {fanout} -digits 1
