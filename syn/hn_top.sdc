# Hutton-NPU timing constraints

# Times are in picoseconds, the unit of the first standard-cell library.
set clock_name clk
set clock_port clk
set clock_period 2353

# Port budgets as shares of the period
set input_delay_max_share 0.40
set input_delay_min_share 0.02
set output_delay_max_share 0.40
set output_delay_min_share 0.02
set reset_delay_max_share 0.40
set reset_delay_min_share 0.02

set input_delay_max [expr {$clock_period * $input_delay_max_share}]
set input_delay_min [expr {$clock_period * $input_delay_min_share}]
set output_delay_max [expr {$clock_period * $output_delay_max_share}]
set output_delay_min [expr {$clock_period * $output_delay_min_share}]
set reset_delay_max [expr {$clock_period * $reset_delay_max_share}]
set reset_delay_min [expr {$clock_period * $reset_delay_min_share}]

# Port drive and load
set port_driving_cell BUFx2_ASAP7_75t_R
set port_driving_pin Y
set output_load 4.0

# Create the clock
create_clock -name $clock_name -period $clock_period [get_ports $clock_port]

# Split the inputs into reset and data
set reset_port [get_ports rst_n]
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ne "rst_n"} {
    lappend data_inputs $port
  }
}

# Constrain the data inputs
set_input_delay -max $input_delay_max -clock $clock_name $data_inputs
set_input_delay -min $input_delay_min -clock $clock_name $data_inputs
set_driving_cell -lib_cell $port_driving_cell -pin $port_driving_pin $data_inputs

# Constrain the reset input. Its recovery and removal checks count from placement on, when the
# reset tree exists (syn/pre_place.tcl, syn/post_floorplan.tcl).
set_input_delay -max $reset_delay_max -clock $clock_name $reset_port
set_input_delay -min $reset_delay_min -clock $clock_name $reset_port
set_driving_cell -lib_cell $port_driving_cell -pin $port_driving_pin $reset_port

# Constrain the outputs
set_output_delay -max $output_delay_max -clock $clock_name [all_outputs]
set_output_delay -min $output_delay_min -clock $clock_name [all_outputs]
set_load $output_load [all_outputs]

# Minimum budgets of a unit layout

# Inside the block every unit port, the reset included, is driven by a register of a neighbouring
# unit on the same clock tree, so an input changes no earlier than that register's clock latency
# plus its clock-to-output delay. Timed from the bare clock edge, the minimum input share lies far
# below a large unit's insertion delay (178 ps at the fast corner and 361 to 375 ps at the slow one
# in the command processor), so hold repair can pad its input paths. A unit layout therefore times
# its minimum budgets from the clock arrival at one of its own registers on the ungated clock,
# which follows its clock tree at each corner. An input changes no earlier than the least
# clock-to-output delay of a register at the fast corner (32 ps, taken as 31) after that arrival,
# less 10 ps for the skew between the reference and the driving register (the command processor's
# tree has 13.6 ps at the slow corner and about half that at the fast one). Each output is held to
# the same figure, so that it never changes earlier than its neighbour's input assumes. The slow
# corner's hold checks use the fast corner's figure and are pessimistic. The maximum budgets still
# count from the clock edge. The block's own ports (hn_top) face registers of another clock tree
# and keep the shares above; a full build has no unit ports.
set top_design hn_top
set register_clock_to_output_min 31
set unit_skew_allowance 10
set unit_delay_min [expr {$register_clock_to_output_min - $unit_skew_allowance}]

if {[current_design] ne $top_design} {
  # Find the registers on the ungated clock
  set clock_net_name [get_full_name [get_nets -of_objects [get_ports $clock_port]]]
  set ungated_clock_pins {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    if {[get_full_name [get_nets -of_objects $pin]] eq $clock_net_name} {
      lappend ungated_clock_pins [get_full_name $pin]
    }
  }
  if {[llength $ungated_clock_pins] == 0} {
    error "hn_top.sdc: [current_design] has no register on the net of port $clock_port"
  }

  # Time the minimum budgets from the first of them by name
  set reference_pin [get_pins [lindex [lsort $ungated_clock_pins] 0]]
  set_input_delay -min $unit_delay_min -clock $clock_name -reference_pin $reference_pin \
    [concat $data_inputs [list $reset_port]]
  set_output_delay -min [expr {-$unit_delay_min}] -clock $clock_name -reference_pin $reference_pin \
    [all_outputs]
}

# Per-unit budgets

# Every requester drives the buffer's request ports from registers of its own unit, and no input
# port of the unit lies on the path: the read-pointer skids of the DMA (u_land.u_beat_queue,
# u_wdata.g_read_queue), the psum spill and reload units (u_req_skid) and post-processing
# (u_read_slot, and the request register of u_write_port), and the feeders' issue queue
# (u_issue_queue) with its credit and row counters. Each reaches its port through the skid's
# read-pointer mux or a few gates. The feeders and post-processing mask the valid during a fault
# flush with their own copies of the flush (request_flush_q), which load the command processor's
# cmd_flush_next a cycle ahead. In the DMA and psum layouts these ports settle 17 to 23% of the
# period after the clock reaches the launching register. The buffer's own path from a request to its
# ready output (bank select, then arbitration) takes most of a period, so a unit layout of the
# buffer gives those inputs a quarter of the period instead of the default share. The bank sleep
# requests take the same path into the grant, and the power manager drives each of them from its
# bank state register through one compare, so they get the same share. The full build has these
# ports inside and times the path from register to register.
set gbuf_request_share 0.25
set gbuf_request_delay_max [expr {$clock_period * $gbuf_request_share}]
set gbuf_request_pattern {^(port_req(_valid)?|power_gbuf_sleep_req)\[}

# Apply the request budget to the buffer's request inputs
set gbuf_request_inputs {}
foreach port $data_inputs {
  if {[regexp $gbuf_request_pattern [get_full_name $port]]} {
    lappend gbuf_request_inputs $port
  }
}
if {[llength $gbuf_request_inputs] > 0} {
  set_input_delay -max $gbuf_request_delay_max -clock $clock_name $gbuf_request_inputs
}
