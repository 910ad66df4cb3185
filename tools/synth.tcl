# Synthesis of one build at the slow corner, with timing and flops by unit
# Arguments: top, file list, INCLUSIVE value, SDC files, unit table, output folder

lassign $argv top filelist inclusive sdc_files unit_table outdir
file mkdir $outdir

# Read a file list: +incdir+, -f and source files
proc read_filelist {path includes_var files_var} {
  upvar $includes_var includes $files_var files
  set handle [open $path]
  set words [regsub -all -line {//.*$} [read $handle] {}]
  close $handle
  set nested 0
  foreach word $words {
    if {$nested} {
      read_filelist $word includes files
      set nested 0
    } elseif {$word eq "-f"} {
      set nested 1
    } elseif {[string match +incdir+* $word]} {
      foreach dir [lrange [split $word +] 2 end] {
        if {$dir ne ""} { lappend includes -include $dir }
      }
    } else {
      lappend files $word
    }
  }
}

# Unit table: name, where, builds and pattern, tab separated
proc read_units {path} {
  set handle [open $path]
  set units {}
  foreach line [split [read $handle] "\n"] {
    if {$line eq "" || [string index $line 0] eq "#"} { continue }
    set fields [split $line "\t"]
    if {[llength $fields] != 4} { error "unit table $path: bad line '$line'" }
    lappend units [lindex $fields 0] [lindex $fields 3]
  }
  close $handle
  return $units
}

proc unit_of {units name} {
  foreach {unit pattern} $units {
    if {[regexp -- $pattern $name]} { return $unit }
  }
  error "no unit matches $name"
}

# Slice or memory port instance that holds a name, else "-"
proc instance_of {name} {
  if {[regexp {^(g_[a-z_]+\[[0-9]+\])} $name -> instance]} { return $instance }
  return "-"
}

set includes {}
set files {}
read_filelist $filelist includes files
set units [read_units $unit_table]

read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {*}$env(SYNTH_LIBS)
read_rtl -top $top -parameter INCLUSIVE=$inclusive {*}$includes {*}$files
set_thread_count $env(SYNTH_THREADS)

# Slices stay whole, so their flops can be counted
if {[info exists env(SYNTH_KEEP)] && $env(SYNTH_KEEP) ne ""} {
  set_keep_hierarchy {*}$env(SYNTH_KEEP)
}
set_reset_inputs rst
set_design_rules -same_polarity

foreach sdc $sdc_files {
  read_sdc $sdc
}
synthesize -stages $outdir/stages

report_results
report_results > $outdir/results.txt
report_cell_usage > $outdir/cells.txt
report_estimate -path_count 4 > $outdir/estimate.txt
report_check_types > $outdir/check_types.txt
report_checks -path_count 20 > $outdir/timing.txt

# Endpoints by unit: register data pins, macro inputs other than clocks, and
# output ports
set endpoints [all_registers -data_pins]
foreach macro [get_cells -hierarchical -filter {is_macro == true}] {
  foreach pin [get_pins -of_objects $macro] {
    if {[get_property $pin direction] eq "input" && ![get_property $pin is_clock]} {
      lappend endpoints $pin
    }
  }
}
lappend endpoints {*}[all_outputs]

array set unit_pins {}
foreach pin $endpoints {
  lappend unit_pins([unit_of $units [get_full_name $pin]]) $pin
}

set timing $outdir/units_timing.txt
set handle [open $timing w]
close $handle
proc note {path text} {
  set handle [open $path a]
  puts $handle $text
  close $handle
}
foreach {unit pattern} $units {
  if {![info exists unit_pins($unit)]} {
    note $timing "== unit $unit: endpoints 0"
    continue
  }
  note $timing "== unit $unit: endpoints [llength $unit_pins($unit)]"
  report_checks -to $unit_pins($unit) -path_count 3 >> $timing
  note $timing "== failing endpoints of $unit"
  report_checks -to $unit_pins($unit) -slack_max 0 -format end -path_count 10000000 >> $timing
}
note $timing "== design"
report_worst_slack >> $timing
report_tns >> $timing

# Flops by unit and instance
array set flops {}
foreach cell [all_registers -cells] {
  if {[get_property $cell is_macro]} { continue }
  set name [get_full_name $cell]
  set key "[unit_of $units $name]\t[instance_of $name]"
  if {[info exists flops($key)]} {
    incr flops($key)
  } else {
    set flops($key) 1
  }
}
set handle [open $outdir/units_flops.txt w]
foreach key [lsort [array names flops]] {
  puts $handle "$key\t$flops($key)"
}
close $handle

write_netlist $outdir/$top.v
