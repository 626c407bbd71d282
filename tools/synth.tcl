# Synthesis on the ASAP7 slow corner

if {[llength $argv] < 5} {
  puts stderr "usage: gatesyn tools/synth.tcl TOP FILELIST SDC OUTDIR THREADS \[NAME=VALUE ..\]"
  exit 2
}
lassign $argv top file_list sdc_file out_dir threads
set parameters [lrange $argv 5 end]

if {![info exists env(FLOW_HOME)] || $env(FLOW_HOME) eq ""} {
  puts stderr "synth: FLOW_HOME is not set"
  exit 2
}
set lib_dir $env(FLOW_HOME)/platforms/asap7/lib/NLDM
file mkdir $out_dir

proc step {text} {
  puts "synth: $text"
  flush stdout
}

# Read the slow-corner cells, then the RAM macros
# Standard cells come first because the first library sets the time unit
# (ps), and the macro libraries are in ns.
step "reading the ASAP7 slow-corner libraries"
foreach lib {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  fakeram7_256x256.lib
  fakeram7_64x256.lib
  fakeregfile_128x64.lib
  fakeregfile_64x64.lib
  fakeregfile_32x46.lib
} {
  read_liberty $lib_dir/$lib
}

# Bar the cells that the stock flow bars
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Read the sources of the file list
step "reading $file_list"
set sources {}
set include_dirs {}
set list_file [open $file_list r]
foreach line [split [read $list_file] "\n"] {
  set line [string trim [regsub {//.*$|#.*$} $line ""]]
  if {$line eq ""} {
    continue
  }
  if {[string match "+incdir+*" $line]} {
    foreach dir [split [string range $line 8 end] "+"] {
      if {$dir ne ""} {
        lappend include_dirs $dir
      }
    }
  } else {
    lappend sources $line
  }
}
close $list_file
foreach dir $include_dirs {
  read_rtl -include $dir
}
# Optimize across module borders, then group the cells by module
# The grouping gives the area of each unit and leaves the cells as a flat
# build makes them.
set_keep_hierarchy -all -across
foreach parameter $parameters {
  if {![regexp {^[A-Za-z_][A-Za-z0-9_]*=\S+$} $parameter]} {
    puts stderr "synth: parameter $parameter is not NAME=VALUE"
    exit 2
  }
  step "parameter $parameter"
  read_rtl -parameter $parameter
}
read_rtl -top $top {*}$sources

# Keep stored values in their own polarity for the equivalence check
set_design_rules -same_polarity
set_thread_count $threads

step "reading constraints $sdc_file"
read_sdc $sdc_file

# Take the effort from SYNTH_EFFORT, medium if it is not set
set effort medium
if {[info exists env(SYNTH_EFFORT)] && $env(SYNTH_EFFORT) ne ""} {
  set effort $env(SYNTH_EFFORT)
}
step "synthesizing $top at $effort effort"
synthesize -effort $effort

# Write the netlist and the reports
step "writing $out_dir/$top.v"
write_netlist -flat -paths $out_dir/$top.v
step "writing reports"

report_results > $out_dir/results.rpt
report_design_area > $out_dir/area.rpt
report_cell_usage > $out_dir/cells.rpt
report_memories > $out_dir/memories.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $out_dir/design_rules.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt

# List the worst setup endpoints, then their full paths
report_checks -path_count 200 -format end > $out_dir/endpoints.rpt
report_checks -path_count 10 > $out_dir/paths.rpt

# Group every timed endpoint by the unit instance that holds it
# A unit is named by the chain of its u_ instances, so generate scopes
# and RAM macro rows fold into the module that owns them.
set endpoint_limit 5000000
report_checks -path_count $endpoint_limit -format end > $out_dir/all_endpoints.rpt
set endpoint_file [open $out_dir/all_endpoints.rpt r]
set endpoint_lines [split [read $endpoint_file] "\n"]
close $endpoint_file
if {[llength [lsearch -all $endpoint_lines "Endpoint *"]] >= $endpoint_limit} {
  puts stderr "synth: more than $endpoint_limit endpoints, the unit summary would be cut"
  exit 1
}
# Name the unit of a cell by its chain of u_ instances
proc unit_of {cell} {
  set chain {}
  foreach part [lrange [split $cell "./"] 0 end-1] {
    if {[string match "u_*" $part]} {
      lappend chain [regsub {\[[0-9]+\]$} $part ""]
    }
  }
  expr {[llength $chain] ? [join $chain "."] : "(top)"}
}


proc add_unit {unit} {
  global unit_names unit_worst unit_endpoint unit_count unit_failing
  global unit_cells unit_area unit_registers unit_reset
  if {![info exists unit_count($unit)]} {
    lappend unit_names $unit
    set unit_worst($unit) ""
    set unit_endpoint($unit) "-"
    foreach counter {unit_count unit_failing unit_cells unit_registers unit_reset} {
      set ${counter}($unit) 0
    }
    set unit_area($unit) 0.0
  }
}

set unit_names {}
foreach line $endpoint_lines {
  if {![regexp {^Endpoint (\S+), slack ([-+0-9.eE]+)} $line -> endpoint slack]} {
    continue
  }
  set unit "(ports)"
  if {[regexp {^(.*)/[^/]+$} $endpoint -> cell]} {
    set unit [unit_of $cell]
  }
  add_unit $unit
  if {$unit_worst($unit) eq ""} {
    set unit_worst($unit) $slack
    set unit_endpoint($unit) $endpoint
  }
  incr unit_count($unit)
  if {$slack < 0} {
    incr unit_failing($unit)
  }
}

# Sum cells and area of each unit
step "summing area, registers and reset loads by unit"
set total_cells 0
set total_area 0.0
foreach cell [get_cells -hierarchical *] {
  set unit [unit_of [get_full_name $cell]]
  add_unit $unit
  set area [get_property $cell area]
  incr unit_cells($unit)
  set unit_area($unit) [expr {$unit_area($unit) + $area}]
  incr total_cells
  set total_area [expr {$total_area + $area}]
}

# Count registers and reset registers of each unit
set total_registers 0
foreach cell [all_registers -edge_triggered -cells] {
  if {[get_property $cell is_macro]} {
    continue
  }
  set unit [unit_of [get_full_name $cell]]
  add_unit $unit
  incr unit_registers($unit)
  incr total_registers
}
foreach pin [all_registers -async_pins] {
  set async_pin([get_full_name $pin]) 1
}
set reset_registers 0
set reset_other 0
foreach pin [get_fanout -from [get_ports rst_n] -endpoints_only] {
  set name [get_full_name $pin]
  if {![info exists async_pin($name)] || ![regexp {^(.*)/[^/]+$} $name -> cell]} {
    incr reset_other
    continue
  }
  set unit [unit_of $cell]
  add_unit $unit
  incr unit_reset($unit)
  incr reset_registers
}

set unit_file [open $out_dir/units.rpt w]
set row "%-40s %9s %9s %9s %12s %10s %9s %9s  %s"
puts $unit_file [format $row unit registers reset cells "area um2" "worst ps" \
  endpoints failing "worst endpoint"]
foreach unit [lsort $unit_names] {
  set worst [expr {$unit_worst($unit) eq "" ? "-" : [format %.1f $unit_worst($unit)]}]
  puts $unit_file [format $row $unit $unit_registers($unit) $unit_reset($unit) \
    $unit_cells($unit) [format %.1f $unit_area($unit)] $worst $unit_count($unit) \
    $unit_failing($unit) $unit_endpoint($unit)]
}
puts $unit_file [format $row total $total_registers $reset_registers $total_cells \
  [format %.1f $total_area] - - - -]
close $unit_file

# Write the fan-out of the reset port and its register loads
set reset_net [get_nets -of_objects [get_ports rst_n]]
set reset_file [open $out_dir/reset.rpt w]
puts $reset_file "reset port rst_n"
puts $reset_file "net fanout [get_property $reset_net fanout]"
puts $reset_file "asynchronous reset pins reached $reset_registers"
puts $reset_file "other endpoints reached $reset_other"
puts $reset_file "registers $total_registers"
close $reset_file

# Write the worst full path of each unit in one timing pass
set unit_ends {}
foreach unit $unit_names {
  set endpoint $unit_endpoint($unit)
  if {$endpoint eq "-"} {
    continue
  }
  if {[string first "/" $endpoint] >= 0} {
    lappend unit_ends {*}[get_pins $endpoint]
  } else {
    lappend unit_ends {*}[get_ports $endpoint]
  }
}
report_checks -to $unit_ends -path_count [llength $unit_ends] > $out_dir/unit_paths.rpt

# Count the macros that stayed black boxes
set macro_count [llength [get_cells -hierarchical -filter "is_macro == 1" *]]
set macro_file [open $out_dir/macros.rpt w]
puts $macro_file "macros $macro_count"
close $macro_file

step "results"
foreach report {results.rpt area.rpt macros.rpt reset.rpt units.rpt} {
  set report_file [open $out_dir/$report r]
  puts -nonewline [read $report_file]
  close $report_file
}
step "worst setup endpoints"
set report_file [open $out_dir/endpoints.rpt r]
set lines [split [read $report_file] "\n"]
close $report_file
puts [join [lrange $lines 0 9] "\n"]
step "done, full paths in $out_dir/paths.rpt"
