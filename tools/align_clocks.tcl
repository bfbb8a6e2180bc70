# The port delays of syn/lug.sdc refer to the virtual clock clk_port. Its
# latency follows the arrival of clk at the registers from here on, and the
# setting is kept in the database for the later steps.
align_virtual_clocks -follow
