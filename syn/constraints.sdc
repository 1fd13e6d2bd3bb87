# One clock at 400 MHz for the block and for every unit run from it
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

if {[info exists ::env(DESIGN_NAME)]} {
  set design $::env(DESIGN_NAME)
} else {
  set design mtc_top
}

# Budgets in ps
#   external   a port of mtc_top, 40% of the period outside the block
#   unit       a boundary between two units, split evenly unless it is one
#              of the uneven splits below, so the driver's output delay and
#              the receiver's input delay add up to a period
#   arbiter    the arbiter's side of its boundary with a source unit. Its
#              pass-through paths (source payloads to the near port, near
#              readys and responses back to the sources) get what the near
#              port's external budget leaves of 1,500 ps, and the source unit
#              keeps the rest of the period.
#   reset      the synchronizer flop in mtc_top to a unit's reset port
set external_max [expr {$clk_period * 0.4}]
set unit_max [expr {$clk_period * 0.5}]
set arbiter_max 1000
set source_max [expr {$clk_period - $arbiter_max}]
set reset_max [expr {$clk_period * 0.2}]

# Minimum delays. The block's inputs change no earlier than 50 ps after the
# edge, and a receiver outside covers 50 ps of its own hold, as before. On a
# boundary between units both sides take a change at the edge, so the driver
# holds its output for the clock uncertainty and the receiver covers its own
# hold, and neither relies on the other.
set external_min 50
set boundary_min 0

proc port_list {patterns} {
  set ports {}
  foreach pattern $patterns {
    set ports [concat $ports [get_ports -quiet $pattern]]
  }
  return $ports
}

proc budget {ports max min} {
  global reference
  set inputs {}
  set outputs {}
  foreach port $ports {
    if {[get_property $port direction] == "input"} {
      lappend inputs $port
    } else {
      lappend outputs $port
    }
  }
  if {[llength $inputs]} {
    set_input_delay -max $max -clock clk -reference_pin $reference $inputs
    set_input_delay -min $min -clock clk -reference_pin $reference $inputs
  }
  if {[llength $outputs]} {
    set_output_delay -max $max -clock clk -reference_pin $reference $outputs
    set_output_delay -min $min -clock clk -reference_pin $reference $outputs
  }
}

# Ports of each unit that are ports of the block
set external_ports [dict create \
  mtc_host {ar_valid_i ar_i* ar_ready_o aw_valid_i aw_i* aw_ready_o w_valid_i w_i* w_ready_o
            r_valid_o r_o* r_ready_i b_valid_o b_o* b_ready_i} \
  mtc_ctrl {psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* prdata_o* pready_o pslverr_o
            irq_o} \
  mtc_migrate {far_req_o* far_rsp_i*} \
  mtc_near_arb {near_req_o* near_rsp_i*}]
set source_units {mtc_host mtc_meta mtc_alloc mtc_migrate}
set reset_ports {rst_ni rst_early_ni}

# Uneven splits. A path from an input port to an output port of a unit runs
# on into the next unit, so we split the period along the whole chain from
# the driving flop to the receiving flop. Each port here has the maximum
# delay outside its unit, and the port across the boundary has the rest of
# the period. Delays are from the synthesized units at the slow corner:
#   requests to meta    meta's arbiter passes each request valid to all three readys in 190 ps
#   host to meta        even, as host's request mux and meta's RAM address need 1,250 ps each
#   migrate to alloc    alloc passes the request valid and class to its ready in 320 ps
#   comp to migrate     migrate passes the beat valid to its ready in 195 ps
#   meta to host        meta's response leaves a flop, and host needs 1,430 ps to its near AR
#   migrate to decomp   the start leaves migrate's queue in 450 ps, and decomp needs 1,200 ps
set split_ports [dict create \
  mtc_host {meta_req_o* 1250 meta_req_ready_i 1650 meta_rsp_i* 600} \
  mtc_meta {host_req_i* 1250 mig_req_i* 500 ctrl_req_i* 700 host_req_ready_o 850
            mig_req_ready_o 900 ctrl_req_ready_o 650 host_rsp_o* 1900} \
  mtc_migrate {meta_req_o* 2000 meta_req_ready_i 1600 alloc_req_o* 1900 alloc_req_ready_i 1400
               comp_beat_i* 900 comp_beat_ready_o 800 decomp_start_o* 1600} \
  mtc_alloc {req_i* 600 req_ready_o 1100} \
  mtc_ctrl {meta_req_o* 1800 meta_req_ready_i 1850} \
  mtc_comp {beat_o* 1600 beat_ready_i 1700} \
  mtc_decomp {start_i* 900}]

# Port delays count from the clock at a register of the design, so after
# clock tree synthesis they carry the tree's insertion delay as the flops of
# the neighbouring unit would. Counted from the ideal clock at the port, every
# input of a unit run needed the whole insertion delay in hold buffers. We take
# a register that drives an output port, because the flow removes dead logic
# after it reads these constraints, and the timer crashed on a reference pin
# whose register had been removed.
proc reference_register {} {
  foreach port [all_outputs] {
    foreach path [find_timing_paths -to $port -unconstrained -path_delay max] {
      set start [get_cells -of_objects [get_property $path startpoint]]
      set clock_pin [get_pins -quiet [get_full_name $start]/CLK]
      if {[llength $clock_pin] && [get_property $clock_pin is_register_clock]} {
        return $clock_pin
      }
    }
  }
  error "no register drives an output port"
}
set reference [reference_register]

set data_ports [delete_from_list [all_inputs] [get_ports clk_i]]
set data_ports [concat $data_ports [all_outputs]]

if {$design == "mtc_top"} {
  budget $data_ports $external_max $external_min

  # The reset port only reaches the synchronizer
  set_false_path -from [get_ports rst_ni]
} elseif {$design == "mtc_rst_sync"} {
  # The synchronizer's own layout. Its outputs reach the reset ports of the
  # units, which take them at the reset budget, and its input is the block's
  # reset port, asynchronous as in mtc_top.
  budget $data_ports [expr {$clk_period - $reset_max}] $boundary_min
  set_false_path -from [get_ports rst_ni]
} else {
  budget $data_ports $unit_max $boundary_min
  if {[dict exists $external_ports $design]} {
    budget [port_list [dict get $external_ports $design]] $external_max $external_min
  }
  if {$design == "mtc_near_arb"} {
    budget [port_list {src_req_i* src_rsp_o*}] $arbiter_max $boundary_min
  } elseif {[lsearch -exact $source_units $design] >= 0} {
    budget [port_list {near_req_o* near_rsp_i*}] $source_max $boundary_min
  }
  if {[dict exists $split_ports $design]} {
    dict for {pattern max} [dict get $split_ports $design] {
      budget [port_list $pattern] $max $boundary_min
    }
  }

  # In a unit the reset ports carry the synchronized reset, released on a
  # clock edge, so recovery and removal are timed from them
  budget [port_list $reset_ports] $reset_max $boundary_min
}

# Port drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [delete_from_list [all_inputs] [get_ports clk_i]]
set_load 4.0 [all_outputs]
