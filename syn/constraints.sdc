create_clock -name clk -period 2500 [get_ports clk]

# setup margin
# every setup check holds back 100 ps of the period for clock jitter and for what the layout adds
# beyond synthesis's estimate, while hold is checked without it
set_clock_uncertainty -setup 100 [get_clocks clk]

# port delays
# These are the neighbours' budgets from the interface specification (Port timing). They count
# from the clock's arrival at a register of this tree, so each corner takes its own tree latency.
set port_reference [get_pins {u_rst_sync/sync_q\[1\]$_DFF_PN0_/CLK}]
set data_inputs [all_inputs -no_clocks]
set_input_delay -max 500 -clock clk -reference_pin $port_reference $data_inputs
set_input_delay -min 50 -clock clk -reference_pin $port_reference $data_inputs
set_output_delay -max 500 -clock clk -reference_pin $port_reference [all_outputs]
set_output_delay -min 50 -clock clk -reference_pin $port_reference [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]

# reset
# rst_n is asynchronous and vhn_rst_sync retimes its release, so paths from the port are not timed
set_false_path -from [get_ports rst_n]

# the reset tree is built only during placement, so the clear pins are left untimed until then;
# a hook takes this exception off before clock tree synthesis
set_false_path -from [all_registers -clock clk] -to [all_registers -async_pins]
