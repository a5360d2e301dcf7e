# Cooperstown-GNSS constraints for the builds and their units (times in ps)

set core_period 2780
set fe_period 24440

# Port budgets as shares of the port's own clock period
set input_max_share 0.30
set output_max_share 0.30
set input_min 20
set output_min 0

# Clocks
create_clock -name clk -period $core_period [get_ports clk]
set clock_ports [get_ports clk]

set fe_clock_port [get_ports -quiet fe_clk]
if {[llength $fe_clock_port] > 0} {
  create_clock -name fe_clk -period $fe_period $fe_clock_port
  lappend clock_ports $fe_clock_port
}

# Port clocks
# In layout the ports are timed against virtual clocks of the same periods.
# After clock tree synthesis the layout counts each port delay from the real
# clock's arrival at one of the unit's own registers, because the registers of
# a neighbouring unit hang on the same tree. Synthesis has ideal clocks and
# times the ports against the real ones.
set core_port_clock clk
set fe_port_clock fe_clk
set core_group [list clk]
set fe_group [list fe_clk]
if {[info exists ::env(CPG_IO_CLOCKS)] && $::env(CPG_IO_CLOCKS) == 1} {
  create_clock -name clk_io -period $core_period
  set core_port_clock clk_io
  lappend core_group clk_io
  if {[llength $fe_clock_port] > 0} {
    create_clock -name fe_clk_io -period $fe_period
    set fe_port_clock fe_clk_io
    lappend fe_group fe_clk_io
  }
}

# Clock uncertainty
# The setup figure stands for the jitter of the clock source. Skew is left to
# clock tree synthesis and the propagated clocks after it.
set_clock_uncertainty -setup 50 [all_clocks]
set_clock_uncertainty -hold 10 [all_clocks]

# Ports of the fe_clk domain
set fe_inputs [get_ports -quiet {fe_rst_n l1_valid l1_i l1_q l5_valid l5_i l5_q event_in}]
set fe_outputs [get_ports -quiet {pps}]

set core_inputs [all_inputs]
foreach port [concat $clock_ports $fe_inputs] {
  set core_inputs [delete_from_list $core_inputs $port]
}
set core_outputs [all_outputs]
foreach port $fe_outputs {
  set core_outputs [delete_from_list $core_outputs $port]
}

# Port delays
set_input_delay -clock $core_port_clock -max [expr {$input_max_share * $core_period}] $core_inputs
set_input_delay -clock $core_port_clock -min $input_min $core_inputs
set_output_delay -clock $core_port_clock -max [expr {$output_max_share * $core_period}] $core_outputs
set_output_delay -clock $core_port_clock -min $output_min $core_outputs

if {[llength $fe_clock_port] > 0} {
  if {[llength $fe_inputs] > 0} {
    set_input_delay -clock $fe_port_clock -max [expr {$input_max_share * $fe_period}] $fe_inputs
    set_input_delay -clock $fe_port_clock -min $input_min $fe_inputs
  }
  if {[llength $fe_outputs] > 0} {
    set_output_delay -clock $fe_port_clock -max [expr {$output_max_share * $fe_period}] $fe_outputs
    set_output_delay -clock $fe_port_clock -min $output_min $fe_outputs
  }
}

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [delete_from_list [all_inputs] $clock_ports]
set_load 2 [all_outputs]

# Clock crossings
# Every path between clk and fe_clk passes the synchronizer or the dual-clock
# FIFO wrapper, so the clocks are declared asynchronous. We tried a bound of one
# core period on these paths instead, but synthesis then gave each fe-side
# synchronizer flop one required time for both clocks and missed on its reset
# input. The Gray-coded FIFO pointers therefore carry no skew bound here, and
# their spread must be checked in the routed layout.
if {[llength $fe_clock_port] > 0} {
  set_clock_groups -asynchronous -group [get_clocks $core_group] -group [get_clocks $fe_group]
}

# Asynchronous inputs
# The event pin changes at any time and is sampled only by its synchronizer.
set event_port [get_ports -quiet event_in]
if {[llength $event_port] > 0} {
  set_false_path -from $event_port
}

# The external resets reach only the clear pins of the reset synchronizers,
# whose release is synchronized to their own clock. Inside the core every
# register resets synchronously, so the unit ports rst_n and fe_rst_n stay timed.
set async_pins [all_registers -async_pins]
if {[llength $async_pins] > 0} {
  set_false_path -to $async_pins
}
