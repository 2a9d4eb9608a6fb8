create_clock -name clk -period 2500 [get_ports clk]

# port delays
# the neighbouring blocks register their ports on clk, so 500 ps of the period is kept for their
# logic and wire beyond the port; 50 ps is the shortest clock-to-output and wire on their side,
# which the fast corner must still hold against
set data_inputs [all_inputs -no_clocks]
set_input_delay -max 500 -clock clk $data_inputs
set_input_delay -min 50 -clock clk $data_inputs
set_output_delay -max 500 -clock clk [all_outputs]
set_output_delay -min 50 -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]

# reset recovery and removal
# the reset tree is built only during placement, so the clear pins of the registers are left
# untimed until then; a hook takes this exception off before clock tree synthesis
set_false_path -to [all_registers -async_pins]
