# Router hook: the virtual clock of the unit ports takes the arrival of the
# unit's own clock tree as its source latency, at this step and every later one
align_virtual_clocks -follow
