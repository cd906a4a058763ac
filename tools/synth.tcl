# =============================================================================
# synth.tcl
# gatesyn synthesis of a unit or the top, slow corner
# =============================================================================

# -----------------------------------------------------------------------------
# Arguments
# -----------------------------------------------------------------------------

set top      ""
set flist    ""
set sdc      ""
set out      ""
set params   {}
set threads  1
set paths    3
set tradeoff ""
set stages   ""

while {[llength $argv]} {
  set argv [lassign $argv option value]
  switch -- $option {
    -top      { set top $value }
    -f        { set flist $value }
    -sdc      { set sdc $value }
    -out      { set out $value }
    -param    { if {$value ne ""} { lappend params $value } }
    -threads  { set threads $value }
    -paths    { set paths $value }
    -tradeoff { set tradeoff $value }
    -stages   { set stages $value }
    default   { error "synth.tcl: unknown option $option" }
  }
}
foreach name {top flist sdc out} {
  if {[set $name] eq ""} { error "synth.tcl: -$name is required" }
}
if {![info exists ::env(FLOW_HOME)]} { error "synth.tcl: FLOW_HOME is not set" }

file mkdir $out
set_thread_count $threads

# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------

proc read_file_list {path} {
  set files {}
  set words {}
  set channel [open $path r]
  while {[gets $channel line] >= 0} {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    lappend words {*}[string trim $line]
  }
  close $channel

  while {[llength $words]} {
    set words [lassign $words word]
    if {$word in {-f -F}} {
      set words [lassign $words nested]
      if {$word eq "-F"} { set nested [file join [file dirname $path] $nested] }
      lappend files {*}[read_file_list $nested]
    } elseif {[string match +incdir+* $word]} {
      lappend ::include_dirs {*}[lrange [split $word +] 2 end]
    } elseif {[string match -* $word] || [string match +* $word]} {
      error "synth.tcl: $path: option $word is not read"
    } elseif {[string match */macros/* $word]} {
      continue
    } else {
      lappend files $word
    }
  }
  return $files
}

proc first_match {path pattern} {
  set value ""
  set channel [open $path r]
  while {[gets $channel line] >= 0} {
    if {[regexp $pattern $line -> value]} { break }
  }
  close $channel
  return $value
}

# Unit of a netlist name: its first instance u_*, past generate scopes
proc unit_of {name} {
  foreach part [split $name .] {
    if {[string match u_* $part]} { return $part }
  }
  return "(top)"
}

# Registers and macros per unit from the netlist, worst slack and listed
# failing endpoints per unit from the endpoint report
proc write_unit_report {netlist endpoints path} {
  set units {}
  set channel [open $netlist r]
  while {[gets $channel line] >= 0} {
    if {![regexp {^\s+(\S+)\s+\\?(\S+)\s+\($} $line -> cell name]} { continue }
    set unit [unit_of $name]
    if {![dict exists $units $unit]} { dict set units $unit {0 0 "" 0} }
    lassign [dict get $units $unit] registers macros slack failing
    if {[string match DFF* $cell] || [string match ASYNC_DFF* $cell]} {
      incr registers
    } elseif {[string match fake* $cell]} {
      incr macros
    }
    dict set units $unit [list $registers $macros $slack $failing]
  }
  close $channel

  set channel [open $endpoints r]
  while {[gets $channel line] >= 0} {
    if {![regexp {^Endpoint (\S+), slack (-?[0-9.]+),} $line -> name value]} { continue }
    set unit [unit_of $name]
    if {![dict exists $units $unit]} { dict set units $unit {0 0 "" 0} }
    lassign [dict get $units $unit] registers macros slack failing
    if {$slack eq "" || $value < $slack} { set slack $value }
    if {$value < 0} { incr failing }
    dict set units $unit [list $registers $macros $slack $failing]
  }
  close $channel

  set report [open $path w]
  puts $report [format "%-18s %10s %7s %10s %9s" unit registers macros worst_ps failing]
  foreach unit [lsort [dict keys $units]] {
    lassign [dict get $units $unit] registers macros slack failing
    if {$slack eq ""} { set slack "-" } else { set slack [format %.1f $slack] }
    puts $report [format "%-18s %10d %7d %10s %9d" $unit $registers $macros $slack $failing]
  }
  close $report
}

proc worst_estimate_slack {path} {
  set worst ""
  set channel [open $path r]
  while {[gets $channel line] >= 0} {
    if {[regexp {^Path from .* slack (-?[0-9.]+)$} $line -> slack]} {
      if {$worst eq "" || $slack < $worst} { set worst $slack }
    }
  }
  close $channel
  return $worst
}

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------

set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir  $platform/lib/NLDM
set lef_dir  $platform/lef

# ASAP7 slow corner (SS), regular threshold (RVT) cells only
set cell_libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]

set macros     {fakeregfile_32x46 fakeregfile_128x64}
set macro_libs [lmap macro $macros { string cat $lib_dir/$macro.lib }]
set macro_lefs [lmap macro $macros { string cat $lef_dir/$macro.lef }]

# Same cells as the layout flow leaves out
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# The register file Liberty is in ns and exists for the typical corner only.
# It is read after the cells, since the first file read sets the time unit.
read_liberty -dont_use $dont_use {*}$cell_libs
read_liberty {*}$macro_libs

read_lef $lef_dir/asap7_tech_1x_201209.lef
read_lef $lef_dir/asap7sc7p5t_28_R_1x_220121a.lef
read_lef {*}$macro_lefs

# Build the buffer trees on enables and addresses that reach many macro and
# flop pins here, so that the netlist's own timing includes them.
set_layout_estimate -figures {pin_trees 4}

set_tie_cells -high {TIEHIx1_ASAP7_75t_R H} -low {TIELOx1_ASAP7_75t_R L}

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

# Files under rtl/macros/ are simulation models of the register files. They
# are dropped so that every macro stays a black box timed from its Liberty.
set include_dirs {}
set sources      {}
foreach file [read_file_list $flist] {
  if {$file ni $sources} { lappend sources $file }
}

set read_options [list -top $top -ignore_assertions]
foreach dir [lsort -unique $include_dirs] { lappend read_options -include $dir }
foreach param $params { lappend read_options -parameter $param }

# A netlist for equivalence checking keeps each register at the polarity of
# the source, and writes the inner stages that guide the proof.
if {$stages ne ""} {
  set_design_rules -same_polarity
}

read_rtl {*}$read_options {*}$sources
set_reset_inputs rst_n

# -----------------------------------------------------------------------------
# Constraints and synthesis
# -----------------------------------------------------------------------------

read_sdc $sdc

# A trade-off frees the period to find the shortest one the unit reaches.
# The netlist of such a run is a probe and is not taken to layout.
if {$stages ne ""} {
  if {$tradeoff ne ""} { error "synth.tcl: -stages is not taken with -tradeoff" }
  file delete -force $stages
  synthesize -stages $stages
} elseif {$tradeoff eq ""} {
  synthesize
} else {
  synthesize -tradeoff $tradeoff
}

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------

write_netlist $out/$top.v

report_results                            > $out/results.rpt
report_cell_usage                         > $out/cells.rpt
report_memories                           > $out/memories.rpt
report_estimate -path_count 4             > $out/estimate.rpt
report_checks -path_count $paths          > $out/paths.rpt
report_checks -path_count 20000 -format end > $out/endpoints.rpt
report_check_types                        > $out/drv.rpt

# Per unit: registers and macros counted from the netlist, slack among the
# endpoints listed above. Combinational cells carry no unit in their names,
# so cells and area are not split by unit.
write_unit_report $out/$top.v $out/endpoints.rpt $out/units.rpt

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------

# The estimate includes clock tree, placed wires and port buffers. The netlist
# figures take an ideal clock and lack the trees left to placement.
set period       [first_match $out/estimate.rpt {^Module \S+: period ([0-9.]+)}]
set wns_estimate [worst_estimate_slack $out/estimate.rpt]
set wns_netlist  [worst_slack]
set tns_netlist  [total_negative_slack]
set area         [first_match $out/results.rpt {^area (\S+)$}]
set cells        [first_match $out/results.rpt {^cells (\S+)$}]
set registers    [first_match $out/results.rpt {^registers (\S+)$}]

set summary [open $out/summary.txt w]
puts $summary [format "%-14s %s"   unit         $top]
puts $summary [format "%-14s %s"   params       [expr {[llength $params] ? [join $params " "] : "-"}]]
puts $summary [format "%-14s %s"   period_ps    $period]
puts $summary [format "%-14s %s"   wns_estimate $wns_estimate]
puts $summary [format "%-14s %.1f" wns_netlist  $wns_netlist]
puts $summary [format "%-14s %.1f" tns_netlist  $tns_netlist]
puts $summary [format "%-14s %s"   area_um2     $area]
puts $summary [format "%-14s %s"   cells        $cells]
puts $summary [format "%-14s %s"   registers    $registers]
close $summary
