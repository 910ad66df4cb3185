# Synthesis of one build at the slow corner
# Arguments: top, file list, INCLUSIVE value, SDC, output folder

lassign $argv top filelist inclusive sdc outdir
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

read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {*}$env(SYNTH_LIBS)
read_rtl -top $top -parameter INCLUSIVE=$inclusive {*}$includes {*}$files
set_thread_count $env(SYNTH_THREADS)

# Slices stay whole, so their flops can be counted
if {[info exists env(SYNTH_KEEP)] && $env(SYNTH_KEEP) ne ""} {
  set_keep_hierarchy {*}$env(SYNTH_KEEP)
}
set_reset_inputs rst
set_design_rules -same_polarity

read_sdc $sdc
synthesize -stages $outdir/stages

report_results
report_results > $outdir/results.txt
report_cell_usage > $outdir/cells.txt
report_checks -path_count 20 > $outdir/timing.txt
write_netlist $outdir/$top.v
