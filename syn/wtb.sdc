# wtb_top timing constraints, times in ps (ASAP7 units)

set sys_period 2778
set ref_period 20000

# clk_net may run anywhere from 100 to 250 MHz, so it is timed at 250 MHz
set net_period 4000

# Clocks
create_clock -name clk_sys -period $sys_period [get_ports clk_sys]
create_clock -name clk_ref -period $ref_period [get_ports clk_ref]
create_clock -name clk_net -period $net_period [get_ports clk_net]

# Layout margin
# Synthesis spends every picosecond of slack it is given on area, so a netlist that meets the
# period exactly has nothing left for placement and routing. We hold back a tenth of each period
# as setup uncertainty until a layout shows what it really needs.
set sys_margin 278
set ref_margin 2000
set net_margin 400
set_clock_uncertainty -setup $sys_margin [get_clocks clk_sys]
set_clock_uncertainty -setup $ref_margin [get_clocks clk_ref]
set_clock_uncertainty -setup $net_margin [get_clocks clk_net]

# Crossings
# The two clocks are asynchronous. We do not declare them as asynchronous clock
# groups, because that would leave the crossing buses untimed. Every crossing bus
# is held stable while its handshake passes a two-stage synchronizer in the
# receiving domain, so it only has to settle within one period of that domain.
# Hold between the clocks has no meaning and is not checked.
set_max_delay $ref_period -ignore_clock_latency -from [get_clocks clk_sys] -to [get_clocks clk_ref]
set_max_delay $sys_period -ignore_clock_latency -from [get_clocks clk_ref] -to [get_clocks clk_sys]
set_false_path -hold -from [get_clocks clk_sys] -to [get_clocks clk_ref]
set_false_path -hold -from [get_clocks clk_ref] -to [get_clocks clk_sys]

# clk_net is asynchronous to both other clocks and meets only clk_ref. The network holding
# register is written 16 ticks before it can change again and is read by clk_ref one cycle
# after its flag has passed two stages, so like the other held buses it has one clk_ref
# period. The Gray tick count going the other way is kept within one clk_net period, well
# inside the tick period, so no clk_net sample mixes the bits of two steps.
set_max_delay $ref_period -ignore_clock_latency -from [get_clocks clk_net] -to [get_clocks clk_ref]
set_max_delay $net_period -ignore_clock_latency -from [get_clocks clk_ref] -to [get_clocks clk_net]
set_false_path -hold -from [get_clocks clk_net] -to [get_clocks clk_ref]
set_false_path -hold -from [get_clocks clk_ref] -to [get_clocks clk_net]

# Activity codes
# The activity codes of clk_sys and clk_net are Gray counts that step at every edge of their own
# clock, and clk_ref samples them on the fly instead of waiting for a held value. Under the bound
# of one clk_ref period their bits could arrive several steps apart, and a sample would mix an old
# and a new code. With clk_net at 100 MHz and clk_ref 3% fast a running clk_net could then read as
# stopped. Each bit therefore has to reach the first synchronizer stage within one period of its
# own clock, which is the shortest one it may run at.
# A pattern that does not find exactly one register per bit is an error, which stops the layout,
# so that a renamed or merged register cannot fall back to the loose bound. The network bridge is
# present when registers run on clk_net. The layout report lists the paths of act_code_paths.

proc wtb_code_registers {pattern bits} {
  set cells [get_cells $pattern]
  if {[llength $cells] != $bits} {
    error "constraints: $pattern finds [llength $cells] registers instead of $bits"
  }
  return $cells
}

set act_code_paths [list $sys_period u_snap_bridge.act_gray_q* u_snap_bridge.u_act_sync.meta_q* 5]
if {[llength [all_registers -clock clk_net]] > 0} {
  lappend act_code_paths $net_period g_net.u_net_bridge.act_gray_q* \
    g_net.u_net_bridge.u_act_sync.u_sync.meta_q* 4
}
foreach {bound from to bits} $act_code_paths {
  set_max_delay $bound -ignore_clock_latency -from [wtb_code_registers $from $bits] \
    -to [wtb_code_registers $to $bits]
}

# The kept vote levels of the tick bridge are read by clk_ref without a synchronizer when the
# vote reloads after a clk_ref reset or stall. They change only with a bundle that the vote
# itself sends after that reload, so they are held during the read, and the clk_sys to clk_ref
# bound above times them like the other held buses.

# Port budgets
set sys_in_max  [expr {0.4 * $sys_period}]
set sys_in_min  [expr {0.05 * $sys_period}]
set sys_out_max [expr {0.4 * $sys_period}]
set sys_out_min 0
set ref_in_max  [expr {0.4 * $ref_period}]
set ref_in_min  [expr {0.05 * $ref_period}]
set ref_out_max [expr {0.4 * $ref_period}]
set ref_out_min 0
set net_in_max  [expr {0.4 * $net_period}]
set net_in_min  [expr {0.05 * $net_period}]

# The freshness inputs are asynchronous, but they are timed against clk_sys,
# which samples them, and fault_in against clk_ref, which synchronizes it.
set sys_inputs [get_ports {
  rst_sys_n
  paddr psel penable pwrite pwdata pstrb pprot
  fresh_evt_tgl fresh_evt_seq fresh_evt_crc
}]
set sys_outputs [get_ports {
  prdata pready pslverr
  sys_irq
  tb_time tb_valid tb_status
}]
set ref_inputs [get_ports {
  rst_ref_n
  fault_in
}]
set ref_outputs [get_ports {
  irq nmi reset_req safe_state error_out
}]
set net_inputs [get_ports {
  rst_net_n
  net_sec net_nsec net_valid
}]

# Inputs
set_input_delay -max $sys_in_max -clock clk_sys $sys_inputs
set_input_delay -min $sys_in_min -clock clk_sys $sys_inputs
set_input_delay -max $ref_in_max -clock clk_ref $ref_inputs
set_input_delay -min $ref_in_min -clock clk_ref $ref_inputs
set_input_delay -max $net_in_max -clock clk_net $net_inputs
set_input_delay -min $net_in_min -clock clk_net $net_inputs

# Outputs
set_output_delay -max $sys_out_max -clock clk_sys $sys_outputs
set_output_delay -min $sys_out_min -clock clk_sys $sys_outputs
set_output_delay -max $ref_out_max -clock clk_ref $ref_outputs
set_output_delay -min $ref_out_min -clock clk_ref $ref_outputs

# Resets
# Every reset pin asserts its domain at once and is released through a
# reset synchronizer, so no path from them is timed.
set_false_path -from [get_ports {rst_sys_n rst_ref_n rst_net_n}]
