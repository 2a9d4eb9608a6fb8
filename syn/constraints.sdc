create_clock -name clk -period 2500 [get_ports clk]

# port delays
# the neighbouring blocks register their ports on the same clock tree, so the delays count from a
# virtual clock that the router keeps aligned with the tree (without that, every input misses hold
# by the tree's latency); 500 ps of the period is kept for their logic and wire beyond the port,
# and 50 ps is their shortest clock-to-output and wire, which the fast corner must hold against
create_clock -name clk_io -period 2500
set data_inputs [all_inputs -no_clocks]
set_input_delay -max 500 -clock clk_io $data_inputs
set_input_delay -min 50 -clock clk_io $data_inputs
set_output_delay -max 500 -clock clk_io [all_outputs]
set_output_delay -min 50 -clock clk_io [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]

# reset
# rst_n is asynchronous and vhn_rst_sync retimes its release, so paths from the port are not timed
set_false_path -from [get_ports rst_n]

# the reset tree is built only during placement, so the clear pins are left untimed until then;
# a hook takes this exception off before clock tree synthesis
set_false_path -from [all_registers -clock clk] -to [all_registers -async_pins]
