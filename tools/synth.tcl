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

# instances of the modules laid out alone, named before the build, for the reset budget
set reset_instances {}
if {[info exists ::env(RESET_UNITS)]} {
  foreach cell [get_cells -quiet -hierarchical *] {
    if {![get_property $cell is_hierarchical]} {
      continue
    }
    set module [get_property $cell ref_name]
    foreach unit $::env(RESET_UNITS) {
      if {$module eq $unit || [string match "${unit}__*" $module]} {
        lappend reset_instances [get_full_name $cell] $unit
      }
    }
  }
}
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

# Reset budget: the reset pins are untimed during the build, so their recovery is timed here, after
# the crossing reports. Paths are reported by the net at the reset pins, because all pins of one net
# have one arrival and one fan-in, and each laid-out instance lists the nets at its reset pins.
if {[llength $reset_instances] > 0} {
  source $::env(RESET_BUDGET)
  read_sdc $::env(RESET_SDC)
  file mkdir $out_dir/reset
  set async [all_registers -async_pins]
  report_checks -to $async -path_count 1 > $out_dir/reset/block.txt

  set nets_of [dict create]
  foreach {path unit} $reset_instances {
    dict set nets_of $path {}
  }
  set pins_of_net [dict create]
  foreach pin $async {
    set net [get_full_name [get_nets -of_objects $pin]]
    dict lappend pins_of_net $net $pin
    set name [get_full_name $pin]
    set cut [string first "/" $name]
    while {$cut > 0} {
      set prefix [string range $name 0 [expr {$cut - 1}]]
      if {[dict exists $nets_of $prefix]} {
        set count 0
        if {[dict exists $nets_of $prefix $net]} {
          set count [dict get $nets_of $prefix $net]
        }
        dict set nets_of $prefix $net [expr {$count + 1}]
      }
      set cut [string first "/" $name [expr {$cut + 1}]]
    }
  }

  set index [open $out_dir/reset/nets.txt w]
  set number 0
  set net_number [dict create]
  dict for {net pins} $pins_of_net {
    incr number
    dict set net_number $net $number
    set sources {}
    foreach start [get_fanin -to $pins -startpoints_only] {
      lappend sources [get_full_name $start]
    }
    # a net without startpoints is tied, such as the unused set pins
    if {[llength $sources] > 0} {
      report_checks -to $pins -path_count 1 > $out_dir/reset/net_$number.txt
    }
    puts $index [join [list $number $net [llength $pins] [join [lsort -unique $sources] " "]] "\t"]
  }
  close $index

  set index [open $out_dir/reset/instances.txt w]
  puts $index [join [list budget $reset_arrival_min $reset_arrival_max] "\t"]
  foreach {path unit} $reset_instances {
    set counts {}
    dict for {net count} [dict get $nets_of $path] {
      lappend counts "[dict get $net_number $net]:$count"
    }
    puts $index [join [list $path $unit [join $counts " "]] "\t"]
  }
  close $index
}
