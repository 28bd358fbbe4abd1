# Obihiro-PUSCH timing constraints, ASAP7 units (ps)
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Port budgets: a registered partner leaves 20% of the cycle on each side
set data_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {0.2 * $clk_period}] -clock clk $data_inputs
set_input_delay -min 20 -clock clk $data_inputs
set_output_delay -max [expr {0.2 * $clk_period}] -clock clk [all_outputs]
set_output_delay -min 20 -clock clk [all_outputs]

# The reset is a synchronous data input, but it fans out to every control
# register unbuffered until the clock tree step buffers it, so before
# placement only its first register stage is timed.
set_false_path -from [get_ports rst_n]
