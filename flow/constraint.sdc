# Unit constraints for layout, 400 MHz at the slow corner (ps, fF)

set clock_period 2500
set block_port_delay 500
set registered_input_delay 550
set registered_output_delay 2200
set crossing_budget 2250
set input_delay_min 50
set output_delay_min -20

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_transition 20 [get_clocks clk]

# Port delays are taken from clk_io, a virtual copy of clk. The budgets are
# shares of the cycle between the flops of two units, whose trees the block
# balances, so from the clock tree on clk_io takes the arrival of this unit's
# own tree. Against the ideal clk, every registered output would lose its
# whole insertion delay and every input would gain it.
create_clock -name clk_io -period $clock_period

set layout_units {
  br_npc br_tage br_ind br_ftq br_pfe br_icache br_itlb br_dec br_uoc br_sel br_crit br_regs br_port
}

# Ports of the block, by the unit port they reach
set block_ports {
  {br_port {s_redirect_* s_commit_* s_flush_* priv satp m_uop_valid m_uop_ready iq_empty s_probe_valid}}
  {br_sel {m_uop_data m_uop_ftq m_uop_pc iq_empty}}
  {br_icache {probe_valid probe_pa probe_ack axi_*}}
  {br_itlb {m_walk_* s_walk_*}}
  {br_uoc inv_line}
  {br_crit iq_empty}
  {br_regs s_reg_*}
}

# BEGIN crossing table
# Written by flow/crossings.py from the crossing table in
# doc/microarchitecture.rst ("Unit boundaries"). Edit the table there and run
# the script again.
set crossing_rows {
  {br_npc br_ftq {enq_*} 1650 600}
  {br_npc br_sel {p0_guess_*} 1700 300}
  {br_npc br_tage {enq_br_* enq_taken enq_target p1_ret_pc} 1650 600}
  {br_npc br_ind {enq_br_* enq_taken enq_target p1_ret_pc} 1650 600}
  {br_tage br_npc {bim_taken} 600 1650}
  {br_ftq br_npc {sq_*} 1250 1000}
  {br_ftq br_tage {sq_*} 1250 1000}
  {br_ftq br_ind {sq_*} 1250 1000}
  {br_ftq br_sel {sq_*} 1250 1000}
  {br_ftq br_dec {sq_valid} 1250 1000}
  {br_ftq br_pfe {sq_*} 1250 1000}
  {br_ftq br_crit {sq_*} 1250 1000}
  {br_ftq br_icache {sq_*} 1250 1000}
  {br_ftq br_port {sq_*} 1250 1000}
  {br_sel br_dec {fb_*} 1200 1050}
  {br_sel br_icache {dm_req_*} 1250 1000}
  {br_icache br_dec {dm_resp_*} 400 1800}
  {br_regs br_itlb {pmp_update} 900 1350}
  {br_regs br_icache {pmp_update} 900 1350}
  {br_icache br_port {probe_ready fencei_ready} 700 1550}
  {br_itlb br_port {sfence_ready satp_flush_ready} 700 1550}
  {br_port br_sel {uop_ready m_uop_ready} 700 1550}
  {br_port br_ftq {uop_valid uop_ready} 700 1550}
  {br_port br_crit {uop_valid} 700 1550}
  {br_port br_itlb {flush_raise} 700 1550}
  {br_port br_uoc {inv_valid} 1100 1150}
  {br_port br_regs {cnt_add} 1650 600}
}
set lookup_rows {
  {br_sel br_uoc {ul_*} 450 1000 800}
  {br_pfe br_uoc {pp0_* pp1_*} 500 1000 750}
  {br_uoc br_sel {ud_*o* ud_p* ud_r*} 500 1300 450}
  {br_icache br_itlb {dl_*} 200 1250 600}
  {br_pfe br_itlb {pl_*} 800 1000 450}
}
# END crossing table

# The unit in hand. One tool gives its name, the other an object.
set unit [current_design]
if {[lsearch -exact $layout_units $unit] < 0} {
  set unit [get_name $unit]
}
if {[lsearch -exact $layout_units $unit] < 0} {
  error "constraint.sdc: $unit is not a unit of the layout"
}

# Data ports by bus name
set port_names {}
foreach port [get_ports *] {
  set bit_name [get_full_name $port]
  regsub {\[[0-9]+\]$} $bit_name {} name
  if {$name eq "clk" || $name eq "rst"} {
    continue
  }
  set direction [get_property $port direction]
  if {$direction ne "input" && $direction ne "output"} {
    error "constraint.sdc: $unit port $bit_name is $direction"
  }
  if {![info exists port_direction($name)]} {
    set port_direction($name) $direction
    lappend port_names $name
  }
  lappend port_bits($name) $port
}

proc check_share {row value} {
  if {![string is integer -strict $value] || $value <= 0} {
    error "constraint.sdc: share '$value' in row {$row} is not a positive number of ps"
  }
}

proc check_unit {row name} {
  if {[lsearch -exact $::layout_units $name] < 0} {
    error "constraint.sdc: row {$row} names $name, which is not a unit"
  }
}

# Gives each port of this unit that matches patterns in direction its
# maximum delay. A row that matches nothing is out of date with the RTL, and
# a port that two rows claim with different delays has no single budget. An
# output that feeds several units (the squash bus) is claimed once a consumer
# with the same delay.
proc claim {row patterns direction delay} {
  set found 0
  foreach name $::port_names {
    if {$::port_direction($name) ne $direction} {
      continue
    }
    foreach pattern $patterns {
      if {[string match $pattern $name]} {
        if {[info exists ::port_delay($name)] && $::port_delay($name) != $delay} {
          error "constraint.sdc: $::unit port $name is claimed by {$::port_row($name)} and {$row}"
        }
        set ::port_delay($name) $delay
        set ::port_row($name) $row
        incr found
        break
      }
    }
  }
  if {$found == 0} {
    error "constraint.sdc: no $direction of $::unit matches {$patterns} in row {$row}"
  }
}

# Listed crossings. The producer's output delay leaves it its share from the
# clock to the port, and the consumer's input delay its share from the port
# to the flop.
foreach row $crossing_rows {
  if {[llength $row] != 5} {
    error "constraint.sdc: crossing row {$row} does not have 5 fields"
  }
  lassign $row producer consumer patterns producer_share consumer_share
  check_unit $row $producer
  check_unit $row $consumer
  check_share $row $producer_share
  check_share $row $consumer_share
  if {$producer eq $consumer} {
    error "constraint.sdc: crossing row {$row} stays in one unit"
  }
  if {$producer_share + $consumer_share > $crossing_budget} {
    error "constraint.sdc: crossing row {$row} is over $crossing_budget ps"
  }
  if {$unit eq $producer} {
    claim $row $patterns output [expr {$clock_period - $producer_share}]
  }
  if {$unit eq $consumer} {
    claim $row $patterns input [expr {$clock_period - $consumer_share}]
  }
}

# Lookup ports. The requester launches the address and captures the result
# in one cycle. The time left over from the three shares is the route, half
# on each leg.
foreach row $lookup_rows {
  if {[llength $row] != 6} {
    error "constraint.sdc: lookup row {$row} does not have 6 fields"
  }
  lassign $row requester responder patterns launch_share responder_share capture_share
  check_unit $row $requester
  check_unit $row $responder
  check_share $row $launch_share
  check_share $row $responder_share
  check_share $row $capture_share
  if {$requester eq $responder} {
    error "constraint.sdc: lookup row {$row} stays in one unit"
  }
  set route [expr {$clock_period - $launch_share - $responder_share - $capture_share}]
  if {$route < $clock_period - $crossing_budget} {
    error "constraint.sdc: lookup row {$row} is over $crossing_budget ps"
  }
  if {$unit eq $requester} {
    claim $row $patterns output [expr {$clock_period - $launch_share}]
    claim $row $patterns input [expr {$clock_period - $capture_share}]
  }
  if {$unit eq $responder} {
    claim $row $patterns input [expr {$launch_share + $route / 2}]
    claim $row $patterns output [expr {$capture_share + $route / 2}]
  }
}

# Ports of the block keep the block's own budget
foreach row $block_ports {
  lassign $row owner patterns
  check_unit $row $owner
  if {$unit eq $owner} {
    set found 0
    foreach name $port_names {
      foreach pattern $patterns {
        if {[string match $pattern $name]} {
          if {[info exists port_delay($name)]} {
            error "constraint.sdc: $unit port $name is claimed by {$port_row($name)} and {$row}"
          }
          set port_delay($name) $block_port_delay
          set port_row($name) $row
          incr found
          break
        }
      }
    }
    if {$found == 0} {
      error "constraint.sdc: no port of $unit matches {$patterns} in row {$row}"
    }
  }
}

# Every other port crosses from or into a flop of another unit
foreach name $port_names {
  if {![info exists port_delay($name)]} {
    if {$port_direction($name) eq "input"} {
      set port_delay($name) $registered_input_delay
    } else {
      set port_delay($name) $registered_output_delay
    }
  }
}

# Maximum delays by budget, minimum delays alike for all
# The reset fans out to every register and has no buffer tree until
# placement, so it is left untimed here. reset_timing.tcl gives it the block's
# port delays once the clock tree is built.
set data_inputs {}
set data_outputs {}
foreach name $port_names {
  lappend delay_ports($port_direction($name),$port_delay($name)) {*}$port_bits($name)
  if {$port_direction($name) eq "input"} {
    lappend data_inputs {*}$port_bits($name)
  } else {
    lappend data_outputs {*}$port_bits($name)
  }
}
foreach key [lsort [array names delay_ports]] {
  lassign [split $key ,] direction delay
  if {$direction eq "input"} {
    set_input_delay -clock clk_io -max $delay $delay_ports($key)
  } else {
    set_output_delay -clock clk_io -max $delay $delay_ports($key)
  }
}
set_input_delay -clock clk_io -min $input_delay_min $data_inputs
set_output_delay -clock clk_io -min $output_delay_min $data_outputs

# Port loads
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 $data_outputs
