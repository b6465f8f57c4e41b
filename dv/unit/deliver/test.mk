UNIT_DUT_deliver := bfh_deliver
UNIT_SEEDS_deliver := 1 2 3
