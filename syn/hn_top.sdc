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

# Unit layouts

# Inside the block every unit port, the reset included, is driven by a register of a neighbouring
# unit on the same clock tree. A unit layout therefore times its port budgets from the clock
# arrival at one of its own registers on the ungated clock, which follows its clock tree at each
# corner, as the block's balanced tree would. Both units at a boundary then count from the same
# edge, and the clock insertion delay of a large unit (361 to 375 ps at the slow corner in the
# command processor) neither pads its input paths nor is charged to its outputs. The block's own
# ports (hn_top) face registers of another clock tree and keep the shares above; a full build has
# no unit ports.
set top_design hn_top

# An input changes no earlier than the least clock-to-output delay of a register at the fast
# corner (32 ps, taken as 31) after the reference, less 10 ps for the skew between the reference
# and the driving register (the command processor's tree has 13.6 ps at the slow corner and about
# half that at the fast one). Each output is held to the same figure, so that it never changes
# earlier than its neighbour's input assumes. The slow corner's hold checks use the fast corner's
# figure and are pessimistic.
set register_clock_to_output_min 31
set unit_skew_allowance 10
set unit_delay_min [expr {$register_clock_to_output_min - $unit_skew_allowance}]

# Maximum budgets of unit ports, as shares of the period: unit, direction, pattern of the port name
# without its bit index, share, reason. The first row that matches a port applies. For every net
# between two units the driving unit's output share plus the receiving unit's input share is at
# least 1, so a path across the boundary fits one period when both layouts meet their budgets. A
# port that passes a unit from an input to an output has the two shares of that unit plus its own
# path inside one period. Rows without a reason give inputs 0.40 and outputs 0.60: those outputs
# settle within 30% of the period and those inputs' deepest paths take 38%. The figures in the
# reasons were timed on each unit's synthesized netlist with ideal wires, from register to port
# and from port to register and port, as shares of the period.
set unit_port_budgets {
  {hn_regs     in  {^s_axil_}                          0.40 {block port}}
  {hn_regs     out {^(s_axil_|irq$)}                   0.40 {block port}}
  {hn_regs     out {^regs_cmd_}                        0.85 {drives the job queue's 62% paths in the command processor from flops}}
  {hn_regs     out {^regs_gbuf_}                       0.60 {}}
  {hn_regs     in  {^power_regs_bank_awake$}           0.50 {feed-through of the buffer's awake bits in the power manager}}
  {hn_regs     in  {^(cmd|cluster|gbuf|power)_regs_}   0.40 {}}

  {hn_cmd      in  {^regs_cmd_}                        0.15 {job queue limit and issue paths from the doorbell tail and ring take 62%}}
  {hn_cmd      in  {^dma_cmd_write_ready$}             0.40 {}}
  {hn_cmd      in  {^dma_cmd_}                         0.30 {descriptor slot paths from the done words and the read ready take up to 50%}}
  {hn_cmd      in  {_cmd_cfg_ready$}                   0.50 {psum and post-processing pass the flush to their configuration ready}}
  {hn_cmd      in  {_cmd_(done|ecc|ecc_valid)$}        0.40 {}}
  {hn_cmd      out {^cmd_feeder_cfg$}                  0.75 {feeds the feeders' 56% paths into their shadow window registers}}
  {hn_cmd      out {^cmd_flush_next$}                  0.25 {the feeders and post-processing load it at once into their copies of the flush}}
  {hn_cmd      out {^cmd_(flush|sources_stop)$}        0.75 {feeds the feeders' 54% paths into their loop indexes}}
  {hn_cmd      out {^cmd_}                             0.60 {}}

  {hn_dma      in  {^m_axi_}                           0.40 {block port}}
  {hn_dma      out {^m_axi_}                           0.40 {block port}}
  {hn_dma      in  {^cmd_dma_}                         0.40 {}}
  {hn_dma      out {^dma_cmd_write_ready$}             0.60 {}}
  {hn_dma      out {^dma_cmd_}                         0.70 {feeds the command processor's 50% descriptor slot paths}}
  {hn_dma      out {^dma_gbuf_}                        0.75 {buffer request, from the read-pointer skids of u_land.u_beat_queue and u_wdata.g_read_queue}}
  {hn_dma      in  {^gbuf_dma_(write|read)_ready$}     0.60 {buffer ready}}
  {hn_dma      in  {^gbuf_dma_read_data}               0.40 {}}
  {hn_dma      out {^dma_wpath_}                       0.70 {the weight path feeds the reserve beats through to its reserve ready}}
  {hn_dma      in  {^wpath_dma_}                       0.50 {the reserve ready settles 33% into the period and is also a feed-through}}

  {hn_gbuf     in  {^(port_req|port_req_valid|power_gbuf_sleep_req)$} 0.25 {bank select and arbitration take 29% from a request or sleep request to the ready}}
  {hn_gbuf     out {^port_req_ready$}                  0.40 {buffer ready}}
  {hn_gbuf     out {^port_rsp_}                        0.60 {}}
  {hn_gbuf     in  {^regs_gbuf_}                       0.40 {}}
  {hn_gbuf     out {^gbuf_(regs|power)_}               0.60 {}}

  {hn_wpath    in  {^cmd_wpath_cfg}                    0.40 {}}
  {hn_wpath    out {^wpath_cmd_cfg_ready$}             0.50 {configuration ready}}
  {hn_wpath    out {^wpath_cmd_done$}                  0.60 {}}
  {hn_wpath    in  {^cmd_(flush|sources_stop)$}        0.30 {flush}}
  {hn_wpath    in  {^dma_wpath_}                       0.30 {reaches the reserve ready, a feed-through}}
  {hn_wpath    out {^wpath_dma_}                       0.50 {the reserve ready settles 33% into the period and is also a feed-through}}
  {hn_wpath    out {^wpath_mesh_}                      0.50 {mesh ingress}}
  {hn_wpath    in  {^mesh_wpath_ready$}                0.40 {}}

  {hn_feeders  in  {^cmd_feeder_cfg$}                  0.25 {shadow window registers take 56% from the configuration}}
  {hn_feeders  in  {^cmd_feeder_cfg_valid$}            0.40 {}}
  {hn_feeders  out {^feeder_cmd_cfg_ready$}            0.50 {configuration ready}}
  {hn_feeders  out {^feeder_cmd_}                      0.60 {}}
  {hn_feeders  in  {^cmd_flush_next$}                  0.75 {loads request_flush_q at once}}
  {hn_feeders  in  {^cmd_(flush|sources_stop)$}        0.25 {the loop indexes take 54% from the flush}}
  {hn_feeders  out {^feeder_gbuf_}                     0.75 {buffer request, from u_issue_queue, its counters and request_flush_q}}
  {hn_feeders  in  {^gbuf_feeder_ready$}               0.60 {buffer ready}}
  {hn_feeders  in  {^gbuf_feeder_rsp_}                 0.40 {}}
  {hn_feeders  out {^feeder_mesh_}                     0.50 {mesh ingress}}
  {hn_feeders  in  {^mesh_feeder_ready$}               0.40 {}}

  {hn_mesh     in  {^cfg(_valid)?$}                    0.40 {}}
  {hn_mesh     out {^cfg_ready$}                       0.50 {configuration ready}}
  {hn_mesh     in  {^(west|east)_(valid|flit)$}        0.50 {mesh ingress, from an output FIFO's read mux that settles 28% into the period}}
  {hn_mesh     out {^(west|east)_ready$}               0.60 {}}
  {hn_mesh     out {^local_(valid|flit)$}              0.40 {a router's local output passes its route select and settles 38% into the period}}
  {hn_mesh     in  {^local_ready$}                     0.40 {}}
  {hn_mesh     in  {^flush$}                           0.30 {flush}}

  {hn_cluster  in  {^cfg(_valid)?$}                    0.40 {}}
  {hn_cluster  out {^cfg_ready$}                       0.50 {configuration ready}}
  {hn_cluster  in  {^(act|weight)_(valid|flit)$}       0.60 {mesh local output}}
  {hn_cluster  out {^(act|weight)_ready$}              0.60 {}}
  {hn_cluster  in  {^(chain_in|chain_in_valid|chain_out_ready)$} 0.40 {}}
  {hn_cluster  out {^(chain_out|chain_out_valid|chain_in_ready)$} 0.60 {}}
  {hn_cluster  in  {^reload(_valid)?$}                 0.50 {the reload word leaves a wide read mux 33% into the period}}
  {hn_cluster  out {^reload_ready$}                    0.60 {}}
  {hn_cluster  out {^(post|post_valid|spill|spill_valid)$} 0.60 {}}
  {hn_cluster  in  {^(post|spill)_ready$}              0.40 {}}
  {hn_cluster  out {^(mac_lanes|busy)$}                0.60 {}}
  {hn_cluster  in  {^flush$}                           0.30 {flush}}

  {hn_psum     in  {^cmd_psum_cfg}                     0.40 {}}
  {hn_psum     out {^psum_cmd_cfg_ready$}              0.50 {the flush passes through to the configuration ready}}
  {hn_psum     out {^psum_cmd_}                        0.60 {}}
  {hn_psum     in  {^cmd_flush$}                       0.30 {flush}}
  {hn_psum     in  {^cluster_psum_}                    0.40 {}}
  {hn_psum     out {^psum_cluster_spill_ready$}        0.60 {}}
  {hn_psum     out {^psum_cluster_reload}              0.50 {the reload word leaves a wide read mux 33% into the period}}
  {hn_psum     out {^(spill|reload)_gbuf_}             0.75 {buffer request, from the read-pointer skids u_req_skid}}
  {hn_psum     in  {^gbuf_(spill|reload)_ready$}       0.60 {buffer ready}}
  {hn_psum     in  {^gbuf_reload_rsp_}                 0.40 {}}

  {hn_post     in  {^cmd_post_cfg}                     0.40 {}}
  {hn_post     out {^post_cmd_cfg_ready$}              0.50 {the flush passes through to the configuration ready}}
  {hn_post     out {^post_cmd_}                        0.60 {}}
  {hn_post     in  {^cmd_flush_next$}                  0.75 {loads request_flush_q at once}}
  {hn_post     in  {^cmd_flush$}                       0.30 {flush}}
  {hn_post     in  {^cluster_post_}                    0.40 {}}
  {hn_post     out {^post_cluster_ready$}              0.60 {}}
  {hn_post     out {^post_gbuf_}                       0.75 {buffer request, from u_read_slot, the request register of u_write_port and request_flush_q}}
  {hn_post     in  {^gbuf_post_(write|read)_ready$}    0.60 {buffer ready}}
  {hn_post     in  {^gbuf_post_rsp_}                   0.40 {}}

  {hn_power    in  {^cmd_flush$}                       0.30 {flush}}
  {hn_power    in  {^(cmd_power_|cluster_power_busy$|gbuf_power_)} 0.40 {}}
  {hn_power    in  {^port_power_waiting$}              0.65 {an OR at the top of valids that leave the meshes 40% before the edge}}
  {hn_power    out {^power_cluster_clk$}               0.40 {gated clock, timed through the gate from the falling edge, keeps the block ports' share}}
  {hn_power    out {^power_cluster_clk_on$}            0.75 {gates every cluster boundary signal at the top, ahead of the earliest of them}}
  {hn_power    out {^power_gbuf_sleep_req$}            0.75 {sleep requests take the buffer's request path into the ready}}
  {hn_power    out {^power_regs_bank_awake$}           0.50 {feed-through of the buffer's awake bits}}
  {hn_power    out {^power_regs_cluster_on$}           0.60 {}}
}

# Name the design. Synthesis returns the design as an object and the layout tools as its name.
set design_name [current_design]
if {![string is wordchar -strict $design_name]} {
  set design_name [get_name $design_name]
}

if {$design_name ne $top_design} {
  # Find the registers on the ungated clock
  set clock_net_name [get_full_name [get_nets -of_objects [get_ports $clock_port]]]
  set ungated_clock_pins {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    if {[get_full_name [get_nets -of_objects $pin]] eq $clock_net_name} {
      lappend ungated_clock_pins [get_full_name $pin]
    }
  }
  if {[llength $ungated_clock_pins] == 0} {
    error "hn_top.sdc: $design_name has no register on the net of port $clock_port"
  }
  set reference_pin [get_pins [lindex [lsort $ungated_clock_pins] 0]]

  # Take the rows of this unit
  set unit_rows {}
  foreach row $unit_port_budgets {
    if {[lindex $row 0] eq $design_name} {
      lappend unit_rows $row
    }
  }
  if {[llength $unit_rows] == 0} {
    error "hn_top.sdc: no port budgets for unit $design_name"
  }

  # Sort every data port under the first row that matches it
  set port_directions {}
  foreach port $data_inputs {
    lappend port_directions [list $port in]
  }
  foreach port [all_outputs] {
    lappend port_directions [list $port out]
  }
  set unmatched_ports {}
  set share_keys {}
  foreach entry $port_directions {
    lassign $entry port direction
    set port_name [get_full_name $port]
    regsub {\[.*$} $port_name "" base_name
    set share ""
    foreach row $unit_rows {
      if {[lindex $row 1] eq $direction && [regexp [lindex $row 2] $base_name]} {
        set share [lindex $row 3]
        break
      }
    }
    if {$share eq ""} {
      lappend unmatched_ports "$direction $port_name"
      continue
    }
    set key "$direction $share"
    if {[lsearch -exact $share_keys $key] < 0} {
      lappend share_keys $key
      set share_ports($key) {}
    }
    lappend share_ports($key) $port
  }
  if {[llength $unmatched_ports] > 0} {
    error "hn_top.sdc: [llength $unmatched_ports] ports of $design_name match no budget row,\
      first [lindex $unmatched_ports 0]"
  }

  # Set the maximum budgets from the reference, then the minimum ones
  foreach key $share_keys {
    lassign $key direction share
    set delay [expr {$clock_period * $share}]
    if {$direction eq "in"} {
      set_input_delay -max $delay -clock $clock_name -reference_pin $reference_pin $share_ports($key)
    } else {
      set_output_delay -max $delay -clock $clock_name -reference_pin $reference_pin $share_ports($key)
    }
  }
  set_input_delay -max $reset_delay_max -clock $clock_name -reference_pin $reference_pin $reset_port
  set_input_delay -min $unit_delay_min -clock $clock_name -reference_pin $reference_pin \
    [concat $data_inputs [list $reset_port]]
  set_output_delay -min [expr {-$unit_delay_min}] -clock $clock_name -reference_pin $reference_pin \
    [all_outputs]
}
