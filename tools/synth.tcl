# =============================================================================
# synth.tcl : synthesis of chv_top at the slow ASAP7 corner
# =============================================================================

set out_dir  [lindex $argv 0]
set lib_dir  $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set rtl_list rtl/chv.f

set_thread_count 6

# Libraries, sequential cells first for the time unit
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} [list \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]

# Design
set sources {}
set list_file [open $rtl_list r]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line ne ""} { lappend sources rtl/$line }
}
close $list_file
set_keep_hierarchy -min_size 2000
set_design_rules -same_polarity
read_rtl -top chv_top -ignore_assertions {*}$sources
link_design chv_top
set before_placement 1
read_sdc syn/chv_top.sdc

# Synthesis and reports
synthesize -effort high -stages $out_dir/stages
write_netlist -flat $out_dir/chv_top.v
report_results                    > $out_dir/results.rpt
report_estimate -path_count 4     > $out_dir/estimate.rpt
report_checks -path_count 20      > $out_dir/timing.rpt
report_cell_usage                 > $out_dir/cells.rpt
