# =============================================================================
# synth.tcl : gatesyn synthesis of the block or one unit
# =============================================================================

# Words after the script name are option and value pairs (see synth.mk)
array set opt {
  threads   2
  build     NNQ_CFG_DEFAULT
  macro     NNQ_BUILD
  params    {}
  keep      {}
  once      {}
  keep_size 0
  paths     20
  effort    medium
  blackbox  {}
}
array set opt $argv

foreach name {root out top filelist sdc libs dont_use} {
  if {![info exists opt($name)]} {
    error "synth.tcl: option $name is missing"
  }
}

# -----------------------------------------------------------------------------
# File list
# -----------------------------------------------------------------------------

# Paths in a list count from the repository root, as for the simulator and lint
proc expand_list {root path} {
  set files {}
  set handle [open [file join $root $path]]
  set words [regsub -all {//[^\n]*|#[^\n]*} [read $handle] {}]
  close $handle

  set nested 0
  foreach word $words {
    if {$word eq "-f"} {
      set nested 1
    } elseif {$nested} {
      lappend files {*}[expand_list $root $word]
      set nested 0
    } else {
      lappend files [file join $root $word]
    }
  }
  return $files
}

set sources [expand_list $opt(root) $opt(filelist)]

# Units present in the sources, for the hierarchy that is kept
set modules {}
foreach source $sources {
  set handle [open $source]
  foreach {- name} [regexp -all -inline -line {^\s*module\s+(\w+)} [read $handle]] {
    lappend modules $name
  }
  close $handle
}

proc present {names modules top} {
  set found {}
  foreach name $names {
    if {$name in $modules && $name ne $top} {
      lappend found $name
    }
  }
  return $found
}

set kept [present [split $opt(keep) ", "] $modules $opt(top)]
set once [present $opt(once) $modules $opt(top)]

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------

foreach lib $opt(libs) {
  read_liberty $lib
}
set_dont_use $opt(dont_use)

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

set rtl_options [list -top $opt(top) -define $opt(macro)=$opt(build)]
foreach param $opt(params) {
  lappend rtl_options -parameter $param
}

# Boxes are named by their parameters, so each set of values is its own box.
# The list comes separated by commas, to pass as one word through make.
set boxes [split $opt(blackbox) ,]
foreach box $boxes {
  lappend rtl_options -blackbox $box
}
if {[llength $boxes]} {
  lappend rtl_options -boxes_by_parameters
}
read_rtl {*}$rtl_options $sources

set_reset_inputs rst_n
# Carry-save trees and split adders written out in the RTL are read back as
# sums, so that their carry networks are built for the clock like any other
set_design_rules -same_polarity -rebuild {adders chains}

if {[llength $kept]} {
  set_keep_hierarchy $kept
}

# Modules kept beside the boxes of a glue layout keep the ports of the text,
# so that no cell of theirs moves into the glue across their borders
if {[info exists opt(keep_ports)]} {
  set kept_ports [present [split $opt(keep_ports) ", "] $modules $opt(top)]
  if {[llength $kept_ports]} {
    set_keep_hierarchy -ports $kept_ports
  }
}

# Slices built once for all their places, which keeps the full build in memory
if {[llength $once]} {
  set_keep_hierarchy -ports $once
}
if {$opt(keep_size) > 0} {
  set_keep_hierarchy -all -min_size $opt(keep_size)
}

set_thread_count $opt(threads)
read_sdc $opt(sdc)

# A share of the period under 1 builds the paths for less than the clock, so
# that layout has time in hand to pad the short paths from the inputs for hold
if {[info exists opt(aim)]} {
  set_layout_estimate -figures [list aim $opt(aim)]
}

# -----------------------------------------------------------------------------
# Synthesis and results
# -----------------------------------------------------------------------------

file mkdir $opt(out)

# Inner stages guide the equivalence check and leave the netlist as it is
set synth_options [list -effort $opt(effort)]
if {[info exists opt(stages)]} {
  lappend synth_options -stages $opt(stages)
}

# Without the rewrites that are hardest to prove, for units whose proof did
# not end in its budget
if {[info exists opt(checkable)] && $opt(checkable)} {
  lappend synth_options -provable
}
synthesize {*}$synth_options
write_netlist $opt(out)/$opt(top).v

report_results                               > $opt(out)/results.txt
report_cell_usage                            > $opt(out)/cell_usage.txt
report_wns -digits 1                         > $opt(out)/wns.txt
report_tns -digits 1                         > $opt(out)/tns.txt
report_checks -path_count 5 -digits 1        > $opt(out)/paths.txt
report_estimate -path_count 4                > $opt(out)/estimate.txt

# Worst paths of distinct register pairs, bit indexes dropped
proc distinct_paths {file count args} {
  report_checks -format end -digits 1 {*}$args > $file
  set handle [open $file]
  set report [read $handle]
  close $handle

  set found {}
  set seen {}
  foreach line [split $report "\n"] {
    if {![regexp {^Endpoint (\S+), slack (\S+), from (\S+)} $line - end slack start]} {
      continue
    }
    set key [regsub -all {\[\d+\]|\$\S*} "$start $end" {}]
    if {$key ni $seen} {
      lappend seen $key
      lappend found [format "%10s  %-70s %s" $slack $end $start]
    }
    if {[llength $found] >= $count} {
      break
    }
  }
  return $found
}

# Paths 0 leaves the list out, which takes longer than the synthesis itself
# on a build of several million cells
set worst [open $opt(out)/worst_paths.txt w]
puts $worst [format "%10s  %-70s %s" slack endpoint startpoint]
if {$opt(paths) > 0} {
  puts $worst [join [distinct_paths $opt(out)/endpoints.txt $opt(paths) -path_count 2000] "\n"]
}

# The same for each kept instance, named by the part before its slash
set instances {}
if {$opt(paths) > 0} {
  foreach cell [all_registers -cells] {
    set name [get_full_name $cell]
    if {[regexp {^([^/]+)/} $name - instance] && $instance ni $instances} {
      lappend instances $instance
    }
  }
}
foreach instance [lsort $instances] {
  puts $worst "\n$instance"
  set paths [distinct_paths $opt(out)/endpoints_unit.txt 5 -to [get_cells $instance/*] -path_count 500]
  puts $worst [join $paths "\n"]
}
close $worst

# Cells and area of each kept module, with the modules kept inside it
set handle [open $opt(out)/cell_usage.txt]
set lines [split [read $handle] "\n"]
close $handle

set order {}
foreach line $lines {
  if {[regexp {^=== design hierarchy ===} $line]} {
    unset -nocomplain module
  } elseif {[regexp {^=== (\S+) ===} $line - name]} {
    set module $name
    lappend order $module
    set own($module) {0 0.0}
    set children($module) {}
  } elseif {![info exists module]} {
    continue
  } elseif {[regexp {^\s*(\d+)\s+([\d.]+)\s+cells$} $line - cells area]} {
    set own($module) [list $cells $area]
  } elseif {[regexp {^\s*(\d+)\s+-\s+(\S+)$} $line - count child]} {
    lappend children($module) $child $count
  }
}

proc module_total {name} {
  upvar own own children children
  lassign $own($name) cells area
  foreach {child count} $children($name) {
    if {[info exists own($child)]} {
      lassign [module_total $child] child_cells child_area
      set cells [expr {$cells + $count * $child_cells}]
      set area  [expr {$area + $count * $child_area}]
    }
  }
  return [list $cells $area]
}

set summary [open $opt(out)/units.txt w]
puts $summary [format "%-40s %10s %12s" module cells area]
foreach module $order {
  lassign [module_total $module] cells area
  puts $summary [format "%-40s %10d %12.1f" [string trimleft $module \\] $cells $area]
}
close $summary
