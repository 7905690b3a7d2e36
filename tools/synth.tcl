# Synthesis at the slow corner with timing from the block's SDC
# gatesyn tools/synth.tcl FILE_LIST TOP SDC OUT_DIR [DEFINE..]

lassign $argv file_list top sdc out_dir
set defines [lrange $argv 4 end]
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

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

# Standard cells, then the macros, since the first library sets the time unit
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
               SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  read_liberty $lib_dir/asap7sc7p5t_$group
}
foreach macro [lsort [glob $lib_dir/fakeram*.lib]] {
  read_liberty $macro
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# The register files have no Liberty model, so they stay untimed black boxes
set boxes {fakeregfile_128x64 fakeregfile_32x46 fakeregfile_64x64}
foreach box $boxes {
  read_rtl -blackbox $box rtl/macros/$box.sv
}
foreach name $defines {
  read_rtl -define $name
}
read_rtl -top $top {*}$sources
link_design $top
read_sdc $sdc

synthesize -effort medium
file mkdir $out_dir
write_verilog $out_dir/$top.v
report_checks -path_count 10 > $out_dir/timing.rpt
report_design_area > $out_dir/area.rpt
report_cell_usage > $out_dir/cells.rpt
report_wns
report_tns
