# Synthesis of one build of the design with gatesyn
#
# gatesyn tools/synth.tcl top=T files=LIST sdc=SDC out=DIR threads=N libs='..' dont_use='..' params='N=V ..'
#   resets='PORT ..' clocks='NAME ..' [stages=DIR]
# writes DIR/netlist.v, DIR/removed.txt, DIR/estimate.txt, DIR/slack_<clock>.txt, DIR/endpoints.txt and DIR/cells.txt

foreach word $argv {
  set eq [string first = $word]
  if {$eq < 1} {
    error "argument '$word' is not NAME=VALUE"
  }
  set arg([string range $word 0 [expr {$eq - 1}]]) [string range $word [expr {$eq + 1}] end]
}
foreach name {top files sdc out threads libs dont_use params resets clocks} {
  if {![info exists arg($name)]} {
    error "argument $name= is missing"
  }
}

# File list: one file a line, // comments
set sources {}
set list [open $arg(files)]
foreach line [split [read $list] "\n"] {
  regsub {//.*$} $line {} line
  set line [string trim $line]
  if {$line ne ""} {
    lappend sources $line
  }
}
close $list

set_thread_count $arg(threads)
read_liberty -dont_use $arg(dont_use) {*}$arg(libs)

set read_options [list -top $arg(top)]
foreach param $arg(params) {
  lappend read_options -parameter $param
}
read_rtl {*}$read_options {*}$sources

# Registers store the value of the source, never its complement, so that names in the netlist
# carry the values of the RTL. The redundant copies are held by their attributes in the source.
# Every reset pin of the design is named, because only the named ones count as resets once the
# list is given.
set_design_rules -same_polarity
set_reset_inputs $arg(resets)

read_sdc $arg(sdc)
set synth_options [list -removed $arg(out)/removed.txt]
if {[info exists arg(stages)]} {
  lappend synth_options -stages $arg(stages)
}
synthesize {*}$synth_options

write_netlist $arg(out)/netlist.v
report_estimate -path_count 4 > $arg(out)/estimate.txt
report_cell_usage > $arg(out)/cells.txt
report_checks -path_count 40 -format end -digits 0 > $arg(out)/endpoints.txt
foreach clock $arg(clocks) {
  report_checks -to [get_clocks $clock] -path_count 1 -digits 0 > $arg(out)/slack_$clock.txt
}
report_results
