# ============================================================================
# synth.tcl : synthesis of one build at the ASAP7 slow corner
# ============================================================================

# arguments: file list, top, SDC, output folder, defines (name=value ...)
lassign $argv file_list top sdc out_dir
set defines [lrange $argv 4 end]

# ----------------------------------------------------------------------------
# Libraries and sources
# ----------------------------------------------------------------------------

set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach lib {
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
} {
  read_liberty $lib_dir/$lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

set sources {}
set include_dirs {}
set fh [open $file_list]
foreach line [split [read $fh] "\n"] {
  regsub {//.*$} $line {} line
  foreach word $line {
    if {[string match "+incdir+*" $word]} {
      lappend include_dirs [string range $word 8 end]
    } else {
      lappend sources $word
    }
  }
}
close $fh

set read_args [list -top $top]
foreach dir $include_dirs { lappend read_args -include $dir }
foreach define $defines { lappend read_args -define $define }
read_rtl {*}$read_args {*}$sources

# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------

set_design_rules -same_polarity
set_thread_count 4
read_sdc $sdc
synthesize

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------

file mkdir $out_dir
write_netlist $out_dir/$top.v
report_cell_usage > $out_dir/cells.rpt
report_design_area > $out_dir/area.rpt
report_wns -max > $out_dir/wns.rpt
report_tns -max > $out_dir/tns.rpt
report_worst_slack -max > $out_dir/slack_max.rpt
report_worst_slack -min > $out_dir/slack_min.rpt
report_checks -path_count 5 -format full > $out_dir/paths.rpt
report_checks -group_path_count 200 -slack_max 0 -format end > $out_dir/violations.rpt
report_results > $out_dir/results.rpt
