# Figures of a finished layout, read back from its DEF and SPEF by OpenROAD
#
# Environment: PNR_RESULTS and PNR_REPORTS (the flow's results and reports folders),
# PNR_SDC (the design's constraints) and PLATFORM_DIR (the ASAP7 platform folder).

proc fail {message} {
  puts "ERROR: $message"
  exit 1
}

foreach name {PNR_RESULTS PNR_REPORTS PNR_SDC PLATFORM_DIR} {
  if {![info exists ::env($name)]} {
    fail "$name is not set"
  }
}
set results $::env(PNR_RESULTS)
set platform $::env(PLATFORM_DIR)
foreach file [list $results/6_final.def $results/6_final.spef $::env(PNR_REPORTS)/5_route_drc.rpt] {
  if {![file exists $file]} {
    fail "$file is missing"
  }
}

# Libraries of both corners, the same files as the flow's corners
set lib_dir $platform/lib/NLDM
define_corners WC BC
foreach {corner tag} {WC SS BC FF} {
  foreach {group issue} {AO 211120 INVBUF 220122 OA 211120 SIMPLE 211120} {
    read_liberty -corner $corner $lib_dir/asap7sc7p5t_${group}_RVT_${tag}_nldm_${issue}.lib.gz
  }
  read_liberty -corner $corner $lib_dir/asap7sc7p5t_SEQ_RVT_${tag}_nldm_220123.lib
}
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
read_def $results/6_final.def
read_sdc $::env(PNR_SDC)
set_propagated_clock [all_clocks]
read_spef -corner WC $results/6_final.spef
read_spef -corner BC $results/6_final.spef

# Cells
set block [ord::get_db_block]
set logic 0
set physical 0
set flops 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {[string match CORE_* $type] && $type ne "CORE"} {
    incr physical
    continue
  }
  if {[$master isFiller]} {
    incr physical
    continue
  }
  incr logic
  if {[$master isSequential]} {
    incr flops
  }
}
puts "cells: $logic"
puts "flip-flops: $flops"
puts "physical cells: $physical"

# Routing: every signal net with more than one pin has wires
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    if {$unrouted <= 20} {
      puts "unrouted net: [$net getName]"
    }
  }
}
puts "signal nets: $nets"
puts "unrouted nets: $unrouted"

# Router DRC report: one entry per violation
set drc [open $::env(PNR_REPORTS)/5_route_drc.rpt]
set violations [regexp -all -line {^\s*violation type:} [read $drc]]
close $drc
puts "router drc violations: $violations"

# Constraints and parasitics
puts "== constraint checks"
check_setup -verbose -no_input_delay -no_output_delay -no_clock -loops

# Parasitics: a driver without them counts only where its net has a load, because the
# router leaves no wire on an unused output such as the carry of a half adder.
sta::redirect_string_begin
report_parasitic_annotation -report_unannotated
set annotation [sta::redirect_string_end]
set loaded 0
set unloaded 0
foreach line [split $annotation "\n"] {
  set name [string trim $line]
  if {$name eq "" || [string match "Found *" $name]} {
    continue
  }
  set iterm [$block findITerm $name]
  if {$iterm eq "NULL"} {
    set bterm [$block findBTerm $name]
    if {$bterm eq "NULL"} {
      fail "unannotated driver $name is neither a cell pin nor a port"
    }
    set net [$bterm getNet]
  } else {
    set net [$iterm getNet]
  }
  if {$net ne "NULL" && [llength [$net getITerms]] + [llength [$net getBTerms]] > 1} {
    incr loaded
    puts "unannotated driver with loads: $name"
  } else {
    incr unloaded
  }
}
puts "unannotated drivers: $loaded"
puts "unannotated drivers without loads: $unloaded"

# Timing per corner
foreach corner {WC BC} {
  puts "setup slack $corner: [format %.1f [sta::worst_slack -scene $corner -max]]"
  puts "hold slack $corner: [format %.1f [sta::worst_slack -scene $corner -min]]"
}

# Timing per clock, from the path group of each clock. A clock without registers in this build
# has no path and reports none.
proc worst_slack_of {args} {
  set ends [find_timing_paths {*}$args -group_path_count 1 -endpoint_path_count 1 -sort_by_slack]
  if {[llength $ends] == 0} {
    return none
  }
  return [format %.1f [get_property [lindex $ends 0] slack]]
}

set clock_names {}
foreach clock [all_clocks] {
  lappend clock_names [get_property $clock name]
}
puts "clocks: [join [lsort $clock_names]]"
foreach name [lsort $clock_names] {
  set period [format %.1f [get_property [get_clocks $name] period]]
  puts "clock $name: period $period, registers [llength [all_registers -clock $name]]"
  foreach corner {WC BC} {
    foreach {kind delay} {setup max hold min} {
      puts "$kind slack $name $corner: [worst_slack_of -path_group $name -path_delay $delay \
        -scenes $corner]"
    }
  }
}
foreach corner {WC BC} {
  foreach kind {max min} {
    puts "== worst $kind path, corner $corner"
    report_checks -path_delay $kind -scenes $corner -format full_clock_expanded -digits 1
  }
}

# Activity codes, each bit against the bound of its own clock (act_code_paths of the constraints)
# Every bit needs its own bounded path, so fewer paths than bits stop the report.
if {![info exists act_code_paths] || [llength $act_code_paths] == 0} {
  fail "the constraints list no activity code paths"
}
foreach corner {WC BC} {
  foreach {bound from to bits} $act_code_paths {
    set ends [find_timing_paths -path_delay max -scenes $corner -from [get_cells $from] \
      -to [get_cells $to] -group_path_count $bits -endpoint_path_count 1 -sort_by_slack]
    if {[llength $ends] != $bits} {
      fail "activity code $from has [llength $ends] timed paths instead of $bits at $corner"
    }
    set worst [lindex $ends 0]
    set source [get_property [get_property $worst startpoint_clock] name]
    set sink [get_property [get_property $worst endpoint_clock] name]
    puts "activity code $source to $sink $corner: slack [format %.1f [get_property $worst slack]],\
      bound $bound, bits $bits"
    puts "== activity code $from to $to, bound $bound, corner $corner"
    report_checks -path_delay max -scenes $corner -from [get_cells $from] -to [get_cells $to] \
      -group_path_count $bits -endpoint_path_count 1 -format end -digits 1
  }
}
foreach corner {WC BC} {
  puts "== unconstrained and limit checks, corner $corner"
  report_check_types -scenes $corner -max_slew -max_capacitance -max_fanout -violators
}
