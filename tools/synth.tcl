# gatesyn script for make synth, run by tools/synth.mk with its settings in
# the environment

proc setting {name} {
  if {![info exists ::env($name)] || [string trim $::env($name)] eq ""} {
    error "synth.tcl: $name is not set"
  }
  return [string trim $::env($name)]
}

set top [setting SYNTH_TOP]
set file_list [setting SYNTH_FILE_LIST]
set sdc [setting SYNTH_SDC]
set goal [setting SYNTH_GOAL]
set out [setting SYNTH_OUT]
set threads [setting SYNTH_THREADS]

# libraries
foreach lib [setting SYNTH_LIBS] {
  read_liberty $lib
}

# the macro models are in ns and the first library sets the units, so they
# are read last
foreach lib [setting SYNTH_MACRO_LIBS] {
  read_liberty $lib
}

set_dont_use [setting SYNTH_DONT_USE]

# sources
set includes {}
set sources {}
set list_channel [open $file_list r]
foreach line [split [read $list_channel] "\n"] {
  set word [string trim $line]
  if {$word eq "" || [string match "#*" $word] || [string match "//*" $word]} {
    continue
  }
  if {[string match "+incdir+*" $word]} {
    foreach folder [split [string range $word 8 end] "+"] {
      if {$folder ne ""} {
        lappend includes $folder
      }
    }
  } elseif {[string match "-*" $word] || [string match "+*" $word]} {
    error "synth.tcl: $file_list: option not understood: $word"
  } elseif {[string match "*/macros/*" $word]} {
    # the macros must stay black boxes with their Liberty models
    error "synth.tcl: $file_list: macro model in the sources: $word"
  } else {
    lappend sources $word
  }
}
close $list_channel

if {[llength $sources] == 0} {
  error "synth.tcl: $file_list names no source"
}

set include_words {}
foreach folder $includes {
  lappend include_words -include $folder
}

read_rtl -top $top {*}$include_words {*}$sources

# registers keep their polarity so that the equivalence check can pair them,
# and units keep their names while logic is still optimised across them
set_design_rules -same_polarity
set_keep_hierarchy -all -across

read_sdc $sdc
set_thread_count $threads

# the layout units keep the stages for the equivalence check
set stage_words {}
if {[info exists ::env(SYNTH_STAGES)] && [string trim $::env(SYNTH_STAGES)] ne ""} {
  set stage_words [list -stages [string trim $::env(SYNTH_STAGES)]]
}

synthesize -goal $goal {*}$stage_words

# reports
report_results > $out/results.txt
report_estimate -path_count 4 > $out/estimate.txt
report_memories > $out/memories.txt
foreach clock [all_clocks] {
  set name [get_name $clock]
  report_checks -group_path_count 1000 -to $clock > $out/paths_$name.txt
}
write_netlist -flat -paths $out/$top.v
