# The SDC's virtual clock of the port delays takes the arrival of the clock
# tree at the registers as its source latency, and follows it through every
# later step (kept in the database).
align_virtual_clocks -follow
