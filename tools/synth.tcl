# Synthesis with timing and cell reports
#
# Settings come from the environment, which tools/flow.mk fills:
# SYNTH_TOP, SYNTH_LIBS, SYNTH_DONT_USE, SYNTH_LIST, SYNTH_PARAMS, SYNTH_SDC,
# SYNTH_THREADS, SYNTH_OUT, SYNTH_KEEP and SYNTH_PATHS.

proc setting {name {default ""}} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  if {$default eq ""} {
    error "synth.tcl: $name is not set"
  }
  return $default
}

# Read a file list: sources, include folders and nested -F lists
proc read_list {path} {
  set folder [file dirname $path]
  set handle [open $path r]
  set text [read $handle]
  close $handle
  set words {}
  foreach line [split $text "\n"] {
    regsub {//.*$} $line "" line
    regsub {#.*$} $line "" line
    foreach word $line {
      lappend words $word
    }
  }
  set sources {}
  set includes {}
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-F" || $word eq "-f"} {
      incr index
      set nested [file join $folder [lindex $words $index]]
      lassign [read_list $nested] more_sources more_includes
      lappend sources {*}$more_sources
      lappend includes {*}$more_includes
    } elseif {[string match "+incdir+*" $word]} {
      foreach dir [split [string range $word 8 end] "+"] {
        if {$dir ne ""} {
          lappend includes [file normalize [file join $folder $dir]]
        }
      }
    } else {
      lappend sources [file normalize [file join $folder $word]]
    }
  }
  return [list $sources $includes]
}

set top [setting SYNTH_TOP]
set out [setting SYNTH_OUT]
set threads [setting SYNTH_THREADS 1]
set paths [setting SYNTH_PATHS 200]
file mkdir $out

# Libraries, the first of which sets the time unit
set_thread_count $threads
foreach lib [setting SYNTH_LIBS] {
  read_liberty $lib
}
set_dont_use -quiet [setting SYNTH_DONT_USE]

# Sources and parameters
lassign [read_list [setting SYNTH_LIST]] sources includes
set options [list -top $top]
foreach dir [lsort -unique $includes] {
  lappend options -include $dir
}
if {[info exists ::env(SYNTH_PARAMS)]} {
  foreach param $::env(SYNTH_PARAMS) {
    if {![regexp {^-G(\w+)=(.+)$} $param -> name value]} {
      error "synth.tcl: cannot read parameter $param"
    }
    lappend options -parameter $name=$value
  }
}
read_rtl {*}$options {*}$sources

# Keep the module borders for the per-module counts, with logic optimised
# across them so that the netlist stays close to a flat build.
if {[setting SYNTH_KEEP 0] eq "1"} {
  set_keep_hierarchy -all -across
}
set_design_rules -same_polarity

read_sdc [setting SYNTH_SDC]
synthesize

# Reports
puts "synth.tcl: writing reports to $out"
report_results > $out/results.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -path_count $paths -slack_max 0 -format end > $out/failing_ends.txt
report_checks -path_count 20 -slack_max 0 > $out/failing_paths.txt
report_cell_usage > $out/cell_usage.txt
write_netlist $out/${top}_net.v
puts "synth.tcl: done"
