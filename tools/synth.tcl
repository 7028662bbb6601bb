# Synthesis of one top for IHP SG13G2, run as: gatesyn tools/synth.tcl key=value ..

# Arguments
# Keys that may repeat collect into lists. A key we don't know stops the run,
# so a misspelt setting is never dropped without a word.
set single_keys {top filelist sdc out stages threads reset tie_high tie_low effort}
set list_keys {lib lef tech_lef dont_use keep}
foreach key $list_keys {
  set setting($key) {}
}
foreach word $argv {
  if {![regexp {^([a-z_]+)=(.*)$} $word -> key value]} {
    error "synth.tcl: argument '$word' is not key=value"
  }
  if {[lsearch -exact $single_keys $key] >= 0} {
    set setting($key) $value
  } elseif {[lsearch -exact $list_keys $key] >= 0} {
    lappend setting($key) $value
  } else {
    error "synth.tcl: unknown key '$key'"
  }
}
foreach key {top filelist sdc out} {
  if {![info exists setting($key)] || $setting($key) eq ""} {
    error "synth.tcl: $key= is required"
  }
}
if {[llength $setting(lib)] == 0} {
  error "synth.tcl: at least one lib= is required"
}

# File list
# Reads the subset of the usual simulator list syntax that the project uses.
# Anything else is an error rather than a guess.
set sources {}
set include_dirs {}
set defines {}
set library_files {}
set library_dirs {}

proc expand_env {text} {
  while {[regexp {\$\{?([A-Za-z_][A-Za-z0-9_]*)\}?} $text match name]} {
    if {![info exists ::env($name)]} {
      error "synth.tcl: environment variable $name in a file list is not set"
    }
    set at [string first $match $text]
    set text [string replace $text $at [expr {$at + [string length $match] - 1}] $::env($name)]
  }
  return $text
}

proc read_file_list {path} {
  if {![file isfile $path]} {
    error "synth.tcl: file list $path not found"
  }
  set channel [open $path r]
  set text [read $channel]
  close $channel
  set list_dir [file dirname $path]
  set words {}
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    regsub {^\s*#.*$} $line {} line
    foreach word [regexp -all -inline {\S+} $line] {
      lappend words [expand_env $word]
    }
  }
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f"} {
      read_file_list [lindex $words [incr index]]
    } elseif {$word eq "-F"} {
      read_file_list [file join $list_dir [lindex $words [incr index]]]
    } elseif {[regexp {^\+incdir\+(.+)$} $word -> dirs]} {
      foreach dir [split [string trimright $dirs +] +] {
        lappend ::include_dirs $dir
      }
    } elseif {$word eq "-I" || $word eq "-incdir"} {
      lappend ::include_dirs [lindex $words [incr index]]
    } elseif {[regexp {^-I(.+)$} $word -> dir]} {
      lappend ::include_dirs $dir
    } elseif {[regexp {^\+define\+(.+)$} $word -> names]} {
      foreach define [split [string trimright $names +] +] {
        lappend ::defines $define
      }
    } elseif {$word eq "-D"} {
      lappend ::defines [lindex $words [incr index]]
    } elseif {[regexp {^-D(.+)$} $word -> define]} {
      lappend ::defines $define
    } elseif {$word eq "-v"} {
      lappend ::library_files [lindex $words [incr index]]
    } elseif {$word eq "-y"} {
      lappend ::library_dirs [lindex $words [incr index]]
    } elseif {[regexp {^[-+]} $word]} {
      error "synth.tcl: $path: option '$word' is not understood"
    } elseif {![file isfile $word]} {
      error "synth.tcl: $path: source $word not found"
    } else {
      lappend ::sources $word
    }
  }
}

read_file_list $setting(filelist)
if {[llength $sources] == 0} {
  error "synth.tcl: $setting(filelist) names no source"
}

# Libraries
# The first Liberty file sets the units, so the standard cells come first and
# the macros after them.
foreach lib $setting(lib) {
  read_liberty $lib
}
foreach lef $setting(tech_lef) {
  read_lef -tech $lef
}
foreach lef $setting(lef) {
  read_lef $lef
}
if {[llength $setting(dont_use)] > 0} {
  set_dont_use $setting(dont_use)
}
if {[info exists setting(tie_high)] && [info exists setting(tie_low)]} {
  set_tie_cells -high [split $setting(tie_high) /] -low [split $setting(tie_low) /]
}

# Kept modules
# Only for reports by unit. Each kept module is built in place with the times
# of the whole design.
if {[llength $setting(keep)] > 0} {
  set_keep_hierarchy -in_place {*}$setting(keep)
}

# Design
set read_options [list -top $setting(top)]
foreach dir $include_dirs {
  lappend read_options -include $dir
}
foreach define $defines {
  lappend read_options -define $define
}
foreach file $library_files {
  lappend read_options -library_file $file
}
foreach dir $library_dirs {
  lappend read_options -library_dir $dir
}
read_rtl {*}$read_options {*}$sources

# Rules
# Same polarity keeps every register as written, which the equivalence check
# needs.
set_design_rules -same_polarity -no_loops
if {[info exists setting(reset)] && $setting(reset) ne ""} {
  set_reset_inputs $setting(reset)
}
if {[info exists setting(threads)]} {
  set_thread_count $setting(threads)
}

read_sdc $setting(sdc)

# Build
set build_options {}
if {[info exists setting(effort)]} {
  lappend build_options -effort $setting(effort)
}
if {[info exists setting(stages)] && $setting(stages) ne ""} {
  file mkdir $setting(stages)
  lappend build_options -stages $setting(stages)
}
synthesize {*}$build_options

# Reports
set out $setting(out)
report_results > $out/results.rpt
report_cell_usage > $out/cells.rpt
report_design_area > $out/area.rpt
report_worst_slack -max > $out/wns.rpt
report_tns -max > $out/tns.rpt
report_checks -path_count 20 > $out/timing.rpt
report_check_types -violators > $out/drv.rpt
report_estimate > $out/estimate.rpt
write_register_record $out/registers.rpt
write_netlist $out/$setting(top).v
