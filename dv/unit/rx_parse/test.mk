UNIT_DUT_rx_parse := bfh_rx_parse
UNIT_SEEDS_rx_parse := 1 2
