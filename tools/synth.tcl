# Full-size synthesis at the slow corner: gatesyn tools/synth.tcl OUT_DIR
set out [lindex $argv 0]
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach lib {
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  fakeram7_2048x39.lib
  fakeram7_256x256.lib
  fakeram7_256x32.lib
  fakeram7_256x34.lib
  fakeram7_128x64.lib
  fakeram7_64x256.lib
  fakeram_256x128.lib
  fakeram_256x64.lib
  fakeram_32x46.lib
} {
  read_liberty $lib_dir/$lib
}
set_thread_count [lindex $argv 1]

# Cells the layout flow bars on asap7, as in the layout-size synthesis
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Source files from the nested file lists, paths relative to each list
proc list_sources {list_file} {
  set dir [file dirname $list_file]
  set files {}
  set fh [open $list_file]
  foreach line [split [read $fh] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "+incdir+*" $line]} {
      continue
    }
    if {[string match "-F *" $line]} {
      lappend files {*}[list_sources [file join $dir [string trim [string range $line 3 end]]]]
    } else {
      lappend files [file join $dir $line]
    }
  }
  close $fh
  return $files
}
read_rtl -top tjw_waf -include rtl -define TJW_ASAP7_MACROS=1 {*}[list_sources rtl/tjw_waf.f]
read_sdc syn/tjw_waf.sdc
synthesize -effort high
report_results
report_cell_usage > $out/cells.txt
report_checks -path_count 100000 -group_count 100000 -format end > $out/endpoints.txt
report_checks -path_count 10 > $out/paths.txt
write_netlist $out/tjw_waf.v
