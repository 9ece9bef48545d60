# Matrix block timing constraints, for jr_pix_region and jr_core_col (times in ps)

# Clocks, as on the chip
create_clock -name clk_480 -period 2083.333 [get_ports clk_480_i]
create_clock -name clk_bx -period 25000.0 [get_ports clk_bx_i]
set_clock_uncertainty -setup 50 [all_clocks]
set_clock_uncertainty -hold 20 [all_clocks]

# Inputs launched in the periphery on clk_480, or sampled there
set fast_inputs [get_ports -quiet {pix_disc_i* cfg_i* cfg_col_pixcfg_i* evb_col_credit_i*
  col_region_cfg_shift_i col_region_cfg_chain_i*}]
# The broadcast comes from jr_trig into a column, but from a column flop into a region
if {[get_ports -quiet evb_col_credit_i*] ne ""} {
  set fast_inputs [concat $fast_inputs [get_ports bcast_i*]]
}
set_input_delay -clock clk_480 -max 600 $fast_inputs
set_input_delay -clock clk_480 -min 100 $fast_inputs

# The matrix configuration and the pixel configuration step come from registers that load only
# in the last clk_480 cycle of a BC, so they change with a clk_bx edge and hold for the whole BC
set bc_stable_inputs [get_ports -quiet {cfg_i* cfg_col_pixcfg_i* col_region_cfg_shift_i
  col_region_cfg_chain_i*}]
if {[llength $bc_stable_inputs] > 0} {
  set_multicycle_path -setup -start 12 -from $bc_stable_inputs -to [get_clocks clk_bx]
  set_multicycle_path -hold -start 11 -from $bc_stable_inputs -to [get_clocks clk_bx]
}

# Outputs that the periphery captures on clk_480
set fast_outputs [get_ports -quiet {col_evb_beat_valid_o col_evb_beat_o* col_mon_report_o*
  col_mon_occupancy_o* col_mon_hit_or_o* col_cfg_tail_o*}]
if {[llength $fast_outputs] > 0} {
  set_output_delay -clock clk_480 -max 600 $fast_outputs
  set_output_delay -clock clk_480 -min 100 $fast_outputs
}

# The periphery captures the chain tails at the end of phase 10, 11 clk_480 cycles after the
# clk_bx edge that moved them
set tail_outputs [get_ports -quiet col_cfg_tail_o*]
if {[llength $tail_outputs] > 0} {
  set_multicycle_path -setup -end 11 -from [get_clocks clk_bx] -to $tail_outputs
  set_multicycle_path -hold -end 10 -from [get_clocks clk_bx] -to $tail_outputs
}

# The matrix reset is released on a clk_bx edge but also clears the clk_480 samplers, so it
# gets the same budget as the periphery inputs
set_input_delay -clock clk_bx -max 600 [get_ports rst_bx_ni]
set_input_delay -clock clk_bx -min 100 [get_ports rst_bx_ni]

# Everything else stays on clk_bx, inside the column, and gets 40% of the BC on each side
set slow_inputs [delete_from_list [all_inputs] \
  [concat $fast_inputs [get_ports {clk_480_i clk_bx_i rst_bx_ni}]]]
set_input_delay -clock clk_bx -max 10000 $slow_inputs
set_input_delay -clock clk_bx -min 100 $slow_inputs
set slow_outputs [delete_from_list [all_outputs] $fast_outputs]
set_output_delay -clock clk_bx -max 10000 $slow_outputs
set_output_delay -clock clk_bx -min 100 $slow_outputs

# Buffer wide nets, so that broadcasts do not reach their pins through one driver
set_max_fanout 16 [current_design]

# Neighbour loads
set_load 5 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [delete_from_list [all_inputs] [get_ports {clk_480_i clk_bx_i}]]
