# gatesyn tools/synth.tcl TOP RTL_LIST SDC LIB_DIR OUT_DIR THREADS [stages] [NAME=VALUE ..]
lassign $argv top rtl_list sdc lib_dir out_dir threads
set parameters {}
set stages {}
foreach word [lrange $argv 6 end] {
  if {$word eq "stages"} {
    set stages [list -stages $out_dir/stages]
  } else {
    lappend parameters -parameter $word
  }
}
file mkdir $out_dir

# asap7 slow corner, rvt
foreach name {
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
} {
  read_liberty [file join $lib_dir $name]
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_thread_count $threads

# units keep their borders for the report, logic still moves across them
set_keep_hierarchy -all -across
set_reset_inputs rst_n
set_design_rules -same_polarity

# file list
set includes {}
set sources {}
set handle [open $rtl_list]
foreach word [split [read $handle]] {
  if {[regexp {^\+incdir\+(.+)$} $word -> dir]} {
    foreach part [split [string trimright $dir +] +] { lappend includes -include $part }
  } elseif {$word ne ""} {
    lappend sources $word
  }
}
close $handle
read_rtl -top $top {*}$parameters {*}$includes {*}$sources

read_sdc $sdc
synthesize {*}$stages

report_results > $out_dir/results.txt
report_checks -path_count 1000000 -format end > $out_dir/endpoints.txt
report_checks -path_count 10 > $out_dir/paths.txt
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
report_checks -from $data_inputs -path_count 1000000 -format end > $out_dir/inputs.txt
report_checks -from $data_inputs -path_count 1 > $out_dir/input_path.txt
report_checks -to [all_outputs] -path_count 1 > $out_dir/output_path.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_cell_usage > $out_dir/cells.txt
report_self_check > $out_dir/self_check.txt
write_netlist $out_dir/$top.v
