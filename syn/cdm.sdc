# =============================================================================
# cdm.sdc : clock and port constraints of the demodulator and its units
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------
# Times in ps, the unit of the ASAP7 cell libraries. 2304/7 MHz gives 3038 ps.
set clk_period 3038
create_clock -name i_clk -period $clk_period [get_ports i_clk]

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
set data_inputs [all_inputs -no_clocks]

set input_delay_max  [expr {0.20 * $clk_period}]
set input_delay_min  50
set output_delay_max [expr {0.20 * $clk_period}]
set output_delay_min -20

set_input_delay  -clock i_clk -max $input_delay_max  $data_inputs
set_input_delay  -clock i_clk -min $input_delay_min  $data_inputs
set_output_delay -clock i_clk -max $output_delay_max [all_outputs]
set_output_delay -clock i_clk -min $output_delay_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# -----------------------------------------------------------------------------
# Exceptions
# -----------------------------------------------------------------------------
# The reset net stays one unbuffered net of several thousand loads until
# repair_design buffers it in placement, so reset paths are not timed before
# then. The layout flow removes this exception from the resize step on
# (syn/time_reset.tcl), and the routed design times every reset path.
set_false_path -from [get_ports i_rst_n]
