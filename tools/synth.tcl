# words
array set option {macros {} dont_use {} tie_high {} tie_low {} threads 1 stages 0}
array set option $argv
foreach key {top filelist out sdc libs} {
  if {![info exists option($key)]} {
    error "synth.tcl: missing $key"
  }
}

# file lists as the simulator reads them
proc read_list {path} {
  global sources includes defines
  set handle [open $path r]
  set words {}
  while {[gets $handle line] >= 0} {
    regsub {//.*$} $line {} line
    regsub {^\s*#.*$} $line {} line
    lappend words {*}$line
  }
  close $handle
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-f" || $word eq "-F"} {
      incr index
      read_list [lindex $words $index]
    } elseif {[string match +incdir+* $word]} {
      foreach folder [lrange [split $word +] 2 end] {
        if {$folder ne ""} {lappend includes $folder}
      }
    } elseif {[string match +define+* $word]} {
      foreach define [lrange [split $word +] 2 end] {
        if {$define ne ""} {lappend defines $define}
      }
    } elseif {[string match -* $word] || [string match +* $word]} {
      error "synth.tcl: $path: option $word is not understood"
    } else {
      lappend sources $word
    }
  }
}

set sources {}
set includes {}
set defines {}
read_list $option(filelist)

# macro models are for simulation, the Liberty cells take their place
set design_sources {}
foreach source $sources {
  if {[lsearch -exact $option(macros) [file rootname [file tail $source]]] < 0} {
    lappend design_sources $source
  }
}

# libraries, the first one sets the units
foreach lib $option(libs) {
  read_liberty $lib
}
set_thread_count $option(threads)
if {[llength $option(dont_use)]} {
  set_dont_use $option(dont_use)
}
if {[llength $option(tie_high)] && [llength $option(tie_low)]} {
  set_tie_cells -high $option(tie_high) -low $option(tie_low)
}

# design
set read_options [list -top $option(top) -ignore_assertions]
foreach folder [lsort -unique $includes] {
  lappend read_options -include $folder
}
foreach define [lsort -unique $defines] {
  lappend read_options -define $define
}
read_rtl {*}$read_options $design_sources
set_reset_inputs rst_ni
set_design_rules -same_polarity
read_sdc $option(sdc)
file mkdir $option(out)
set rtl_macros {}
foreach cell [get_cells -hierarchical -filter "is_macro == true" *] {
  lappend rtl_macros [get_full_name $cell]
}

# reference and inner stages for the equivalence check
set build_options {}
if {$option(stages)} {
  write_reference -findings $option(out)/findings.txt $option(out)/reference.v
  lappend build_options -stages $option(out)/stages
}
synthesize {*}$build_options

# reports
report_results > $option(out)/results.txt
report_cell_usage -flat > $option(out)/cells.txt
report_memories > $option(out)/memories.txt
report_estimate -path_count 4 > $option(out)/estimate.txt
report_checks -path_count 10 -digits 1 > $option(out)/paths.txt
report_self_check > $option(out)/self_check.txt
set netlist_macros {}
foreach cell [get_cells -filter "is_macro == true" *] {
  lappend netlist_macros [get_full_name $cell]
}
set macros [open $option(out)/macros.txt w]
puts $macros "rtl [llength $rtl_macros]"
puts $macros "netlist [llength $netlist_macros]"
foreach name $rtl_macros {
  puts $macros "rtl_cell $name"
}
foreach name $netlist_macros {
  puts $macros "netlist_cell $name"
}
close $macros
write_netlist $option(out)/$option(top).v
