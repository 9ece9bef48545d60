# Jigsaw-ROC timing constraints (times in ps)

# Clocks from one PLL, phase aligned: every 12th clk_480 edge is a clk_bx edge
create_clock -name clk_480 -period 2083.333 [get_ports clk_480_i]
create_clock -name clk_bx -period 25000.0 [get_ports clk_bx_i]
set_clock_uncertainty 50 [all_clocks]

# Periphery inputs and outputs, timed against clk_480
set periph_inputs [get_ports {cmd_i}]
set periph_outputs [get_ports {lane_data_o* hit_or_o* busy_o cal_strobe_o cal_amp_o*}]
set_input_delay -clock clk_480 -max 600 $periph_inputs
set_input_delay -clock clk_480 -min 100 $periph_inputs
set_output_delay -clock clk_480 -max 600 $periph_outputs
set_output_delay -clock clk_480 -min 100 $periph_outputs

# Discriminator inputs feed only the samplers, timed against clk_480 like the command input
set pixel_inputs [get_ports {pix_disc_i*}]
set_input_delay -clock clk_480 -max 600 $pixel_inputs
set_input_delay -clock clk_480 -min 100 $pixel_inputs

# Front-end configuration outputs change on clk_bx only
set pixel_outputs [get_ports {pix_trim_o* pix_inj_en_o*}]
set_output_delay -clock clk_bx -max 5000 $pixel_outputs
set_output_delay -clock clk_bx -min 100 $pixel_outputs

# Resets enter through synchronizers; only their data pins are timed
set reset_inputs [get_ports {rst_bx_ni rst_480_ni}]
set_input_delay -clock clk_bx -max 5000 [get_ports rst_bx_ni]
set_input_delay -clock clk_bx -min 100 [get_ports rst_bx_ni]
set_input_delay -clock clk_480 -max 600 [get_ports rst_480_ni]
set_input_delay -clock clk_480 -min 100 [get_ports rst_480_ni]

set_load 5 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs]
