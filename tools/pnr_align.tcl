# laypnr hook, before floorplan: the virtual clock of the port delays
# (clk_ports in pnr/gbl.sdc) follows the clock tree's arrival at the registers
# through every later step, and is kept in the design database.
align_virtual_clocks -follow clk_ports
