# Cooperstown-GNSS constraints for the builds and their units (times in ps)

set core_period 2777.8
set fe_period 24437.9

# Port budgets
# A path between units must fit in one period, with 10% left for the wire
# between the unit tops and the clock offset between their trees. A unit keeps
# 30% of the period from a register to an output and 45% from an input to a
# register. A ready that follows its valid straight through a unit gets 15%
# from input to output, so a register path out of one unit, through such a
# unit and back takes 30 + 15 + 45 = 90%. The maxima are the neighbours' shares
# and add up to 125% of the period.
set input_max_share 0.55
set output_max_share 0.70
set through_share 0.15

# Hold between units
# Inputs assume that a neighbour's output changes no earlier than 20 ps after
# the clock. Outputs are held 50 ps (a negative minimum output delay), which
# leaves 30 ps for a neighbour whose tree reaches its flops later than ours.
set input_min 20
set output_hold 50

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
set_output_delay -clock $core_port_clock -min [expr {-$output_hold}] $core_outputs

# A path from input to output would otherwise get 1 - 0.55 - 0.70 of a period.
# A maximum delay counts the input and output delays of its ports, so it is
# given as the sum of the three shares.
set through_max [expr {($input_max_share + $output_max_share + $through_share) * $core_period}]
if {[llength $core_inputs] > 0 && [llength $core_outputs] > 0} {
  set_max_delay -from $core_inputs -to $core_outputs $through_max
}

if {[llength $fe_clock_port] > 0} {
  if {[llength $fe_inputs] > 0} {
    set_input_delay -clock $fe_port_clock -max [expr {$input_max_share * $fe_period}] $fe_inputs
    set_input_delay -clock $fe_port_clock -min $input_min $fe_inputs
  }
  if {[llength $fe_outputs] > 0} {
    set_output_delay -clock $fe_port_clock -max [expr {$output_max_share * $fe_period}] $fe_outputs
    set_output_delay -clock $fe_port_clock -min [expr {-$output_hold}] $fe_outputs
  }
}

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [delete_from_list [all_inputs] $clock_ports]
set_load 2 [all_outputs]

# Clock crossings
# Every register path between clk and fe_clk is bounded by one core period of
# data path alone, and its hold is not checked, because the clocks have no
# fixed phase and each crossing takes a new value at whichever edge first sees
# it. One core period is one period of the capturing clock into clk and less
# than that into fe_clk. It is needed by
# - the Gray pointers of u_fifo and u_event_fifo, which may step on every core
#   edge,
# - the FIFO storage, which the core reads two edges after the write pointer
#   has passed its synchronizer,
# - the PPS target, width and late flag of u_pps, taken once the toggle has
#   passed u_req_sync or u_done_sync,
# - the bits and toggles through u_ack_sync, u_req_sync, u_done_sync,
#   u_enable_sync, u_capturing_sync and the FIFOs' peer and pong
#   synchronizers, and the Gray-coded drop count through u_dropped_sync.
# The clocks are named pair by pair, because the layout deletes the virtual
# ones.
#
# Synthesis gives a pin one required time for all its paths, so there a bound
# into fe_clk would also fall on the fe_rst_n path into the same synchronizer
# flops. Synthesis bounds that direction by one fe period, and the layout,
# which times each path on its own, by one core period.
set into_fe_bound $fe_period
if {[info exists ::env(CPG_IO_CLOCKS)] && $::env(CPG_IO_CLOCKS) == 1} {
  set into_fe_bound $core_period
}
if {[llength $fe_clock_port] > 0} {
  foreach {launch capture bound} [list $core_group $fe_group $into_fe_bound \
      $fe_group $core_group $core_period] {
    foreach from $launch {
      foreach to $capture {
        set_max_delay -ignore_clock_latency -from [get_clocks $from] -to [get_clocks $to] $bound
        set_false_path -hold -from [get_clocks $from] -to [get_clocks $to]
      }
    }
  }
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
