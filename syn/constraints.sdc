# times in ps, the unit of the ASAP7 cell libraries
set clk_period 3000

# the APB and AXI peers are registered next to the block, so 30% of the period is
# left for their clock-to-output, wire and setup, and 70% for the first or last stage inside
set io_share 0.3
set io_max [expr {$clk_period * $io_share}]
set io_min 0

# Input delays are measured from the clock pin of one of the unit's own registers on the
# same clock, not from the ideal edge. The peers are registers on the same balanced tree,
# so their data changes no earlier than the tree's insertion delay, which the capture
# flops also see once clocks are propagated. Against the ideal edge, hold repair pads
# every input path by the whole insertion delay. The peer's clock-to-output is taken as
# zero and is the margin for skew between leaves. The maximum input delay takes the same
# reference, which tightens setup by the insertion delay. Output delays stay on the ideal
# edge, where a reference pin would loosen setup.
proc tree_reference {clock} {
  global tree_pins
  if {![info exists tree_pins($clock)]} {
    set pins {}
    foreach pin [all_registers -edge_triggered -clock $clock -clock_pins] {
      set cell [get_property [get_cells -of_objects $pin] liberty_cell]
      if {$cell ne "" && ![get_property $cell is_memory]} {
        lappend pins [get_full_name $pin]
      }
    }
    set tree_pins($clock) [lindex [lsort -dictionary $pins] 0]
  }
  if {$tree_pins($clock) eq ""} {
    return {}
  }
  return [list -reference_pin [get_pins $tree_pins($clock)]]
}

if {[llength [get_ports -quiet clk_noc]] > 0} {
  # clocks
  create_clock -name clk_noc -period $clk_period [get_ports clk_noc]

  set num_tiles [llength [get_ports {aclk[*]}]]
  set tile_groups {}
  for {set tile 0} {$tile < $num_tiles} {incr tile} {
    create_clock -name aclk_$tile -period $clk_period [get_ports "aclk\[$tile\]"]
    lappend tile_groups -group aclk_$tile
  }

  # every crossing between clk_noc and a tile clock goes through ppn_afifo or ppn_sync,
  # and the tile clocks never meet each other
  set_clock_groups -asynchronous -name clock_domains -group clk_noc {*}$tile_groups

  # port bits of one tile in a port array
  proc tile_bits {name tile num_tiles} {
    set width [expr {[llength [get_ports "$name\[*\]"]] / $num_tiles}]
    set bits {}
    for {set bit [expr {$tile * $width}]} {$bit < ($tile + 1) * $width} {incr bit} {
      lappend bits [get_ports "$name\[$bit\]"]
    }
    return $bits
  }

  # NoC side ports
  set noc_inputs [get_ports {rst_noc_n apb_req*}]
  set noc_outputs [get_ports {apb_rsp* irq_noc}]
  set_input_delay -max $io_max -clock clk_noc {*}[tree_reference clk_noc] $noc_inputs
  set_input_delay -min $io_min -clock clk_noc {*}[tree_reference clk_noc] $noc_inputs
  set_output_delay -max $io_max -clock clk_noc $noc_outputs
  set_output_delay -min $io_min -clock clk_noc $noc_outputs

  # tile ports
  for {set tile 0} {$tile < $num_tiles} {incr tile} {
    set inputs [concat [get_ports "aresetn\[$tile\]"] [tile_bits axi_req $tile $num_tiles]]
    set outputs [concat [get_ports "irq_tile\[$tile\]"] [tile_bits axi_rsp $tile $num_tiles]]
    set_input_delay -max $io_max -clock aclk_$tile {*}[tree_reference aclk_$tile] $inputs
    set_input_delay -min $io_min -clock aclk_$tile {*}[tree_reference aclk_$tile] $inputs
    set_output_delay -max $io_max -clock aclk_$tile $outputs
    set_output_delay -min $io_min -clock aclk_$tile $outputs
  }

  # Q-channel and performance handshake
  set handshake_inputs [get_ports {qacceptn* qdeny* qactive* perf_ack*}]
  set handshake_outputs [get_ports {qreqn* perf_req* perf_level*}]
  set_input_delay -max $io_max -clock clk_noc {*}[tree_reference clk_noc] $handshake_inputs
  set_input_delay -min $io_min -clock clk_noc {*}[tree_reference clk_noc] $handshake_inputs
  set_output_delay -max $io_max -clock clk_noc $handshake_outputs
  set_output_delay -min $io_min -clock clk_noc $handshake_outputs
} elseif {[llength [get_ports -quiet wclk_i]] > 0} {
  # a clock-crossing FIFO of ppn_ni laid out on its own, with a clock on either side
  create_clock -name wclk -period $clk_period [get_ports wclk_i]
  create_clock -name rclk -period $clk_period [get_ports rclk_i]

  set write_inputs [get_ports {wrst_ni wvalid_i wdata_i*}]
  set write_outputs [get_ports wready_o]
  set read_inputs [get_ports {rrst_ni rready_i}]
  set read_outputs [get_ports {rvalid_o rdata_o*}]
  set_input_delay -max $io_max -clock wclk {*}[tree_reference wclk] $write_inputs
  set_input_delay -min $io_min -clock wclk {*}[tree_reference wclk] $write_inputs
  set_output_delay -max $io_max -clock wclk $write_outputs
  set_output_delay -min $io_min -clock wclk $write_outputs
  set_input_delay -max $io_max -clock rclk {*}[tree_reference rclk] $read_inputs
  set_input_delay -min $io_min -clock rclk {*}[tree_reference rclk] $read_inputs
  set_output_delay -max $io_max -clock rclk $read_outputs
  set_output_delay -min $io_min -clock rclk $read_outputs

  # Every path between the two clocks enters a synchronizer (a Gray pointer, the read
  # side's up flag, a reset into the other side's reset synchronizer) or carries the
  # stored word, which is written a write clock before the pointer that publishes it. Each is bounded to one period of the receiving
  # clock, without clock latency, and has no hold check. This is -datapath_only, which
  # OpenSTA spells -ignore_clock_latency with a false hold path.
  foreach {launch capture} {wclk rclk rclk wclk} {
    set period [get_property [get_clocks $capture] period]
    set_max_delay -ignore_clock_latency $period -from [get_clocks $launch] \
      -to [get_clocks $capture]
    set_false_path -hold -from [get_clocks $launch] -to [get_clocks $capture]
  }
} else {
  # A unit laid out on its own has clk_i for clk_noc and aclk_i for its tile clock.
  # ppn_ni has both, and ppn_ni_axi has aclk_i alone. Its ports take the same budgets
  # as the block's ports, against the clock of the domain that drives or samples them.
  proc port_names {ports} {
    set names {}
    foreach port $ports {
      lappend names [get_full_name $port]
    }
    return $names
  }

  # Without a clock port, create_clock makes a virtual clock and nothing inside the
  # unit is timed against it, so such a unit stops here.
  set noc_clock [expr {[llength [get_ports -quiet clk_i]] > 0}]
  set tile_clock [expr {[llength [get_ports -quiet aclk_i]] > 0}]
  if {!$noc_clock && !$tile_clock} {
    error "[current_design] has no clock port, neither clk_i nor aclk_i"
  }

  # clocks
  if {$noc_clock} {
    create_clock -name clk_noc -period $clk_period [get_ports clk_i]
  }
  if {$tile_clock} {
    create_clock -name aclk -period $clk_period [get_ports aclk_i]
  }

  # AXI side of a unit with both clocks
  set tile_inputs {}
  set tile_outputs {}
  if {$noc_clock && $tile_clock} {
    set_clock_groups -asynchronous -name clock_domains -group clk_noc -group aclk
    set tile_inputs [get_ports {aresetn_i axi_req_i*}]
    set tile_outputs [get_ports {axi_rsp_o* irq_o}]
    set_input_delay -max $io_max -clock aclk {*}[tree_reference aclk] $tile_inputs
    set_input_delay -min $io_min -clock aclk {*}[tree_reference aclk] $tile_inputs
    set_output_delay -max $io_max -clock aclk $tile_outputs
    set_output_delay -min $io_min -clock aclk $tile_outputs
  }

  # every other port, against clk_noc, or against aclk in a unit without clk_i
  set port_clock [expr {$noc_clock ? "clk_noc" : "aclk"}]
  set tile_names [port_names [concat $tile_inputs $tile_outputs]]
  set unit_inputs {}
  foreach port [all_inputs -no_clocks] {
    if {[lsearch -exact $tile_names [get_full_name $port]] < 0} {
      lappend unit_inputs $port
    }
  }
  set unit_outputs {}
  foreach port [all_outputs] {
    if {[lsearch -exact $tile_names [get_full_name $port]] < 0} {
      lappend unit_outputs $port
    }
  }
  set_input_delay -max $io_max -clock $port_clock {*}[tree_reference $port_clock] $unit_inputs
  set_input_delay -min $io_min -clock $port_clock {*}[tree_reference $port_clock] $unit_inputs
  set_output_delay -max $io_max -clock $port_clock $unit_outputs
  set_output_delay -min $io_min -clock $port_clock $unit_outputs
}

# The handshakes are asynchronous to clk_noc, and the two-flop synchronizers on either
# side resolve their values. They are still timed with the clk_noc delays above, which
# bounds the wire into the first synchronizer stage and out of the last NoC register so
# that neither eats the settle time. Hold is not checked on these ports.
set handshake_inputs [get_ports -quiet {qacceptn* qdeny* qactive* perf_ack*}]
set handshake_outputs [get_ports -quiet {qreqn* perf_req* perf_level*}]
if {[llength $handshake_inputs] > 0} {
  set_false_path -hold -from $handshake_inputs
  set_false_path -hold -to $handshake_outputs
}

# drive and load as the synthesis mapping assumes
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3.898 [all_outputs]
