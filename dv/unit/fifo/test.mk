UNIT_DUT_fifo := bfh_fifo
UNIT_SEEDS_fifo := 1 2
