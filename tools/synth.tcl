# Synthesis at the slow corner with timing from the block's SDC
# gatesyn tools/synth.tcl FILE_LIST TOP SDC OUT_DIR [DEFINE..]

lassign $argv file_list top sdc out_dir
set defines [lrange $argv 4 end]
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set threads 1
if {[info exists ::env(SYNTH_THREADS)]} {
  set threads $::env(SYNTH_THREADS)
}

# Source list, with nested lists and defines expanded
proc read_file_list {path sources_var defines_var} {
  upvar $sources_var sources
  upvar $defines_var defines
  set handle [open $path]
  set words {}
  foreach line [split [read $handle] "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    lappend words {*}$line
  }
  close $handle
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f"} {
      incr index
      read_file_list [lindex $words $index] sources defines
    } elseif {[string match +define+* $word]} {
      foreach name [lrange [split $word +] 2 end] {
        if {$name ne ""} { lappend defines $name }
      }
    } else {
      lappend sources $word
    }
  }
}

set sources {}
read_file_list $file_list sources defines

# Standard cells, then the macros, since the first library sets the time unit.
# The macro models of the platform are typical-corner only.
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
               SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  read_liberty $lib_dir/asap7sc7p5t_$group
}
foreach macro [lsort [glob $lib_dir/fakeram*.lib $lib_dir/fakeregfile*.lib]] {
  read_liberty $macro
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_thread_count $threads

foreach name $defines {
  read_rtl -define $name
}

# Parameters of the top (name=value), and modules left as black boxes for
# the glue of a netlist assembled unit by unit. Boxes are named by their
# parameters, so that the two engines are two boxes.
if {[info exists ::env(SYNTH_PARAMS)]} {
  foreach parameter $::env(SYNTH_PARAMS) {
    read_rtl -parameter $parameter
  }
}
if {[info exists ::env(SYNTH_BOXES)] && $::env(SYNTH_BOXES) ne ""} {
  foreach module $::env(SYNTH_BOXES) {
    read_rtl -blackbox $module
  }
  read_rtl -boxes_by_parameters
}
read_rtl -top $top {*}$sources

# For the table of cells by unit: optimized across unit borders as usual,
# then every cell is grouped into the module it came from
if {[info exists ::env(SYNTH_GROUP_UNITS)] && $::env(SYNTH_GROUP_UNITS)} {
  set_keep_hierarchy -all -across
}

link_design $top
read_sdc $sdc

# Inner stages guide the equivalence checker and leave the netlist as it is
file mkdir $out_dir
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES)} {
  synthesize -effort medium -stages $out_dir/stages
} else {
  synthesize -effort medium
}
write_verilog $out_dir/$top.v

# Worst slack and total negative slack of the endpoints that one clock captures
proc clock_slack {clock_name} {
  set worst 1e30
  set total 0.0
  set count 0
  set ends [all_registers -clock $clock_name -data_pins]
  foreach macro [get_cells -quiet -filter "is_macro == true" *] {
    set clocked 0
    foreach pin [get_pins -of_objects $macro -filter "is_register_clock == true"] {
      foreach clock [get_property $pin clocks] {
        if {[get_name $clock] eq $clock_name} { set clocked 1 }
      }
    }
    if {$clocked} {
      lappend ends {*}[get_pins -of_objects $macro -filter "direction == input"]
    }
  }
  set owned [dict create]
  foreach cell [all_registers -clock $clock_name -cells] {
    dict set owned [get_full_name $cell] 1
  }
  foreach port [all_outputs] {
    foreach cell [get_fanin -to $port -startpoints_only -only_cells] {
      if {[dict exists $owned [get_full_name $cell]]} {
        lappend ends $port
        break
      }
    }
  }
  foreach end $ends {
    set slack [get_property $end slack_max]
    if {$slack >= 1e29} { continue }
    incr count
    if {$slack < $worst} { set worst $slack }
    if {$slack < 0} { set total [expr {$total + $slack}] }
  }
  return [list $worst $total $count]
}

# Reports
report_checks -path_count 20 > $out_dir/timing.rpt
report_checks -path_count 100000 -slack_max 0 -format end > $out_dir/failing.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt
report_design_area > $out_dir/area.rpt
report_cell_usage > $out_dir/cells.rpt
report_results > $out_dir/results.rpt

set summary [open $out_dir/summary.rpt w]
puts $summary "top $top"
puts $summary "defines [join $defines { }]"
puts $summary [format "wns %.1f" [worst_slack]]
puts $summary [format "tns %.1f" [total_negative_slack]]
foreach clock [all_clocks] {
  set name [get_name $clock]
  lassign [clock_slack $name] worst total count
  puts $summary [format "clock %s period %.0f wns %.1f tns %.1f endpoints %d" \
    $name [get_property $clock period] $worst $total $count]
}
close $summary
report_wns
report_tns
