# Synthesis of the top for the gate-level test, at the slow corner
# Arguments: top, file list, parameters (NAME=VALUE,..), SDC, output folder

lassign $argv top filelist parameters sdc outdir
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

set includes {}
set files {}
read_filelist $filelist includes files

set parameter_options {}
foreach assignment [split $parameters ,] {
  lappend parameter_options -parameter $assignment
}
foreach name $env(GATE_DEFINES) {
  lappend parameter_options -define $name
}

read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {*}$env(SYNTH_LIBS)
read_rtl -top $top {*}$parameter_options {*}$includes {*}$files
set_thread_count $env(SYNTH_THREADS)

# As in the layout run: registers keep their polarity, and reset gates go
# where a cell would else hold an unknown value through reset
set_reset_inputs rst
set_reset_gates -where_needed
set_design_rules -same_polarity

link_design $top

# The testbench's commit monitor reads these nets of each slice, so they
# keep their names in the flat netlist. A net that only the monitor reads is
# still removed unless the RTL keeps it under GATE_DEFINES.
set hook_nets {}
foreach pattern $env(GATE_HOOK_NETS) {
  set found [get_nets -hierarchical $pattern]
  puts "hook nets $pattern: [llength $found]"
  lappend hook_nets {*}$found
}
if {[llength $hook_nets] == 0} {
  error "no net matches GATE_HOOK_NETS"
}
set_dont_touch $hook_nets

read_sdc $sdc
synthesize

report_results
report_results > $outdir/results.txt
write_netlist -flat $outdir/$top.v
