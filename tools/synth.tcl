# gatesyn script: tools/synth.tcl FILE_LIST OUT_DIR SDC TOP LIBERTY...
lassign $argv file_list out_dir sdc_file top
set libs [lrange $argv 4 end]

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

set_thread_count [expr {[info exists ::env(NUM_CORES)] ? $::env(NUM_CORES) : 8}]
read_liberty {*}$libs

# the whole block keeps every module in the netlist for the report by unit, with logic still
# optimised across module borders; a unit for layout is flattened
if {$top eq "fb_top"} {
  set_keep_hierarchy -all -across
}

# registers keep their polarity, so that the equivalence checker can pair them
set_design_rules -same_polarity
set include_args {}
foreach dir $includes {
  lappend include_args -include $dir
}

# defines of a reduced layout, in the flow's VERILOG_DEFINES form (-D NAME=VALUE or -DNAME=VALUE)
set define_args {}
if {[info exists ::env(VERILOG_DEFINES)]} {
  foreach word $::env(VERILOG_DEFINES) {
    if {$word eq "-D"} {
      continue
    }
    if {[string match "-D*" $word]} {
      set word [string range $word 2 end]
    }
    lappend define_args -define $word
  }
}
read_rtl -top $top {*}$include_args {*}$define_args {*}$sources
read_sdc $sdc_file
# a fixed seed, 0 unless SYNTH_SEED is given, so that every run of a tree draws its gates alike
set seed [expr {[info exists ::env(SYNTH_SEED)] ? $::env(SYNTH_SEED) : 0}]
synthesize -seed $seed -stages $out_dir/stages
report_results > $out_dir/results.txt
report_checks -path_count 20 > $out_dir/paths.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_design_area > $out_dir/area.txt
report_cell_usage > $out_dir/cell_usage.txt
write_netlist $out_dir/$top.v

# paths into each top-level unit from registers and macros of the others
if {[info exists ::env(SYNTH_UNITS)] && [llength $::env(SYNTH_UNITS)] > 0} {
  set units $::env(SYNTH_UNITS)
  set owners [dict create]
  foreach unit [concat $units top] {
    dict set owners $unit {}
  }
  foreach cell [all_registers -cells] {
    set name [get_full_name $cell]
    set owner top
    foreach unit $units {
      if {[string first "$unit/" $name] == 0} {
        set owner $unit
        break
      }
    }
    dict lappend owners $owner $cell
  }

  file mkdir $out_dir/crossing
  set index [open $out_dir/crossing/units.txt w]
  set number 0
  dict for {unit cells} $owners {
    incr number
    puts $index "$number $unit [llength $cells]"
    set others {}
    dict for {other other_cells} $owners {
      if {$other ne $unit} {
        lappend others {*}$other_cells
      }
    }
    if {[llength $cells] > 0 && [llength $others] > 0} {
      report_checks -from $others -to $cells -path_count 100 > $out_dir/crossing/into_$number.txt
    }
  }
  close $index
}
