UNIT_DUT_reorder := bfh_reorder
UNIT_SEEDS_reorder := 1 2 3
