# the port delays count from clk_io, which must follow the tree's latency, or every input
# misses hold by that latency; the setting is kept in the database for the later steps
align_virtual_clocks -follow
