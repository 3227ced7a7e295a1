# Layout hook before the floorplan: the virtual clock of the port delays
# follows the arrival of the unit's clock tree in every later step, so that
# repairs see the ports as the sign-off does
align_virtual_clocks -follow
