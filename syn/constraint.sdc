# ============================================================================
# constraint.sdc : 600 MHz clock and port budgets
# ============================================================================

# ----------------------------------------------------------------------------
# Clock (times in picoseconds)
# ----------------------------------------------------------------------------
set clk_port_name   clk
set reset_port_name rst_n
set clk_period      1667

create_clock -name clk -period $clk_period [get_ports $clk_port_name]

# ----------------------------------------------------------------------------
# Budget classes
# ----------------------------------------------------------------------------
# The budget of a port is the time the logic on the other side of it takes
# in the whole block, at the slow corner (maximum) and at the fast corner
# (minimum). A class names that other side:
#   soc    a port of el_top, where the SoC spends a fifth of the period
#   reg    a flop of the neighbour, at most a gate or two from the port
#   logic  an arbiter, select, compare or adder of the neighbour
#   reset  the reset synchronizer of el_top and its buffer tree
# The minimum input delay is a fast-corner clock-to-output, and the minimum
# output delay asks the data to hold 15 ps for the receiving flop.
#
# A unit's rst_n leaves the synchronizer's flop (120 ps, as a reg output) and
# crosses a tree to 24,983 reset flops, five levels of BUFx4 at fanout eight:
# 240 ps at the slow corner before wire, and as much again is allowed for the
# wire across the block. Its minimum adds one buffer at the fast corner
# (21 ps), the least that stands between that flop and any unit.
array set el_budget {
  soc,in,max    333.4
  soc,out,max   333.4
  reg,in,max    120
  reg,out,max   120
  logic,in,max  630
  logic,out,max 630
  reset,in,max  600
  in,min        25
  out,min       -15
  reset,in,min  45
}

# ----------------------------------------------------------------------------
# Port classes per design
# ----------------------------------------------------------------------------
# Each entry is a class and the ports that take it. A port of a unit that no
# entry names takes the reg class.
array set el_port_class {
  el_evq,in {
    logic {axi_awready axi_wready}
  }
  el_evq,out {
    logic {axi_awvalid axi_awtag axi_awaddr axi_awlen axi_wvalid axi_wdata
           axi_wlast ring_head cnt_inc idle}
  }
  el_fkey,in {
  }
  el_fkey,out {
    logic {fc_valid fc_pkt fc_key fc_bucket1 fc_bucket2 fc_fp idle}
  }
  el_csr,in {
    soc   {apb_psel apb_penable apb_pwrite apb_paddr apb_pwdata apb_pstrb
           apb_pprot}
    logic {evq_ready axi_arready dfa_rld_ready act_ald_ready gen_busy
           cnt_add unit_idle}
  }
  el_csr,out {
    soc   {apb_pready apb_prdata apb_pslverr irq}
    logic {axi_arvalid axi_artag axi_araddr axi_arlen evq_valid evq_event
           cfg_* tick now init_start cur_gen gen_ndfa}
  }
  el_prs,in {
    soc   {s_axis_tvalid s_axis_tdata s_axis_tkeep s_axis_tlast s_axis_tuser}
    logic {pbuf_ready}
  }
  el_prs,out {
    soc   {s_axis_tready}
    logic {pbuf_valid pbuf_data pbuf_keep pbuf_last pbuf_port cnt_inc
           cnt_bytes idle}
  }
  el_act,in {
    logic {evq_ready}
  }
  el_act,out {
    logic {evq_valid evq_event cnt_inc idle}
  }
}

# Class of a port from its bus name; a list entry may be a glob pattern
proc el_port_class_of {name class_list default} {
  regsub {\[[0-9]+\]$} $name {} base
  set found $default
  foreach {class names} $class_list {
    foreach pattern $names {
      if {[string match $pattern $base]} {
        set found $class
      }
    }
  }
  return $found
}

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------
# rst_n of el_top comes from the SoC and takes the soc class. In a unit it
# is the release of the synchronizer inside el_top, in the reset class.
set design_name [expr {[info exists ::env(DESIGN_NAME)] ? $::env(DESIGN_NAME) : "el_top"}]
set default_class [expr {$design_name eq "el_top" ? "soc" : "reg"}]

# The flop on the far side hangs on the same clock tree as the flops of
# this design, so port delays count from the clock at one of its own flops.
# Before the clock tree the arrival there is zero, as at the port; after it
# the tree's insertion delay is added at both ends, so a port-to-flop path
# does not get hold buffers for a skew that the whole block does not have.
set reference {}
set clock_pins {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  lappend clock_pins [get_full_name $pin]
}
if {[llength $clock_pins] > 0} {
  set reference [list -reference_pin [get_pins [lindex [lsort $clock_pins] 0]]]
}

foreach direction {in out} {
  if {$direction eq "in"} {
    set all_ports [all_inputs -no_clocks]
  } else {
    set all_ports [all_outputs]
  }

  set class_list {}
  if {[info exists el_port_class($design_name,$direction)]} {
    set class_list $el_port_class($design_name,$direction)
  }
  foreach port $all_ports {
    set name [get_full_name $port]
    set class [el_port_class_of $name $class_list $default_class]
    set min $el_budget($direction,min)
    if {$name eq $reset_port_name && $design_name ne "el_top"} {
      set class reset
      set min $el_budget(reset,in,min)
    }
    set max $el_budget($class,$direction,max)
    if {$direction eq "in"} {
      set_input_delay -max $max -clock clk {*}$reference $port
      set_input_delay -min $min -clock clk {*}$reference $port
    } else {
      set_output_delay -max $max -clock clk {*}$reference $port
      set_output_delay -min $min -clock clk {*}$reference $port
    }
  }
}
