current_design fgr_top

# CLOCK
set clk_period 12.5
create_clock -name i_clk -period $clk_period [get_ports i_clk]
set_clock_uncertainty 0.25 [get_clocks i_clk]

# PORT GROUPS
set reset_ports  [get_ports i_rst_n]
set apb_in       [get_ports {i_psel i_penable i_pwrite i_paddr* i_pwdata* i_pstrb* i_pprot*}]
set apb_out      [get_ports {o_pready o_prdata* o_pslverr}]
set adc_in       [get_ports {i_adc_stb* i_adc_i* i_adc_q* i_agc_gain*}]
set rf_out       [get_ports o_agc_hold]
set axis_ready   [get_ports i_tready]
set axis_out     [get_ports {o_tvalid o_tdata* o_tuser o_tlast}]
set irq_out      [get_ports o_irq]

# DRIVE AND LOAD
set_driving_cell -lib_cell sg13g2_buf_4 -pin X [all_inputs -no_clocks]
set_load 0.010 [all_outputs]

# INPUT DELAYS
# The reset leaves a synchronizer flop in the system clock tree, so it arrives
# early but has to cross the die to every register.
set_input_delay -max 3.75 -clock i_clk $reset_ports
set_input_delay -min 0.30 -clock i_clk $reset_ports

# The APB fabric decodes the address before PSEL, so half the period is taken
# outside the block.
set_input_delay -max 6.25 -clock i_clk $apb_in
set_input_delay -min 0.50 -clock i_clk $apb_in

# The ADC and AGC words come straight from output registers in the converters
# on the same die, with only the route to the block in front of them.
set_input_delay -max 3.00 -clock i_clk $adc_in
set_input_delay -min 0.30 -clock i_clk $adc_in

# A downstream sink may form TREADY from its own FIFO level in logic, so it is
# given the same budget as the bus.
set_input_delay -max 6.25 -clock i_clk $axis_ready
set_input_delay -min 0.50 -clock i_clk $axis_ready

# OUTPUT DELAYS
# A negative minimum output delay is a hold requirement at the receiving flop,
# so every output must stay stable for that long after the edge.
set_output_delay -max 6.25 -clock i_clk $apb_out
set_output_delay -min -0.30 -clock i_clk $apb_out

set_output_delay -max 6.25 -clock i_clk $axis_out
set_output_delay -min -0.30 -clock i_clk $axis_out

# The AGC hold and the interrupt are registered again by their receivers, but
# the AGC line crosses to the analog edge of the die.
set_output_delay -max 5.00 -clock i_clk $rf_out
set_output_delay -min -0.30 -clock i_clk $rf_out

set_output_delay -max 5.00 -clock i_clk $irq_out
set_output_delay -min -0.30 -clock i_clk $irq_out
