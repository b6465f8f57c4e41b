UNIT_DUT_gap_mgr := bfh_gap_mgr
UNIT_SEEDS_gap_mgr := 1 2
