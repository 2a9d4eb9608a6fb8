# the reset net is buffered by now, so recovery and removal are timed from here on
unset_path_exceptions -from [all_registers -clock clk] -to [all_registers -async_pins]
