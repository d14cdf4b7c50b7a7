# =============================================================================
# signoff.tcl : routed design figures at each corner
# =============================================================================

set signoff_file   $::env(REPORTS_DIR)/6_signoff.rpt
set port_file      $::env(REPORTS_DIR)/6_port_delays.rpt
set block          [ord::get_db_block]

# Logic cells, without fillers, taps and other physical cells
set cells 0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] eq "CORE"} {
    incr cells
  }
}

# Signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}

# Violations left by the router
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
set drc -1
if {[file exists $drc_report]} {
  set handle [open $drc_report]
  set drc [regexp -all -line {^\s*violation type:} [read $handle]]
  close $handle
}

# Ports without any delay
check_setup -verbose -no_input_delay -no_output_delay > $port_file
set handle [open $port_file]
set port_lines [llength [lsearch -all -inline -not [split [read $handle] "\n"] {}]]
close $handle

# Ports missing a minimum or a maximum delay. check_setup passes a port that
# has only one of the two, so the constraints are written out and read back.
set sdc_file $::env(REPORTS_DIR)/6_signoff.sdc
write_sdc -no_timestamp $sdc_file
set handle [open $sdc_file]
foreach line [split [read $handle] "\n"] {
  if {![regexp {^set_(input|output)_delay\s} $line -> direction]} {
    continue
  }
  set kinds {}
  foreach kind {min max} {
    if {[regexp "\\s-$kind\\s" $line]} {
      lappend kinds $kind
    }
  }
  if {$kinds eq {}} {
    set kinds {min max}
  }
  if {[regexp {get_ports\s+\{([^\}]*)\}} $line -> names]
      || [regexp {get_ports\s+([^\]\s]+)\]} $line -> names]} {
    foreach name $names {
      foreach kind $kinds {
        set port_delay($direction,$kind,$name) 1
      }
    }
  }
}
close $handle

set clock_ports {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_ports [get_full_name $source]
  }
}

set handle [open $port_file a]
foreach bterm [$block getBTerms] {
  set name [$bterm getName]
  if {[$bterm getSigType] in {POWER GROUND} || $name in $clock_ports} {
    continue
  }
  set direction [expr {[$bterm getIoType] eq "OUTPUT" ? "output" : "input"}]
  foreach kind {min max} {
    if {![info exists port_delay($direction,$kind,$name)]} {
      puts $handle "no $kind $direction delay on $name"
      incr port_lines
    }
  }
}
close $handle

set out [open $signoff_file w]
puts $out [format "%-24s %s" design $::env(DESIGN_NAME)]
puts $out [format "%-24s %d" cells $cells]
puts $out [format "%-24s %d" unrouted_nets $unrouted]
puts $out [format "%-24s %d" drc_violations $drc]
puts $out [format "%-24s %d" port_delay_warnings $port_lines]
foreach corner $::env(CORNERS) {
  set scene [sta::find_corner $corner]
  foreach {kind path} {setup max hold min} {
    set slack [expr {[sta::worst_slack_scene $scene $path] * 1e12}]
    puts $out [format "%-24s %.1f" ${kind}_slack_$corner $slack]
  }
}
close $out
puts "signoff figures in $signoff_file"

# Worst ends of each check at each corner, with their start points
set paths_file $::env(REPORTS_DIR)/6_worst_paths.rpt
set out [open $paths_file w]
close $out
foreach corner $::env(CORNERS) {
  foreach path {max min} {
    set out [open $paths_file a]
    puts $out "== $corner $path"
    close $out
    report_checks -corner $corner -path_delay $path -group_path_count 10 -endpoint_path_count 1 \
      -format end -digits 1 >> $paths_file
    report_checks -corner $corner -path_delay $path -digits 1 >> $paths_file
  }
}
