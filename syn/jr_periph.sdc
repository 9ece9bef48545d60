# Periphery unit timing constraints (times in ps)

# Clocks, as on the chip
foreach clock_port {clk_480_i clk_i} {
  if {[llength [get_ports -quiet $clock_port]] > 0} {
    create_clock -name clk_480 -period 2083.333 [get_ports $clock_port]
  }
}
if {[llength [get_ports -quiet clk_bx_i]] > 0} {
  create_clock -name clk_bx -period 25000.0 [get_ports clk_bx_i]
}
set_clock_uncertainty -setup 50 [all_clocks]
set_clock_uncertainty -hold 20 [all_clocks]

# Every unit port faces another periphery unit or a column on clk_480, with the chip pin budget
set unit_inputs [delete_from_list [all_inputs] [get_ports -quiet {clk_480_i clk_i clk_bx_i}]]
set_input_delay -clock clk_480 -max 600 $unit_inputs
set_input_delay -clock clk_480 -min 100 $unit_inputs
set_output_delay -clock clk_480 -max 600 [all_outputs]
set_output_delay -clock clk_480 -min 100 [all_outputs]

# The chain tails move on clk_bx edges and are captured at the end of phase 10
set tail_inputs [get_ports -quiet col_cfg_tail_i*]
if {[llength $tail_inputs] > 0} {
  set_multicycle_path -setup -end 11 -from $tail_inputs
  set_multicycle_path -hold -end 10 -from $tail_inputs
}

# Buffer wide nets, so that broadcasts do not reach their pins through one driver
set_max_fanout 16 [current_design]

# Neighbour loads
set_load 5 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $unit_inputs
