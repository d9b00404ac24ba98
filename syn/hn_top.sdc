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
# reset tree exists (syn/pre_place.tcl).
set_input_delay -max $reset_delay_max -clock $clock_name $reset_port
set_input_delay -min $reset_delay_min -clock $clock_name $reset_port
set_driving_cell -lib_cell $port_driving_cell -pin $port_driving_pin $reset_port

# Constrain the outputs
set_output_delay -max $output_delay_max -clock $clock_name [all_outputs]
set_output_delay -min $output_delay_min -clock $clock_name [all_outputs]
set_load $output_load [all_outputs]

# Per-unit budgets

# The buffer's request ports are driven by registers in every requester: the read-pointer skids
# of the DMA (u_land.u_beat_queue, u_wdata.g_read_queue), the psum spill and reload units
# (u_req_skid) and post-processing (u_read_slot, u_write_slot), and the feeders' issue queue
# (u_issue_queue) with its credit and row counters. Each reaches its port through the skid's
# read-pointer mux or a few gates, and the feeders and post-processing also mask the valid with
# the decoded fault-flush state of the command processor. In the DMA and psum layouts these ports
# settle 17 to 23% of the period after the clock reaches the launching register. The buffer's own
# path from a request to its ready output (bank select, then arbitration) takes most of a period,
# so a unit layout of the buffer gives those inputs a quarter of the period instead of the default
# share. The full build has these ports inside and times the path from register to register.
set gbuf_request_share 0.25
set gbuf_request_delay_max [expr {$clock_period * $gbuf_request_share}]
set gbuf_request_pattern {^port_req(_valid)?\[}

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
