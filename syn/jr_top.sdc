# Jigsaw-ROC chip timing constraints (times in ps)

# Clocks from one PLL, phase aligned: every 12th clk_480 edge is a clk_bx edge
create_clock -name clk_480 -period 2083.333 [get_ports clk_480_i]
create_clock -name clk_bx -period 25000.0 [get_ports clk_bx_i]
set_clock_uncertainty -setup 50 [all_clocks]
set_clock_uncertainty -hold 20 [all_clocks]

# Periphery pins, timed against clk_480
set periph_inputs [get_ports {cmd_i}]
set periph_outputs [get_ports {lane_data_o* hit_or_o* busy_o cal_strobe_o cal_amp_o*}]
set_input_delay -clock clk_480 -max 600 $periph_inputs
set_input_delay -clock clk_480 -min 100 $periph_inputs
set_output_delay -clock clk_480 -max 600 $periph_outputs
set_output_delay -clock clk_480 -min 100 $periph_outputs

# Discriminators are sampled on every clk_480 edge
set pixel_inputs [get_ports {pix_disc_i*}]
set_input_delay -clock clk_480 -max 600 $pixel_inputs
set_input_delay -clock clk_480 -min 100 $pixel_inputs

# Front-end configuration changes on clk_bx only
set pixel_outputs [get_ports {pix_trim_o* pix_inj_en_o*}]
set_output_delay -clock clk_bx -max 5000 $pixel_outputs
set_output_delay -clock clk_bx -min 100 $pixel_outputs

# Reset pins are asynchronous, as a reset may change in any clk_480 cycle of a BC. Each pin
# reaches only the clear pins of the reset synchronizers below, which release the reset on their
# own clock, so the paths from the pins are false up to those registers. The synchronizer
# outputs are timed as data at every clear pin they reach.
set reset_ports [get_ports {rst_bx_ni rst_480_ni}]
set reset_sync_registers [get_cells -quiet {u_rst_bx_sync.stage_q* u_rst_480_sync.stage_q*
  u_rst_480_timer_sync.stage_q* u_rst_joint_sync.stage_q*}]
set_false_path -from $reset_ports -to $reset_sync_registers

# Buffer wide nets, so that broadcasts do not reach their pins through one driver
set_max_fanout 16 [current_design]

# The matrix configuration copy and the pixel configuration step drivers of jr_cfg load only in
# the last clk_480 cycle of a BC (phase 11), so they change with a clk_bx edge and hold for the
# whole BC in which the matrix uses them. The bound checker of jr_cfg asserts this load phase.
# They are cleared by the clk_bx flop rst_cfg_bx_n instead of rst_480_ni, so a clear also comes
# with a clk_bx edge. That flop is not under the false path above, and its release is timed at
# every clear pin it reaches, as for the synchronizer outputs.
# Each register is named as in the flat netlist and through the jr_cfg instance of the assembled
# slice, whose timing step refuses the file when neither form matches.
set bc_stable_registers [get_cells -quiet {u_cfg.u_matrix.u_copy_*/value_q*
  u_cfg.u_pixcfg.pixcfg_col_shift_q* u_cfg.u_pixcfg.pixcfg_col_data_q*
  u_cfg.u_pixcfg.pixcfg_col_recirculate_q*
  u_cfg/u_matrix.u_copy_*/value_q*
  u_cfg/u_pixcfg.pixcfg_col_shift_q* u_cfg/u_pixcfg.pixcfg_col_data_q*
  u_cfg/u_pixcfg.pixcfg_col_recirculate_q*}]
if {[llength $bc_stable_registers] > 0} {
  set_multicycle_path -setup -start 12 -from $bc_stable_registers -to [get_clocks clk_bx]
  set_multicycle_path -hold -start 11 -from $bc_stable_registers -to [get_clocks clk_bx]
}

# The chain tails leave clk_bx registers at the start of a BC and are captured at the end of
# phase 10, so the readback register has 11 clk_480 cycles
set tail_capture_registers [get_cells -quiet {u_cfg.u_pixcfg.read_data_q* u_cfg/u_pixcfg.read_data_q*}]
if {[llength $tail_capture_registers] > 0} {
  set_multicycle_path -setup -end 11 -from [get_clocks clk_bx] -to $tail_capture_registers
  set_multicycle_path -hold -end 10 -from [get_clocks clk_bx] -to $tail_capture_registers
}

# Pad loads
set_load 5 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [delete_from_list [all_inputs] [get_ports {clk_bx_i clk_480_i}]]
