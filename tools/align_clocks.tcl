# Port delays are on a virtual clock, whose latency follows the arrival of the
# real clock at the registers from here on. The database keeps the setting for
# every later step.
align_virtual_clocks -follow
