# wtb_top timing constraints, times in ps (ASAP7 units)

set sys_period 2778
set ref_period 20000

# Clocks
create_clock -name clk_sys -period $sys_period [get_ports clk_sys]
create_clock -name clk_ref -period $ref_period [get_ports clk_ref]

# Layout margin
# Synthesis spends every picosecond of slack it is given on area, so a netlist that meets the
# period exactly has nothing left for placement and routing. We hold back a tenth of each period
# as setup uncertainty until a layout shows what it really needs.
set sys_margin 278
set ref_margin 2000
set_clock_uncertainty -setup $sys_margin [get_clocks clk_sys]
set_clock_uncertainty -setup $ref_margin [get_clocks clk_ref]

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

# Port budgets
set sys_in_max  [expr {0.4 * $sys_period}]
set sys_in_min  [expr {0.05 * $sys_period}]
set sys_out_max [expr {0.4 * $sys_period}]
set sys_out_min 0
set ref_in_max  [expr {0.4 * $ref_period}]
set ref_in_min  [expr {0.05 * $ref_period}]
set ref_out_max [expr {0.4 * $ref_period}]
set ref_out_min 0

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

# Inputs
set_input_delay -max $sys_in_max -clock clk_sys $sys_inputs
set_input_delay -min $sys_in_min -clock clk_sys $sys_inputs
set_input_delay -max $ref_in_max -clock clk_ref $ref_inputs
set_input_delay -min $ref_in_min -clock clk_ref $ref_inputs

# Outputs
set_output_delay -max $sys_out_max -clock clk_sys $sys_outputs
set_output_delay -min $sys_out_min -clock clk_sys $sys_outputs
set_output_delay -max $ref_out_max -clock clk_ref $ref_outputs
set_output_delay -min $ref_out_min -clock clk_ref $ref_outputs

# Resets
# Both reset pins assert their domain at once and are released through a
# reset synchronizer, so no path from them is timed.
set_false_path -from [get_ports {rst_sys_n rst_ref_n}]
