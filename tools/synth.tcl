# ============================================================================
# synth.tcl : gatesyn synthesis run with its timing reports
# ============================================================================
# Arguments: TOP FILE_LIST OUT_DIR RESET THREADS SDC LIBS DONT_USE PARAMETERS
# BOXES EFFORT, where LIBS to BOXES are Tcl lists (PARAMETERS of NAME=VALUE
# for the top, BOXES of modules left as black boxes).
lassign $argv top file_list out_dir reset threads sdc libs dont_use parameters boxes effort

# ----------------------------------------------------------------------------
# File list
# ----------------------------------------------------------------------------
set sources  {}
set includes {}
set list_file [open $file_list r]
foreach line [split [read $list_file] "\n"] {
  set word [string trim $line]
  if {$word eq "" || [string match "#*" $word] || [string match "//*" $word]} {
    continue
  }
  if {[string match "+incdir+*" $word]} {
    lappend includes -include [string range $word 8 end]
  } else {
    lappend sources $word
  }
}
close $list_file

set read_options {}
foreach parameter $parameters {
  lappend read_options -parameter $parameter
}
foreach box $boxes {
  lappend read_options -blackbox $box
}

# ----------------------------------------------------------------------------
# Libraries, design and constraints
# ----------------------------------------------------------------------------
# Standard cells come first in LIBS, because the first library sets the time
# unit (ps) in which the constraints are written.
set_thread_count $threads
read_liberty -dont_use $dont_use {*}$libs
if {$reset ne "none"} {
  set_reset_inputs $reset
}
set_design_rules -same_polarity

read_rtl -top $top -define CAS_ASAP7_MACROS {*}$read_options {*}$includes {*}$sources
read_sdc $sdc

# ----------------------------------------------------------------------------
# Build and reports
# ----------------------------------------------------------------------------
synthesize -effort $effort -stages $out_dir/stages

report_results                                        > $out_dir/results.txt
report_estimate -path_count 4                         > $out_dir/estimate.txt
report_checks -path_count 20 -digits 1                > $out_dir/paths.txt
report_checks -path_count 2000 -format end -digits 1  > $out_dir/endpoints.txt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out_dir/checks.txt
report_cell_usage                                     > $out_dir/stat.txt

write_netlist $out_dir/$top.v
