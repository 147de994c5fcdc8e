# Tejat-WAF timing constraints, one clock at 384 MHz (ASAP7 units are ps)
set clock_period 2604
create_clock -name clk -period $clock_period [get_ports clk]

# Ports are registered on both sides, so they get a third of the cycle outside
set_input_delay -clock clk -max 800 [all_inputs]
set_input_delay -clock clk -min 50 [all_inputs]
set_output_delay -clock clk -max 800 [all_outputs]
set_output_delay -clock clk -min 50 [all_outputs]
