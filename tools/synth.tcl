# ARGUMENTS
lassign $argv top file_list netlist report_dir
set parameters [lrange $argv 4 end]
file mkdir $report_dir

# LIBRARIES
foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
foreach lef $::env(SYNTH_LEFS) {
  read_lef $lef
}

# SOURCES
set sources {}
set list_file [open $file_list r]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "#*" $line] && ![string match "//*" $line]} {
    lappend sources $line
  }
}
close $list_file

set read_options [list -top $top -define IGZ_SRAM_MACROS]
foreach parameter $parameters {
  lappend read_options -parameter $parameter
}
read_rtl {*}$read_options $sources

# BUILD
set_thread_count $::env(SYNTH_THREADS)
set_design_rules -same_polarity
set_reset_inputs i_rst_n
read_sdc $::env(SYNTH_SDC)

# With a gate cell named, enables of eight bits or more become clock gates.
# Without them every enable register closes a loop through its multiplexer,
# which hold repair pads to reach the layout's margin.
set clock_gating [expr {[info exists ::env(SYNTH_CLOCK_GATE)] && $::env(SYNTH_CLOCK_GATE) ne ""}]
if {$clock_gating} {
  set_clock_gating -cells $::env(SYNTH_CLOCK_GATE) -min_bits 8
}

set synth_options {}
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) ne ""} {
  lappend synth_options -stages $::env(SYNTH_STAGES)
}
synthesize {*}$synth_options
write_netlist $netlist
if {$clock_gating && [info exists ::env(SYNTH_HINTS)] && $::env(SYNTH_HINTS) ne ""} {
  write_hints $::env(SYNTH_HINTS)
}

# REPORTS
report_results > $report_dir/results.txt
report_cell_usage -flat > $report_dir/cells.txt
report_memories > $report_dir/memories.txt
report_estimate -path_count 4 > $report_dir/estimate.txt
report_checks -path_count 3 > $report_dir/paths.txt
report_checks -path_count 200 -format end > $report_dir/endpoints.txt
report_check_types > $report_dir/design_rules.txt
