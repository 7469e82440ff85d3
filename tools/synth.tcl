# ============================================================================
# synth.tcl : gatesyn synthesis on ASAP7 at the slow corner
# ============================================================================

# ============================================================================
# Settings
# ============================================================================

# Words other than the settings below are parameters of the top.  The
# optional stages=DIR asks for the inner stages that guide the equivalence
# check, reference=FILE for the RTL written as its reference, and
# blackboxes=A,B for modules kept as black boxes, one box for each set of
# parameters, and effort= the optimization effort (medium when not given).
array set setting {threads 1 depth 3 effort medium stages {} reference {} blackboxes {}}
set parameters {}
foreach word $argv {
  if {![regexp {^([A-Za-z_][A-Za-z0-9_]*)=(.*)$} $word -> name value]} {
    error "synth.tcl: not NAME=VALUE: $word"
  }
  if {$name in {top list sdc out platform threads depth effort stages reference blackboxes}} {
    set setting($name) $value
  } else {
    lappend parameters $name=$value
  }
}
foreach name {top list sdc out platform} {
  if {![info exists setting($name)]} {
    error "synth.tcl: $name=... is missing"
  }
}
file mkdir $setting(out)
set lib_dir $setting(platform)/lib/NLDM
set lef_dir $setting(platform)/lef

# ============================================================================
# Libraries: RVT cells at SS, macros as black boxes
# ============================================================================

foreach name {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
} {
  read_liberty $lib_dir/$name
}
set macro_libs [lsort [glob -directory $lib_dir fakeram*.lib fakeregfile*.lib]]
foreach lib $macro_libs {
  read_liberty $lib
}

read_lef -tech $lef_dir/asap7_tech_1x_201209.lef
read_lef -library $lef_dir/asap7sc7p5t_28_R_1x_220121a.lef
foreach lib $macro_libs {
  read_lef -library $lef_dir/[file rootname [file tail $lib]].lef
}
flow_source $setting(platform)/setRC.tcl

set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}
set_port_buffer BUFx2_ASAP7_75t_R
set_thread_count $setting(threads)

# ============================================================================
# Design
# ============================================================================

set sources {}
set list_file [open $setting(list)]
foreach line [split [read $list_file] \n] {
  regsub {//.*$} $line {} line
  set line [string trim $line]
  if {$line ne ""} {
    lappend sources $line
  }
}
close $list_file

set read_words [list -top $setting(top) -ignore_assertions]
foreach parameter $parameters {
  lappend read_words -parameter $parameter
}
foreach module [split $setting(blackboxes) ,] {
  lappend read_words -blackbox $module
}
if {$setting(blackboxes) ne ""} {
  lappend read_words -boxes_by_parameters
}
# A register that holds its complement cannot be paired with the RTL, so a
# netlist meant for the equivalence check keeps every register in polarity.
if {$setting(stages) ne ""} {
  set_design_rules -same_polarity
}

read_rtl {*}$read_words {*}$sources
set_reset_inputs rst_n

# The constraints pick the unit's clock figures by its name, as the layout
# flow's DESIGN_NAME gives it.
set ::env(DESIGN_NAME) $setting(top)
read_sdc $setting(sdc)
if {$setting(stages) ne ""} {
  file delete -force $setting(stages)
  synthesize -effort $setting(effort) -stages $setting(stages)
} else {
  synthesize -effort $setting(effort)
}
if {$setting(reference) ne ""} {
  write_reference -findings $setting(reference).findings $setting(reference)
}

# ============================================================================
# Reports
# ============================================================================

set out $setting(out)
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_memories > $out/memories.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -group_path_count 20 -format end > $out/worst_endpoints.txt
report_checks -path_count 1 > $out/worst_path.txt

# Endpoints are grouped by the first instance levels of their names, with
# array and generate indexes folded, so the eight slices share one group.
set endpoints [all_registers -data_pins]
foreach macro [get_cells -hierarchical -filter "is_macro == 1"] {
  foreach pin [get_pins -of_objects $macro -filter "direction == input"] {
    if {![get_property $pin is_register_clock]} {
      lappend endpoints $pin
    }
  }
}
array set unit_pins {}
foreach pin $endpoints {
  set levels [lrange [split [lindex [split [get_full_name $pin] /] 0] .] 0 end-1]
  set unit [join [lrange $levels 0 [expr {$setting(depth) - 1}]] .]
  regsub -all {\[[0-9]+\]} $unit {[*]} unit
  if {$unit eq ""} {
    set unit top
  }
  lappend unit_pins($unit) $pin
}
set unit_pins(outputs) [all_outputs]

set summary [open $out/units.txt w]
puts $summary [format "%-48s %10s %12s" unit endpoints worst_slack]
foreach unit [lsort [array names unit_pins]] {
  set worst 1e30
  foreach pin $unit_pins($unit) {
    set worst [expr {min($worst, [get_property $pin slack_max])}]
  }
  puts $summary [format "%-48s %10d %12.1f" $unit [llength $unit_pins($unit)] $worst]
  regsub -all {[^A-Za-z0-9_]+} $unit {_} file_name
  report_checks -path_count 3 -to $unit_pins($unit) > $out/paths_[string trim $file_name _].txt
}
close $summary

# ============================================================================
# Output ports
# ============================================================================

# Each output bit is traced back to its start points. A bit passes when one
# register (or macro) drives it through buffers and inverters alone, since
# the cells' flip-flops have an inverted output. A bit with no start point
# is a constant, and one wired from an output of a black box is a box bit.
# Everything else is logic after a register or an input.
proc output_class {port} {
  set starts [get_fanin -to $port -startpoints_only]
  if {[llength $starts] == 0} {
    return [list constant {}]
  }
  set names [lmap start $starts {get_full_name $start}]
  if {[llength $starts] > 1} {
    return [list logic $names]
  }
  set start [lindex $starts 0]
  if {[get_property $start is_port]} {
    return [list logic $names]
  }
  if {[get_property $start is_register_clock]} {
    set class register
  } elseif {[get_property $start direction] eq "output"} {
    set class box
  } else {
    return [list logic $names]
  }
  set source [get_full_name [get_cells -of_objects $start]]
  foreach cell [get_fanin -to $port -only_cells] {
    if {[get_full_name $cell] eq $source} {
      continue
    }
    if {![get_property $cell is_buffer] && ![get_property $cell is_inverter]} {
      return [list logic $names]
    }
  }
  return [list $class $names]
}

array set output_count {register 0 constant 0 box 0 logic 0}
set output_file [open $out/outputs.txt w]
foreach port [all_outputs] {
  lassign [output_class $port] class starts
  incr output_count($class)
  puts $output_file [format "%-10s %-40s %s" $class [get_full_name $port] [lrange $starts 0 3]]
}
close $output_file

# ============================================================================
# Run summary
# ============================================================================

# One line per figure, read by the summary of make synth. The worst path is
# taken from worst_path.txt, which reports the endpoint of least slack.
set figures [dict create top $setting(top) cells none registers none \
  worst_slack none start none end none memory_mb none]
set results_file [open $out/results.txt]
foreach line [split [read $results_file] \n] {
  if {[regexp {^cells ([0-9]+)} $line -> value]} {
    dict set figures cells $value
  } elseif {[regexp {^registers ([0-9]+)} $line -> value]} {
    dict set figures registers $value
  } elseif {[regexp {^worst slack (\S+)} $line -> value]} {
    dict set figures worst_slack $value
  } elseif {[regexp {^peak memory ([0-9]+)} $line -> value]} {
    dict set figures memory_mb $value
  }
}
close $results_file
set path_file [open $out/worst_path.txt]
foreach line [split [read $path_file] \n] {
  if {[regexp {^Endpoint (\S+),} $line -> value]} {
    dict set figures end $value
  } elseif {[regexp {^Startpoint (\S+),} $line -> value]} {
    dict set figures start $value
  }
}
close $path_file

# The layout estimate counts the wires, the clock tree and the buffers that
# layout puts on nets of high fan-out, which the slack above leaves out. Its
# paths are listed worst first.
dict set figures estimate_slack none
dict set figures estimate_start none
dict set figures estimate_end none
set estimate_file [open $out/estimate.txt]
foreach line [split [read $estimate_file] \n] {
  if {[regexp {^Path from (\S+) to (\S+): .*slack (\S+)$} $line -> from to value]} {
    if {[dict get $figures estimate_slack] eq "none" || $value < [dict get $figures estimate_slack]} {
      dict set figures estimate_slack $value
      dict set figures estimate_start $from
      dict set figures estimate_end $to
    }
  }
}
close $estimate_file

foreach class {register constant box logic} {
  dict set figures outputs_$class $output_count($class)
}
set summary [open $out/summary.txt w]
dict for {name value} $figures {
  puts $summary [format "%-18s %s" $name $value]
}
close $summary

write_netlist $out/$setting(top).v
