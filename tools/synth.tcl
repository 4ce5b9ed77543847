# gatesyn script: tools/synth.tcl FILE_LIST OUT_DIR SDC LIBERTY...
lassign $argv file_list out_dir sdc_file
set libs [lrange $argv 3 end]

proc read_list {path sources_var includes_var} {
  upvar $sources_var sources
  upvar $includes_var includes
  set handle [open $path]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    if {[string match "+incdir+*" $line]} {
      lappend includes [string range $line 8 end]
    } elseif {[string match "-f *" $line]} {
      read_list [string trim [string range $line 3 end]] sources includes
    } else {
      lappend sources $line
    }
  }
  close $handle
}

set sources {}
set includes {}
read_list $file_list sources includes
# the macros' own behavioral models never reach the netlist
set sources [lsearch -all -inline -not -regexp $sources {fakeram|fakeregfile}]

set_thread_count 8
read_liberty {*}$libs
# every module keeps its place in the netlist for the report by unit; logic is still optimised
# across module borders
set_keep_hierarchy -all -across
set include_args {}
foreach dir $includes {
  lappend include_args -include $dir
}
read_rtl -top fb_top {*}$include_args {*}$sources
read_sdc $sdc_file
synthesize -stages $out_dir/stages
report_results > $out_dir/results.txt
report_checks -path_count 20 > $out_dir/paths.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_design_area > $out_dir/area.txt
report_cell_usage > $out_dir/cell_usage.txt
write_netlist $out_dir/fb_top.v
