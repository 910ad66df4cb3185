# Synthesis of one slice for the layout run, at the slow corner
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

read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {*}$env(SYNTH_LIBS)
read_lef $env(TECH_LEF)
read_lef $env(SC_LEF)
foreach lef $env(MACRO_LEFS) {
  read_lef $lef
}
read_rtl -top $top {*}$parameter_options {*}$includes {*}$files
set_thread_count $env(SYNTH_THREADS)

# Tie cells as the platform names them, one per constant pin
set_tie_cells -per_port -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}

# Registers keep their polarity for the equivalence check. Reset gates go
# where a cell would else hold an unknown value through reset, so that the
# netlist started from X leaves reset with known control outputs.
set_reset_inputs rst
set_reset_gates -where_needed
set_design_rules -same_polarity

read_sdc $sdc
synthesize -stages $outdir/stages

report_results
report_results > $outdir/results.txt
report_cell_usage > $outdir/cells.txt
report_memories > $outdir/memories.txt
report_checks -path_count 20 > $outdir/timing.txt
write_netlist -flat $outdir/$top.v
