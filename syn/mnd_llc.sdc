# ============================================================================
# mnd_llc.sdc : clock and port timing, ASAP7 (ps, fF)
# ============================================================================

# ============================================================================
# Clock
# ============================================================================

set clock_period 2604.0

create_clock -name clk -period $clock_period [get_ports clk]

# ============================================================================
# Port delays
# ============================================================================

# rst_n is a synchronous reset, so it is timed with the other data inputs.
set data_inputs [all_inputs -no_clocks]

set input_delay_max  [expr {0.20 * $clock_period}]
set input_delay_min  50.0
set output_delay_max [expr {0.20 * $clock_period}]
set output_delay_min -20.0

# Each port faces a register of a neighbouring unit on the chip's balanced
# clock tree, which is clocked as late as this unit's own registers. The port
# delays are therefore referred to the clock pin of one of the unit's
# registers rather than to the clock port, at every corner. Referred to the
# port, every input would look early by the whole insertion delay and be
# padded for hold. Before the clock tree is built the pin is ideal, so the
# delays are as if referred to the port.
set reference_pin [lindex [all_registers -edge_triggered -clock_pins] 0]

set_input_delay  -max $input_delay_max  -clock clk -reference_pin $reference_pin $data_inputs
set_input_delay  -min $input_delay_min  -clock clk -reference_pin $reference_pin $data_inputs
set_output_delay -max $output_delay_max -clock clk -reference_pin $reference_pin [all_outputs]
set_output_delay -min $output_delay_min -clock clk -reference_pin $reference_pin [all_outputs]

# ============================================================================
# Port environment
# ============================================================================

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4.0 [all_outputs]
