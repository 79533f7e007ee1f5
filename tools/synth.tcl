# Synthesis of one block
#
# Usage: gatesyn tools/synth.tcl TOP FILE_LIST SDC OUT_DIR THREADS LIBS MACRO_LIBS LIBRARY_FILES GOAL [READ_OPTIONS]
# It runs from the repository root, and GOAL is balanced or speed.
# READ_OPTIONS are further options of read_rtl, such as the black boxes
# and top parameters of a part that is checked on its own.
# The environment variable SYN_PIN_TREES, when above 0, has the estimate
# buffer every net to that many register and macro data pins, and SYN_AIM,
# when below 1, has synthesis build for that share of each clock period.

lassign $argv top file_list sdc out_dir threads libs macro_libs library_files goal read_options
if {[llength $argv] != 9 && [llength $argv] != 10} {
  puts stderr "synth.tcl: expected 9 or 10 words, got [llength $argv]"
  exit 2
}
if {$goal ni {balanced speed}} {
  puts stderr "synth.tcl: goal must be balanced or speed, not $goal"
  exit 2
}

# Check every input first
foreach path [concat [list $file_list $sdc] $libs $macro_libs $library_files] {
  if {![file isfile $path]} {
    puts stderr "synth.tcl: missing input $path"
    exit 2
  }
}
file mkdir $out_dir
set result_file [file join $out_dir result.txt]
file delete -force $result_file

# Read the file list, one path a line, comments dropped
proc read_file_list {path} {
  set files {}
  set channel [open $path r]
  foreach line [split [read $channel] "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    set line [string trim $line]
    if {$line ne ""} {
      lappend files $line
    }
  }
  close $channel
  return $files
}
set sources [read_file_list $file_list]
foreach path $sources {
  if {![file isfile $path]} {
    puts stderr "synth.tcl: $file_list names missing file $path"
    exit 2
  }
}
puts "synth: $top from [llength $sources] files, constraints $sdc"
if {$read_options ne ""} {
  puts "synth: read options $read_options"
}

# Libraries, cells first so their unit of time holds, macros last
set_thread_count $threads
read_liberty $libs
read_liberty $macro_libs

# Estimate figures from the environment
set pin_trees 0
if {[info exists ::env(SYN_PIN_TREES)] && $::env(SYN_PIN_TREES) ne ""} {
  set pin_trees $::env(SYN_PIN_TREES)
}
if {![string is integer -strict $pin_trees] || $pin_trees < 0} {
  puts stderr "synth.tcl: SYN_PIN_TREES must be a count, not $pin_trees"
  exit 2
}
set aim 1
if {[info exists ::env(SYN_AIM)] && $::env(SYN_AIM) ne ""} {
  set aim $::env(SYN_AIM)
}
if {![string is double -strict $aim] || $aim <= 0 || $aim > 1} {
  puts stderr "synth.tcl: SYN_AIM must be a share of the period above 0 and up to 1, not $aim"
  exit 2
}

# Pass every figure in one call, because each call replaces the one before
set figures {}
if {$pin_trees > 0} {
  lappend figures pin_trees $pin_trees
  puts "synth: estimate buffers nets to $pin_trees or more data pins"
}
if {$aim != 1} {
  lappend figures aim $aim
  puts "synth: built for $aim of each period, judged at the full period"
}
if {[llength $figures] > 0} {
  set_layout_estimate -figures $figures
}

# Design with the RAM wrappers mapped to macros
set library_options {}
foreach path $library_files {
  lappend library_options -library_file $path
}
read_rtl -top $top -define ETS_MACROS {*}$library_options {*}$read_options $sources
set_design_rules -same_polarity
read_sdc $sdc

# Build, keeping the inner stages that guide the equivalence check
synthesize -goal $goal -stages [file join $out_dir stages]
puts "synth: $top built"

# Reports
report_results > [file join $out_dir results.txt]
report_checks -path_count 20 -digits 1 > [file join $out_dir paths.txt]
report_checks -path_count 200 -format end -digits 1 > [file join $out_dir endpoints.txt]
report_checks -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -path_count 10 -digits 1 > [file join $out_dir paths_internal.txt]
report_estimate -path_count 4 > [file join $out_dir estimate.txt]
report_cell_usage > [file join $out_dir cells.txt]
report_memories > [file join $out_dir memories.txt]

# Worst path into each clock, under ideal clocks, one file a clock
set channel [open [file join $out_dir clocks.txt] w]
foreach clock [all_clocks] {
  set clock_name [get_property $clock name]
  set clock_file clock_${clock_name}.txt
  puts $channel "clock=$clock_name period=[get_property $clock period] file=$clock_file"
  report_checks -to [get_clocks $clock_name] -path_count 1 -format end -digits 1 \
    > [file join $out_dir $clock_file]
}
close $channel
write_netlist [file join $out_dir ${top}.v]

# Figures for the summary
set worst [worst_slack -max]
set cell_count [llength [get_cells *]]
set register_count [llength [all_registers -cells]]
set macro_count [llength [get_cells -quiet * -filter {is_memory == true || is_macro == true}]]
set channel [open $result_file w]
puts $channel "top=$top slack=$worst cells=$cell_count registers=$register_count macros=$macro_count"
close $channel
puts "synth: $top slack $worst ps, $cell_count cells, $register_count registers, $macro_count macros"
