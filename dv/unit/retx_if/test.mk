UNIT_DUT_retx_if := bfh_retx_if
UNIT_SEEDS_retx_if := 1 2 3
