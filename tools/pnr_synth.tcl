# Layout-size synthesis of one unit, or of the whole block as waf: gatesyn tools/pnr_synth.tcl UNIT OUT_DIR THREADS [NAME=VALUE ..]
lassign $argv unit out threads
set parameters [lrange $argv 3 end]

# Libraries from the caller, slow-corner cells first since the first sets the units
foreach lib $::env(PNR_LIBS) {
  read_liberty $lib
}
set_thread_count $threads

# Cells the layout flow bars on asap7
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

proc list_sources {list_file} {
  set dir [file dirname $list_file]
  set files {}
  set fh [open $list_file]
  foreach line [split [read $fh] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "+incdir+*" $line] || [string match "-G*" $line]} {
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

set options [list -top tjw_$unit -include rtl -define TJW_ASAP7_MACROS=1]
foreach parameter $parameters {
  lappend options -parameter $parameter
}
if {$unit eq "waf"} {
  set sources [list_sources rtl/tjw_waf.f]
} else {
  set sources [concat [list_sources rtl/tjw_common.f] [list_sources rtl/tjw_$unit.f]]
}
read_rtl {*}$options {*}$sources

# Kept modules have the ports of the text, so that the routed netlist can be proved module by module
if {[info exists ::env(PNR_KEEP_MODULES)] && $::env(PNR_KEEP_MODULES) ne ""} {
  set_keep_hierarchy -ports {*}$::env(PNR_KEEP_MODULES)
}

# Registers keep their polarity so that the routed netlist can be proved
set_design_rules -same_polarity
read_sdc syn/tjw_waf.sdc
synthesize -stages $out/stages
report_results
report_cell_usage > $out/cells.txt
report_checks -path_count 10 > $out/paths.txt
write_netlist $out/tjw_$unit.v
