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
# Port budgets
# ----------------------------------------------------------------------------
# Every port faces a register of a neighbouring unit or of the SoC, which
# may spend a fifth of the period on its side of the port. The minimum
# values are a fast-corner clock-to-output at inputs and a receiving flop's
# hold time at outputs, so hold is checked at every port.
set input_delay_max   [expr {0.2 * $clk_period}]
set input_delay_min   25
set output_delay_max  [expr {0.2 * $clk_period}]
set output_delay_min  -15

# Reset is excluded: it reaches every flop unbuffered until placement, and
# its release is timed from the reset synchronizer inside el_top
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ne $reset_port_name} {
    lappend data_inputs $port
  }
}

set_input_delay  -max $input_delay_max  -clock clk $data_inputs
set_input_delay  -min $input_delay_min  -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]
