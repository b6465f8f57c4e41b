UNIT_DUT_key_store := bfh_key_store
UNIT_SEEDS_key_store := 1 2 3
