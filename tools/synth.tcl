# words of the command line
set parameters {}
set stages ""
set reset ""
set threads 1
set keep ""
set blackbox ""
foreach word $argv {
  set key [lindex [split $word =] 0]
  set value [string range $word [expr {[string length $key] + 1}] end]
  if {$key eq "param"} {
    lappend parameters $value
  } else {
    set $key $value
  }
}
file mkdir $out

# slow corner libraries
# the macros come last because the first library sets the units, and theirs are in ns
foreach group {AO INVBUF OA SEQ SIMPLE} {
  read_liberty [glob $platform/lib/NLDM/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*]
}
read_liberty [lsort [glob $platform/lib/NLDM/fakeram7_*.lib $platform/lib/NLDM/fakeregfile_*.lib]]
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# wires
read_lef -tech $platform/lef/asap7_tech_1x_201209.lef
read_lef [glob $platform/lef/asap7sc7p5t_28_R_1x_*.lef]
read_lef [lsort [glob $platform/lef/fakeram7_*.lef $platform/lef/fakeregfile_*.lef]]
flow_source $platform/setRC.tcl

# sources
set read_options [list -top $top]
set sources {}
set list_file [open $files]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
    continue
  }
  if {[string match "+incdir+*" $line]} {
    foreach dir [lrange [split $line +] 2 end] {
      if {$dir ne ""} {
        lappend read_options -include $dir
      }
    }
  } else {
    lappend sources $line
  }
}
close $list_file
foreach module [split $blackbox ,] {
  lappend read_options -blackbox $module
}
foreach parameter $parameters {
  lappend read_options -parameter $parameter
}

set_thread_count $threads
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}
set_port_buffer BUFx2_ASAP7_75t_R
set_design_rules -same_polarity
if {$reset ne ""} {
  set_reset_inputs $reset
}
if {$keep ne ""} {
  set_keep_hierarchy -ports [split $keep ,]
}
read_rtl {*}$read_options $sources
read_sdc $sdc

if {$stages ne ""} {
  synthesize -stages $stages
} else {
  synthesize
}

# reports
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_memories > $out/memories.txt
report_estimate -path_count 20 > $out/estimate.txt
report_wns -max > $out/wns.txt
report_tns -max >> $out/wns.txt
report_wns -min >> $out/wns.txt
report_checks -path_delay max -group_path_count 20 -format end > $out/setup_ends.txt
report_checks -path_delay max -path_count 10 > $out/setup_paths.txt
report_checks -path_delay min -path_count 5 > $out/hold_paths.txt

write_netlist $out/$top.v
